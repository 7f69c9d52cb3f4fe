// =============================================================================
// ccd_packer_tb.sv
// Packer test against an independent packing model
// =============================================================================

module ccd_packer_tb;
  import ccd_pkg::*;

  localparam int RegionSlots = PLACEMENTS + 1;
  localparam int RegionCountWidth = $clog2(RegionSlots + 1);
  localparam int WatchdogCycles = 4_000_000;
  localparam int RandomBuildsPerPort = 12;
  localparam int PackingTimeout = 200_000;
  localparam int AllocGapCycles = 8;
  localparam int OnuPool = 48;

  // Signed copies, so that the model's room can go below zero
  localparam int MinGrant = MIN_GRANT;
  localparam int FrameWords = FRAME_WORDS;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                             clk;
  logic                                             rst_n;
  logic         [ PORT_W-1:0]                       seq_wheel_port;
  logic         [  PORTS-1:0][         FRAME_W-1:0] seq_all_build;
  phase_e       [  PORTS-1:0]                       seq_all_phase;
  logic         [  PORTS-1:0]                       seq_all_phase_start;
  logic         [  PORTS-1:0]                       seq_all_abort;
  logic         [  PORTS-1:0]                       pck_seq_done;
  logic                                             pck_seq_init_done;
  profile_cfg_t [  PORTS-1:0][        PROFILES-1:0] cfg_all_profile;
  logic                                             sla_pck_alloc_valid;
  alloc_req_t                                       sla_pck_alloc;
  logic                                             tns_pck_alloc_valid;
  alloc_req_t                                       tns_pck_alloc;
  logic                                             tns_pck_query_valid;
  logic         [ PORT_W-1:0]                       tns_pck_query_port;
  logic         [TCONT_W-1:0]                       tns_pck_query_tcont;
  logic         [  ONU_W-1:0]                       tns_pck_query_onu;
  logic                                             pck_tns_query_tcont_has;
  logic                                             pck_tns_query_onu_has;
  logic         [  PORTS-1:0][          TCONTS-1:0] pck_cal_tcont_has;
  logic         [  PORTS-1:0][           TCONT_W:0] pck_plc_alloc_count;
  logic         [  PORTS-1:0][           CAP_W-1:0] pck_plc_alloc_words;
  logic         [  PORTS-1:0][           CAP_W-1:0] pck_plc_overhead_words;
  region_t      [  PORTS-1:0][     RegionSlots-1:0] plc_all_region;
  logic         [  PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count;
  logic                                             pck_map_rec_valid;
  map_rec_t                                         pck_map_rec;
  logic                                             pck_map_rec_ready;

  ccd_packer u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .seq_all_build          (seq_all_build),
      .seq_all_phase          (seq_all_phase),
      .seq_all_phase_start    (seq_all_phase_start),
      .seq_all_abort          (seq_all_abort),
      .pck_seq_done           (pck_seq_done),
      .pck_seq_init_done      (pck_seq_init_done),
      .cfg_all_profile        (cfg_all_profile),
      .sla_pck_alloc_valid    (sla_pck_alloc_valid),
      .sla_pck_alloc          (sla_pck_alloc),
      .tns_pck_alloc_valid    (tns_pck_alloc_valid),
      .tns_pck_alloc          (tns_pck_alloc),
      .tns_pck_query_valid    (tns_pck_query_valid),
      .tns_pck_query_port     (tns_pck_query_port),
      .tns_pck_query_tcont    (tns_pck_query_tcont),
      .tns_pck_query_onu      (tns_pck_query_onu),
      .pck_tns_query_tcont_has(pck_tns_query_tcont_has),
      .pck_tns_query_onu_has  (pck_tns_query_onu_has),
      .pck_cal_tcont_has      (pck_cal_tcont_has),
      .pck_plc_alloc_count    (pck_plc_alloc_count),
      .pck_plc_alloc_words    (pck_plc_alloc_words),
      .pck_plc_overhead_words (pck_plc_overhead_words),
      .plc_all_region         (plc_all_region),
      .plc_all_region_count   (plc_all_region_count),
      .pck_map_rec_valid      (pck_map_rec_valid),
      .pck_map_rec            (pck_map_rec),
      .pck_map_rec_ready      (pck_map_rec_ready)
  );

  // ---------------------------------------------------------------------------
  // Clock, wheel and watchdog
  // ---------------------------------------------------------------------------

  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wheel_port <= '0;
    end else begin
      seq_wheel_port <= seq_wheel_port + 1'b1;
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > longint'(WatchdogCycles)) begin
        $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Build plans
  // ---------------------------------------------------------------------------

  typedef struct {
    int tcont;
    int onu;
    int tenant;
    int alloc_id;
    int words;
  } tb_alloc_t;

  class BuildPlan;
    string     name;
    int        port;
    int        overhead       [PROFILES];
    int        onu_profile    [    ONUS];
    region_t   regions        [       $];
    tb_alloc_t pass_allocs    [       $];
    tb_alloc_t surplus_allocs [       $];
    int        abort_after;
    bit        cut_in_surplus;
    bit        after_cut;
    bit        sync_at_last;

    function new(string plan_name, int plan_port);
      name = plan_name;
      port = plan_port;
      abort_after = -1;
      cut_in_surplus = 0;
      after_cut = 0;
      sync_at_last = 0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        overhead[profile] = 8;
      end
      for (int onu = 0; onu < ONUS; onu++) begin
        onu_profile[onu] = onu % PROFILES;
      end
    endfunction

    function int hmax();
      int largest = 0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        if (overhead[profile] > largest) largest = overhead[profile];
      end
      return largest;
    endfunction

    function int onu_overhead(int onu);
      return overhead[onu_profile[onu]];
    endfunction

    // Placement region with its payload at start
    function void add_placement(int start, int words, int profile, int tcont);
      region_t region;
      region = '0;
      region.kind = GRANT_ALLOC;
      region.region_start = WORD_W'(start - overhead[profile]);
      region.payload_start = WORD_W'(start);
      region.words = WORD_W'(words);
      region.region_end = WORD_W'(start + words);
      region.tcont = TCONT_W'(tcont);
      region.tenant = TENANT_W'(tcont % TENANTS);
      region.alloc_id = ALLOC_ID_W'(5000 + tcont);
      region.profile = PROFILE_W'(profile);
      regions.push_back(region);
    endfunction

    function void add_quiet(int start, int length, int alloc_id);
      region_t region;
      region = '0;
      region.kind = GRANT_QUIET;
      region.region_start = WORD_W'(start);
      region.payload_start = WORD_W'(start);
      region.words = WORD_W'(length);
      region.region_end = WORD_W'(start + length);
      region.alloc_id = ALLOC_ID_W'(alloc_id);
      regions.push_back(region);
    endfunction

    function void add_alloc(bit surplus, int tcont, int onu, int words);
      tb_alloc_t alloc;
      alloc.tcont = tcont;
      alloc.onu = onu;
      alloc.tenant = (tcont * 7) % TENANTS;
      alloc.alloc_id = 1000 + tcont;
      alloc.words = words;
      if (surplus) surplus_allocs.push_back(alloc);
      else pass_allocs.push_back(alloc);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Packing model
  // ---------------------------------------------------------------------------

  typedef struct {
    int tcont;
    int words;
    int alloc_id;
    int tenant;
  } tb_piece_t;

  function automatic map_rec_t grant_record(BuildPlan plan, int frame, int onu, tb_piece_t piece,
                                            int start, int size, bit first);
    map_rec_t record;
    record = '0;
    record.rec.kind = GRANT_ALLOC;
    record.rec.port = PORT_W'(plan.port);
    record.rec.profile = PROFILE_W'(plan.onu_profile[onu]);
    record.rec.tcont = TCONT_W'(piece.tcont);
    record.rec.alloc_id = ALLOC_ID_W'(piece.alloc_id);
    record.rec.start = WORD_W'(start);
    record.rec.size = WORD_W'(size);
    record.rec.first = first;
    record.frame = FRAME_W'(frame);
    record.tenant = TENANT_W'(piece.tenant);
    return record;
  endfunction

  function automatic map_rec_t region_record(BuildPlan plan, int frame, region_t region);
    map_rec_t record;
    record = '0;
    record.rec.kind = region.kind;
    record.rec.port = PORT_W'(plan.port);
    record.rec.profile = region.profile;
    record.rec.tcont = region.tcont;
    record.rec.alloc_id = region.alloc_id;
    record.rec.start = region.payload_start;
    record.rec.size = region.words;
    record.rec.first = (region.kind == GRANT_ALLOC);
    record.frame = FRAME_W'(frame);
    record.tenant = region.tenant;
    return record;
  endfunction

  // Returns 0 when a burst would pass the end of the frame
  function automatic bit model_map(BuildPlan plan, int frame, ref map_rec_t expected[$]);
    tb_piece_t lists[ONUS][$];
    tb_alloc_t all_allocs[$];
    int cursor;
    int region_index;
    int region_count;
    expected.delete();
    all_allocs = {plan.pass_allocs, plan.surplus_allocs};
    foreach (all_allocs[index]) begin
      tb_alloc_t alloc;
      bit        found;
      alloc = all_allocs[index];
      found = 0;
      foreach (lists[alloc.onu][entry]) begin
        if (lists[alloc.onu][entry].tcont == alloc.tcont) begin
          lists[alloc.onu][entry].words += alloc.words;
          found = 1;
        end
      end
      if (!found) begin
        lists[alloc.onu].push_back('{alloc.tcont, alloc.words, alloc.alloc_id, alloc.tenant});
      end
    end

    cursor = 0;
    region_index = 0;
    region_count = plan.regions.size();
    for (int onu = 0; onu < ONUS; onu++) begin
      int overhead;
      overhead = plan.onu_overhead(onu);
      while (lists[onu].size() > 0) begin
        int region_start;
        int total;
        region_start = (region_index < region_count) ?
                        int'(plan.regions[region_index].region_start) : FrameWords;
        total = 0;
        foreach (lists[onu][entry]) total += lists[onu][entry].words;
        if (overhead + total <= region_start - cursor) begin
          // Step 1: the whole burst fits
          int position;
          position = cursor + overhead;
          foreach (lists[onu][entry]) begin
            expected.push_back(
                grant_record(
                plan, frame, onu, lists[onu][entry], position, lists[onu][entry].words, entry == 0
                ));
            position += lists[onu][entry].words;
          end
          cursor = position;
          lists[onu].delete();
        end else begin
          // Step 2: whole allocations, then a split or idle words, then the region
          int position;
          bit placed;
          position = cursor + overhead;
          placed   = 0;
          while (lists[onu].size() > 0 && lists[onu][0].words <= region_start - position) begin
            expected.push_back(
                grant_record(plan, frame, onu, lists[onu][0], position, lists[onu][0].words, !placed
                ));
            position += lists[onu][0].words;
            placed = 1;
            void'(lists[onu].pop_front());
          end
          if (region_index >= region_count) begin
            return 0;
          end
          begin
            int room;
            int size;
            int cut;
            room = region_start - position;
            size = lists[onu][0].words;
            cut  = (room < size - MinGrant) ? room : size - MinGrant;
            if (cut >= MinGrant) begin
              expected.push_back(grant_record(
                                 plan, frame, onu, lists[onu][0], position, cut, !placed));
              lists[onu][0].words -= cut;
            end
          end
          expected.push_back(region_record(plan, frame, plan.regions[region_index]));
          cursor = int'(plan.regions[region_index].region_end);
          region_index++;
        end
      end
    end
    while (region_index < region_count) begin
      expected.push_back(region_record(plan, frame, plan.regions[region_index]));
      region_index++;
    end
    if (expected.size() == 0) begin
      map_rec_t empty;
      empty = '0;
      empty.rec.kind = GRANT_EMPTY;
      empty.rec.port = PORT_W'(plan.port);
      empty.frame = FRAME_W'(frame);
      expected.push_back(empty);
    end
    expected[expected.size()-1].last = 1'b1;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Random plans
  // ---------------------------------------------------------------------------

  function automatic int pick_words();
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2, 3: return $urandom_range(80, 16);
      4, 5, 6: return $urandom_range(400, 16);
      7, 8: return $urandom_range(1500, 16);
      default: return $urandom_range(5000, 16);
    endcase
  endfunction

  function automatic BuildPlan random_plan(int port, int index);
    BuildPlan plan;
    int       placements;
    int       with_quiet;
    int       region_total;
    int       lengths        [   $];
    int       profiles       [   $];
    int       words          [   $];
    int       free_words;
    int       cursor;
    int       quiet_slot;
    int       budget;
    int       records_left;
    int       tcont_onu      [int];
    int       tcont_list     [   $];
    bit       onu_used       [ONUS];
    int       onu_base;
    int       next_tcont;
    int       alloc_count;
    int       pass_count;
    int       dispatch_count;

    plan = new($sformatf("random %0d", index), port);
    for (int profile = 0; profile < PROFILES; profile++) begin
      plan.overhead[profile] = ($urandom_range(7, 0) == 0) ? $urandom_range(255, 0) :
          $urandom_range(40, 0);
    end
    for (int onu = 0; onu < ONUS; onu++) begin
      plan.onu_profile[onu] = $urandom_range(PROFILES - 1, 0);
    end

    // Regions laid out with random gaps, some of them empty
    placements   = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(PLACEMENTS, 0);
    with_quiet   = int'($urandom_range(2, 0) == 0);
    region_total = 0;
    quiet_slot   = $urandom_range(placements, 0);
    for (int region = 0; region < placements + with_quiet; region++) begin
      int profile;
      int size;
      profile = $urandom_range(PROFILES - 1, 0);
      size = $urandom_range(3, 0) == 0 ? $urandom_range(2000, 16) : $urandom_range(300, 16);
      profiles.push_back(profile);
      words.push_back(size);
      lengths.push_back(
          size + ((with_quiet != 0 && region == quiet_slot) ? 0 : plan.overhead[profile]));
      region_total += lengths[region];
    end
    free_words = FRAME_WORDS - region_total;
    cursor = 0;
    for (int region = 0; region < lengths.size(); region++) begin
      int gap;
      int remaining_regions;
      remaining_regions = lengths.size() - region;
      case ($urandom_range(
          4, 0
      ))
        0: gap = 0;
        1: gap = $urandom_range(40, 0);
        default: gap = $urandom_range(2 * free_words / (remaining_regions + 1), 0);
      endcase
      if (gap > free_words) gap = free_words;
      free_words -= gap;
      cursor += gap;
      if (with_quiet != 0 && region == quiet_slot) begin
        plan.add_quiet(cursor, words[region], $urandom_range(16383, 0));
        cursor += words[region];
      end else begin
        plan.add_placement(cursor + plan.overhead[profiles[region]], words[region],
                           profiles[region], 900 + region);
        cursor += lengths[region];
      end
    end


    // Allocations within the capacity and record budget of the build
    budget = FRAME_WORDS - region_total - plan.regions.size() * (plan.hmax() + 31);
    records_left = MAX_RECORDS - 2 * plan.regions.size() - 2;
    onu_base = $urandom_range(ONUS - OnuPool, 0);
    next_tcont = $urandom_range(TCONTS - 1, 0);
    alloc_count = 0;
    pass_count = $urandom_range(90, 0);
    dispatch_count = $urandom_range(120, 0);
    for (int pass = 0; pass < pass_count; pass++) begin
      int onu;
      int tcont;
      int size;
      int cost;
      onu = ($urandom_range(3, 0) == 0) ? $urandom_range(ONUS - 1, 0) :
          onu_base + $urandom_range(OnuPool - 1, 0);
      tcont = next_tcont;
      if (tcont_onu.exists(tcont) || (tcont >= 900 && tcont < 925)) begin
        next_tcont = (next_tcont + 1) % TCONTS;
        continue;
      end
      size = pick_words();
      cost = size + (onu_used[onu] ? 0 : plan.onu_overhead(onu));
      if (cost > budget || alloc_count >= records_left) break;
      budget -= cost;
      onu_used[onu] = 1;
      tcont_onu[tcont] = onu;
      tcont_list.push_back(tcont);
      alloc_count++;
      plan.add_alloc(0, tcont, onu, size);
      next_tcont = (next_tcont + $urandom_range(37, 1)) % TCONTS;
    end
    for (int dispatch = 0; dispatch < dispatch_count; dispatch++) begin
      int onu;
      int tcont;
      int size;
      int cost;
      size = $urandom_range(3, 0) == 0 ? pick_words() : $urandom_range(128, 16);
      if (tcont_list.size() > 0 && $urandom_range(1, 0) == 0) begin
        tcont = tcont_list[$urandom_range(tcont_list.size()-1, 0)];
        onu   = tcont_onu[tcont];
        cost  = size;
        if (cost > budget) break;
      end else begin
        tcont = $urandom_range(TCONTS - 1, 0);
        if (tcont_onu.exists(tcont) || (tcont >= 900 && tcont < 925)) continue;
        onu = ($urandom_range(3, 0) == 0) ? $urandom_range(ONUS - 1, 0) :
            onu_base + $urandom_range(OnuPool - 1, 0);
        cost = size + (onu_used[onu] ? 0 : plan.onu_overhead(onu));
        if (cost > budget || alloc_count >= records_left) break;
        onu_used[onu] = 1;
        tcont_onu[tcont] = onu;
        tcont_list.push_back(tcont);
        alloc_count++;
      end
      budget -= cost;
      plan.add_alloc(1, tcont, onu, size);
    end
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed plans
  // ---------------------------------------------------------------------------

  // 31 words with H+30 words left before the region: nothing is placed
  function automatic BuildPlan plan_split_reserve(int port);
    BuildPlan plan;
    plan = new("split reserve", port);
    plan.overhead = '{8, 12, 20, 4};
    plan.onu_profile[10] = 0;
    plan.onu_profile[11] = 1;
    plan.add_placement(1000 + 20, 200, 2, 901);
    // Burst of ONU 10 ends exactly H(11) + 30 words before the region start
    plan.add_alloc(0, 100, 10, 1000 - 8 - (12 + 30));
    plan.add_alloc(0, 101, 11, 31);
    return plan;
  endfunction

  // A split with both parts at 16 or more, and one leaving exactly 16
  function automatic BuildPlan plan_split_both(int port);
    BuildPlan plan;
    plan = new("split both parts", port);
    plan.overhead = '{8, 8, 8, 8};
    plan.add_placement(2000 + 8, 100, 0, 902);
    plan.add_placement(5000 + 8, 100, 0, 903);
    plan.add_alloc(0, 200, 20, 2100);
    plan.add_alloc(0, 201, 21, 2700);
    plan.add_alloc(1, 201, 21, 80);
    return plan;
  endfunction

  function automatic BuildPlan plan_region_at_zero(int port);
    BuildPlan plan;
    plan = new("region at word 0", port);
    plan.overhead = '{16, 4, 4, 4};
    plan.add_placement(16, 64, 0, 904);
    plan.add_alloc(0, 300, 0, 500);
    plan.add_alloc(1, 301, 0, 40);
    plan.add_alloc(1, 300, 0, 20);
    return plan;
  endfunction

  function automatic BuildPlan plan_full_regions(int port);
    BuildPlan plan;
    int       start;
    plan = new("16 regions and a quiet window", port);
    plan.overhead = '{10, 20, 30, 40};
    start = 500;
    for (int region = 0; region < PLACEMENTS; region++) begin
      int profile;
      profile = region % PROFILES;
      if (region == 7) begin
        plan.add_quiet(start, 333, 4242);
        start += 333 + 211;
      end
      plan.add_placement(start + plan.overhead[profile], 120 + region, profile, 905 + region);
      start += plan.overhead[profile] + 120 + region + 1700;
    end
    for (int alloc = 0; alloc < 60; alloc++) begin
      plan.add_alloc(alloc % 3 == 0, 400 + alloc, 30 + alloc % 25, 100 + 7 * alloc);
    end
    return plan;
  endfunction

  function automatic BuildPlan plan_empty(int port);
    BuildPlan plan;
    plan = new("empty map", port);
    return plan;
  endfunction

  // Last burst ends on word 38,879, with regions in between
  function automatic BuildPlan plan_frame_end(int port);
    BuildPlan plan;
    plan = new("burst ending at the last word", port);
    plan.overhead = '{10, 10, 10, 10};
    plan.add_placement(10000 + 10, 1000, 0, 906);
    plan.add_alloc(0, 500, 50, 9990);
    plan.add_alloc(0, 501, 51, 18000);
    plan.add_alloc(1, 502, 51, FRAME_WORDS - 11010 - 10 - 18000);
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Shared stimulus state
  // ---------------------------------------------------------------------------

  typedef struct {
    alloc_req_t request;
    bit         surplus;
  } pending_t;

  pending_t pending          [PORTS] [     $];
  longint   next_alloc_cycle [PORTS];
  bit       model_tcont_has  [PORTS] [TCONTS];
  bit       model_onu_has    [PORTS] [  ONUS];
  map_rec_t received         [PORTS] [     $];
  bit       done_seen        [PORTS];
  bit       sync_armed       [PORTS];
  int       ready_percent;
  int       build_number     [PORTS];

  int       errors;
  int       maps_checked;
  int       records_checked;
  int       queries_checked;
  int       sums_checked;
  int       directed_checked;
  int       aborts_checked;
  int       cuts_checked;
  int       syncs_at_last;
  int       stalled_cycles;
  bit       random_running;


  task automatic error(string message);
    errors++;
    $display("ERROR: %0t %s", $time, message);
  endtask

  // ---------------------------------------------------------------------------
  // Allocation and query driver
  // ---------------------------------------------------------------------------

  bit query_pending;
  bit query_expected_tcont;
  bit query_expected_onu;

  initial begin
    sla_pck_alloc_valid = 1'b0;
    tns_pck_alloc_valid = 1'b0;
    sla_pck_alloc = '0;
    tns_pck_alloc = '0;
    tns_pck_query_valid = 1'b0;
    tns_pck_query_port = '0;
    tns_pck_query_tcont = '0;
    tns_pck_query_onu = '0;
    query_pending = 0;
    forever begin
      @(negedge clk);
      // Answer of the previous cycle's query
      if (query_pending) begin
        queries_checked++;
        if (pck_tns_query_tcont_has !== query_expected_tcont
            || pck_tns_query_onu_has !== query_expected_onu) begin
          error($sformatf(
                "query answer %0b/%0b, expected %0b/%0b",
                pck_tns_query_tcont_has,
                pck_tns_query_onu_has,
                query_expected_tcont,
                query_expected_onu
                ));
        end
        // The flags exported to the calendar give the same answer
        if (pck_cal_tcont_has[tns_pck_query_port][tns_pck_query_tcont] !== query_expected_tcont)
        begin
          error($sformatf(
                "calendar flag of port %0d T-CONT %0d is %0b, expected %0b",
                tns_pck_query_port,
                tns_pck_query_tcont,
                pck_cal_tcont_has[tns_pck_query_port][tns_pck_query_tcont],
                query_expected_tcont
                ));
        end
      end
      query_pending = 0;
      sla_pck_alloc_valid = 1'b0;
      tns_pck_alloc_valid = 1'b0;
      tns_pck_query_valid = 1'b0;
      if (rst_n) begin
        int first_port;
        first_port = $urandom_range(PORTS - 1, 0);
        for (int offset = 0; offset < PORTS; offset++) begin
          int port;
          port = (first_port + offset) % PORTS;
          if (pending[port].size() != 0 && cycle >= next_alloc_cycle[port]) begin
            pending_t entry;
            int       gap;
            entry = pending[port][0];
            if (entry.surplus ? tns_pck_alloc_valid : sla_pck_alloc_valid) continue;
            void'(pending[port].pop_front());
            if (entry.surplus) begin
              tns_pck_alloc_valid = 1'b1;
              tns_pck_alloc = entry.request;
            end else begin
              sla_pck_alloc_valid = 1'b1;
              sla_pck_alloc = entry.request;
            end
            model_tcont_has[port][entry.request.tcont] = 1;
            model_onu_has[port][entry.request.onu] = 1;
            gap = AllocGapCycles + int'($urandom_range(3, 0));
            next_alloc_cycle[port] = cycle + longint'(gap);
          end
        end
        // Queries to ports in their pass, capacity or surplus phase
        begin
          int port;
          port = $urandom_range(PORTS - 1, 0);
          if ((seq_all_phase[port] == PHASE_PASS || seq_all_phase[port] == PHASE_CAPACITY
               || seq_all_phase[port] == PHASE_SURPLUS) && !seq_all_phase_start[port]) begin
            int tcont;
            int onu;
            if ($urandom_range(
                    1, 0
                ) == 0 && sla_pck_alloc_valid && int'(sla_pck_alloc.port) == port) begin
              tcont = int'(sla_pck_alloc.tcont);
              onu   = int'(sla_pck_alloc.onu);
            end else if ($urandom_range(
                    1, 0
                ) == 0 && tns_pck_alloc_valid && int'(tns_pck_alloc.port) == port) begin
              tcont = int'(tns_pck_alloc.tcont);
              onu   = int'(tns_pck_alloc.onu);
            end else begin
              tcont = $urandom_range(TCONTS - 1, 0);
              onu   = $urandom_range(ONUS - 1, 0);
            end
            tns_pck_query_valid = 1'b1;
            tns_pck_query_port = PORT_W'(port);
            tns_pck_query_tcont = TCONT_W'(tcont);
            tns_pck_query_onu = ONU_W'(onu);
            query_pending = 1;
            query_expected_tcont = model_tcont_has[port][tcont];
            query_expected_onu = model_onu_has[port][onu];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record sink with backpressure
  // ---------------------------------------------------------------------------



  logic ready_random;

  // Like the map writer, the sink refuses records in the cycle of an abort
  assign pck_map_rec_ready = ready_random && !(|seq_all_abort);

  initial begin
    ready_random = 1'b0;
    forever begin
      @(negedge clk);
      ready_random = rst_n && ($urandom_range(99, 0) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pck_map_rec_valid && !pck_map_rec_ready) stalled_cycles++;
      // The done comes in the cycle that the last record is taken, because
      // the sequencer must find the map finished on a sync in that cycle
      for (int port = 0; port < PORTS; port++) begin
        bit last_now;
        last_now = pck_map_rec_valid && pck_map_rec_ready && pck_map_rec.last
            && (int'(pck_map_rec.rec.port) == port);
        if (pck_seq_done[port] && !last_now) begin
          error($sformatf("port %0d done without its last record taken in the cycle", port));
        end
        if (last_now && !pck_seq_done[port]) begin
          error($sformatf("port %0d last record taken without a done in the cycle", port));
        end
        if (last_now && sync_armed[port]) begin
          syncs_at_last++;
          sync_armed[port] = 0;
          if (!pck_seq_done[port]) begin
            error($sformatf(
                  "port %0d: a sync with the last record finds the map unfinished, so its TLAST record would be followed by an abort record",
                  port));
          end
        end
        if (pck_seq_done[port]) done_seen[port] = 1;
      end
      if (pck_map_rec_valid && pck_map_rec_ready) begin
        int port;
        port = int'(pck_map_rec.rec.port);
        if (seq_all_phase[port] != PHASE_PACKING) begin
          error($sformatf("record of port %0d outside its packing phase", port));
        end
        received[port].push_back(pck_map_rec);
        if (int'(pck_map_rec.rec.start) + int'(pck_map_rec.rec.size) > FrameWords) begin
          error($sformatf("port %0d record past the frame: %s", port, describe(pck_map_rec)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // T-CONT flags held from an abort to the next pass start
  // ---------------------------------------------------------------------------

  bit                flag_watch          [PORTS];
  logic [TCONTS-1:0] flag_held           [PORTS];
  int                flag_hold_aborts;
  int                flag_holds_checked;
  int                flag_clears_checked;
  int                flag_clears_nonzero;

  // Called in the cycle whose edge carries the abort
  task automatic hold_flags(int port);
    flag_held[port]  = pck_cal_tcont_has[port];
    flag_watch[port] = 1;
    flag_hold_aborts++;
    if (flag_held[port] == '0) begin
      error($sformatf("port %0d: no T-CONT flag set at the abort", port));
    end
  endtask

  // A surplus request dropped after the abort still sets its T-CONT's flag
  int flag_late_sets;

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (flag_watch[port] && tns_pck_alloc_valid && int'(tns_pck_alloc.port) == port &&
          seq_all_phase[port] == PHASE_BOUNDARY) begin
        flag_held[port][tns_pck_alloc.tcont] = 1'b1;
        flag_late_sets++;
      end
    end
  end

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (flag_watch[port]) begin
        flag_holds_checked++;
        if (pck_cal_tcont_has[port] != flag_held[port]) begin
          error($sformatf("port %0d: T-CONT flags changed between the abort and the pass", port));
          flag_watch[port] = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One build of one port
  // ---------------------------------------------------------------------------

  task automatic start_phase(int port, phase_e phase);
    bit held;
    @(negedge clk);
    if (phase == PHASE_PASS) begin
      held = pck_cal_tcont_has[port] != '0;
      flag_watch[port] = 0;
    end
    seq_all_phase[port] = phase;
    seq_all_phase_start[port] = 1'b1;
    @(negedge clk);
    seq_all_phase_start[port] = 1'b0;
    if (phase == PHASE_PASS) begin
      flag_clears_checked++;
      if (held) flag_clears_nonzero++;
      if (pck_cal_tcont_has[port] != '0) begin
        error($sformatf("port %0d: T-CONT flags not clear after the pass start", port));
      end
    end
  endtask

  task automatic queue_allocs(BuildPlan plan, bit surplus);
    tb_alloc_t allocs[$];
    allocs = surplus ? plan.surplus_allocs : plan.pass_allocs;
    foreach (allocs[index]) begin
      pending_t entry;
      entry.surplus = surplus;
      entry.request = '0;
      entry.request.port = PORT_W'(plan.port);
      entry.request.tcont = TCONT_W'(allocs[index].tcont);
      entry.request.onu = ONU_W'(allocs[index].onu);
      entry.request.tenant = TENANT_W'(allocs[index].tenant);
      entry.request.profile = PROFILE_W'(plan.onu_profile[allocs[index].onu]);
      entry.request.alloc_id = ALLOC_ID_W'(allocs[index].alloc_id);
      entry.request.words = WORD_W'(allocs[index].words);
      entry.request.guaranteed = !surplus;
      pending[plan.port].push_back(entry);
    end
    while (pending[plan.port].size() != 0) @(negedge clk);
    repeat ($urandom_range(12, 2)) @(negedge clk);
  endtask

  task automatic check_sums(BuildPlan plan);
    int count;
    int words;
    int overhead;
    bit onu_seen [ONUS];
    count = 0;
    words = 0;
    overhead = 0;
    foreach (plan.pass_allocs[index]) begin
      count++;
      words += plan.pass_allocs[index].words;
      if (!onu_seen[plan.pass_allocs[index].onu]) begin
        overhead += plan.onu_overhead(plan.pass_allocs[index].onu);
      end
      onu_seen[plan.pass_allocs[index].onu] = 1;
    end
    sums_checked++;
    if (int'(pck_plc_alloc_count[plan.port]) != count
        || int'(pck_plc_alloc_words[plan.port]) != words
        || int'(pck_plc_overhead_words[plan.port]) != overhead) begin
      error($sformatf(
            "%s port %0d sums %0d/%0d/%0d, expected %0d/%0d/%0d",
            plan.name,
            plan.port,
            pck_plc_alloc_count[plan.port],
            pck_plc_alloc_words[plan.port],
            pck_plc_overhead_words[plan.port],
            count,
            words,
            overhead
            ));
    end
  endtask

  // Returns the records received for the map
  task automatic run_build(BuildPlan plan, output map_rec_t expected[$]);
    int port;
    int frame;
    int waited;
    bit fits;
    port  = plan.port;
    frame = build_number[port] + 1;
    fits  = model_map(plan, frame, expected);
    if (!fits) begin
      error($sformatf("%s port %0d: plan does not fit the frame", plan.name, port));
      return;
    end

    // Boundary: configuration and regions of the build
    @(negedge clk);
    seq_all_build[port] = FRAME_W'(build_number[port]);
    for (int profile = 0; profile < PROFILES; profile++) begin
      cfg_all_profile[port][profile].overhead = OVERHEAD_W'(plan.overhead[profile]);
    end
    plc_all_region[port] = '0;
    foreach (plan.regions[index]) plc_all_region[port][index] = plan.regions[index];
    plc_all_region_count[port] = RegionCountWidth'(plan.regions.size());
    for (int tcont = 0; tcont < TCONTS; tcont++) model_tcont_has[port][tcont] = 0;
    for (int onu = 0; onu < ONUS; onu++) model_onu_has[port][onu] = 0;
    if (!plan.after_cut) start_phase(port, PHASE_BOUNDARY);
    repeat ($urandom_range(20, 3)) @(negedge clk);

    start_phase(port, PHASE_PASS);
    queue_allocs(plan, 0);
    start_phase(port, PHASE_CAPACITY);
    check_sums(plan);
    repeat ($urandom_range(10, 1)) @(negedge clk);
    start_phase(port, PHASE_SURPLUS);
    queue_allocs(plan, 1);

    if (plan.cut_in_surplus) begin
      cut_surplus(plan);
      build_number[port]++;
      return;
    end

    received[port].delete();
    done_seen[port] = 0;
    sync_armed[port] = plan.sync_at_last;
    start_phase(port, PHASE_PACKING);
    waited = 0;
    while (!done_seen[port]) begin
      @(negedge clk);
      waited++;
      if (plan.abort_after >= 0 && received[port].size() >= plan.abort_after) begin
        break;
      end
      if (waited > PackingTimeout) begin
        error($sformatf("%s port %0d: no done after %0d cycles", plan.name, port, waited));
        break;
      end
    end

    if (plan.abort_after >= 0 && !done_seen[port]) begin
      int prefix;
      // The sequencer cuts the build: abort and a new boundary in one cycle
      hold_flags(port);
      seq_all_abort[port] = 1'b1;
      seq_all_phase[port] = PHASE_BOUNDARY;
      seq_all_phase_start[port] = 1'b1;
      @(negedge clk);
      seq_all_abort[port] = 1'b0;
      seq_all_phase_start[port] = 1'b0;
      prefix = received[port].size();
      repeat (400) @(negedge clk);
      if (received[port].size() != prefix) begin
        error($sformatf(
              "%s port %0d: %0d records after the abort",
              plan.name,
              port,
              received[port].size() - prefix
              ));
      end
      if (done_seen[port]) begin
        error($sformatf("%s port %0d: done after the abort", plan.name, port));
      end
      foreach (received[port][index]) begin
        if (index < expected.size() && received[port][index] !== expected[index]
            && !(index == expected.size() - 1)) begin
          error($sformatf("%s port %0d: record %0d before the abort differs", plan.name, port, index
                ));
        end
      end
      if (prefix >= expected.size()) begin
        error($sformatf("%s port %0d: whole map sent before the abort", plan.name, port));
      end
      aborts_checked++;
    end else if (plan.sync_at_last) begin
      // The sync came in the cycle of the last record, so the next build
      // starts in this cycle without an abort
      seq_all_phase[port] = PHASE_BOUNDARY;
      seq_all_phase_start[port] = 1'b1;
      @(negedge clk);
      seq_all_phase_start[port] = 1'b0;
      if (sync_armed[port]) error($sformatf("%s port %0d: no last record taken", plan.name, port));
      sync_armed[port] = 0;
      compare_map(plan, expected);
      build_number[port]++;
      return;
    end else begin
      compare_map(plan, expected);
    end
    seq_all_phase[port] = PHASE_IDLE;
    build_number[port]++;
  endtask

  // An overrun in the surplus phase. Dispatches decided before it still
  // arrive in the abort cycle and the three cycles after it, for new T-CONTs,
  // for a new T-CONT of an ONU that the next build uses and for a T-CONT that
  // the next build grants. None of them may reach the next build. The port is
  // left in the boundary phase that the abort started.
  task automatic cut_surplus(BuildPlan plan);
    int         port;
    alloc_req_t late      [$];
    int         late_tcont[4] = '{700, 701, 100, 702};
    int         late_onu  [4] = '{200, 10, 10, 201};
    int         late_words[4] = '{64, 50, 40, 16};
    port = plan.port;
    for (int index = 0; index < 4; index++) begin
      alloc_req_t request;
      request = '0;
      request.port = PORT_W'(port);
      request.tcont = TCONT_W'(late_tcont[index]);
      request.onu = ONU_W'(late_onu[index]);
      request.tenant = TENANT_W'(index);
      request.profile = PROFILE_W'(plan.onu_profile[late_onu[index]]);
      request.alloc_id = ALLOC_ID_W'(3000 + index);
      request.words = WORD_W'(late_words[index]);
      late.push_back(request);
    end

    // Driven just after the driver's own negedge update, which clears them
    @(negedge clk);
    hold_flags(port);
    seq_all_abort[port] = 1'b1;
    seq_all_phase[port] = PHASE_BOUNDARY;
    seq_all_phase_start[port] = 1'b1;
    foreach (late[index]) begin
      #0.1;
      tns_pck_alloc_valid = 1'b1;
      tns_pck_alloc = late[index];
      @(negedge clk);
      seq_all_abort[port] = 1'b0;
      seq_all_phase_start[port] = 1'b0;
    end
    cuts_checked++;
  endtask

  function automatic string describe(map_rec_t record);
    return $sformatf(
        "kind %0d port %0d profile %0d tcont %0d id %0d start %0d size %0d first %0b frame %0d tenant %0d last %0b",
        record.rec.kind,
        record.rec.port,
        record.rec.profile,
        record.rec.tcont,
        record.rec.alloc_id,
        record.rec.start,
        record.rec.size,
        record.rec.first,
        record.frame,
        record.tenant,
        record.last
    );
  endfunction

  task automatic compare_map(BuildPlan plan, map_rec_t expected[$]);
    int port;
    port = plan.port;
    maps_checked++;
    if (received[port].size() != expected.size()) begin
      error($sformatf(
            "%s port %0d: %0d records, expected %0d",
            plan.name,
            port,
            received[port].size(),
            expected.size()
            ));
    end
    foreach (expected[index]) begin
      if (index >= received[port].size()) break;
      records_checked++;
      if (received[port][index] !== expected[index]) begin
        error($sformatf(
              "%s port %0d record %0d:\n  got      %s\n  expected %s",
              plan.name,
              port,
              index,
              describe(
                  received[port][index]
              ),
              describe(
                  expected[index]
              )
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks on top of the model
  // ---------------------------------------------------------------------------

  function automatic int find_tcont(map_rec_t records[$], int tcont, int occurrence);
    int seen;
    seen = 0;
    foreach (records[index]) begin
      if (records[index].rec.kind == GRANT_ALLOC && int'(records[index].rec.tcont) == tcont) begin
        if (seen == occurrence) return index;
        seen++;
      end
    end
    return -1;
  endfunction

  task automatic directed(BuildPlan plan);
    map_rec_t expected[$];
    map_rec_t got     [$];
    int       index;
    run_build(plan, expected);
    got = received[plan.port];
    directed_checked++;
    case (plan.name)
      "split reserve": begin
        // The 31-word allocation goes whole after the region with a fresh overhead
        index = find_tcont(got, 101, 0);
        if (index < 0 || int'(got[index].rec.start) != 1000 + 20 + 200 + 12
            || int'(got[index].rec.size) != 31 || !got[index].rec.first
            || find_tcont(
                got, 101, 1
            ) >= 0) begin
          error("split reserve: 31-word allocation not placed whole after the region");
        end
      end
      "split both parts": begin
        index = find_tcont(got, 200, 0);
        if (index < 0 || int'(got[index].rec.size) != 2000 - 8 || int'(got[find_tcont(
                got, 200, 1
            )].rec.size) != 2100 - 1992) begin
          error("split both parts: first split wrong");
        end
        index = find_tcont(got, 201, 0);
        if (index < 0 || int'(got[index].rec.size) != 2780 - 16 || int'(got[find_tcont(
                got, 201, 1
            )].rec.size) != 16) begin
          error("split both parts: split leaving 16 words wrong");
        end
      end
      "region at word 0": begin
        if (got.size() == 0 || int'(got[0].rec.start) != 16 || got[0].rec.tcont != 904) begin
          error("region at word 0: region record not first");
        end
      end
      "16 regions and a quiet window": begin
        int quiet_records;
        quiet_records = 0;
        foreach (got[record]) quiet_records += int'(got[record].rec.kind == GRANT_QUIET);
        if (quiet_records != 1 || got.size() < 17) begin
          error("16 regions and a quiet window: region records missing");
        end
      end
      "empty map": begin
        if (got.size() != 1 || got[0].rec.kind != GRANT_EMPTY || !got[0].last) begin
          error("empty map: no single empty-map record");
        end
      end
      "burst ending at the last word": begin
        if (got.size() == 0
            || int'(got[got.size()-1].rec.start) + int'(got[got.size()-1].rec.size)
               != FRAME_WORDS) begin
          error("burst ending at the last word: last record does not end on word 38,879");
        end
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_packer_tb seed=%0d", seed);

    errors = 0;
    cuts_checked = 0;
    ready_percent = 100;
    seq_all_build = '0;
    for (int port = 0; port < PORTS; port++) seq_all_phase[port] = PHASE_IDLE;
    seq_all_phase_start = '0;
    seq_all_abort = '0;
    cfg_all_profile = '0;
    for (int port = 0; port < PORTS; port++) begin
      plc_all_region[port] = '0;
      plc_all_region_count[port] = '0;
    end
    for (int port = 0; port < PORTS; port++) begin
      build_number[port] = $urandom_range(65535, 0);
      next_alloc_cycle[port] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (!pck_seq_init_done) error("init done not set after reset");

    // Directed cases, one port at a time
    directed(plan_split_reserve(0));
    directed(plan_split_both(1));
    directed(plan_region_at_zero(2));
    directed(plan_full_regions(3));
    directed(plan_empty(4));
    directed(plan_frame_end(5));

    // Backpressure on the record output, including long stalls
    ready_percent = 15;
    directed(plan_full_regions(6));
    ready_percent = 0;
    fork
      directed(plan_split_both(7));
      begin
        repeat (3000) @(negedge clk);
        ready_percent = 40;
      end
    join
    ready_percent = 100;

    // Abort in the middle of packing, then a normal build of the same port
    begin
      BuildPlan plan;
      map_rec_t expected[$];
      plan = plan_full_regions(2);
      plan.name = "abort";
      plan.abort_after = 9;
      ready_percent = 50;
      run_build(plan, expected);
      ready_percent = 100;
      directed(plan_split_reserve(2));
    end

    // Sync in the cycle of the last record under backpressure, then the
    // next build of the port from the boundary phase that the sync started
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      BuildPlan plan;
      map_rec_t expected[$];
      plan = plan_full_regions(5);
      plan.name = "sync at the last record";
      plan.sync_at_last = 1;
      ready_percent = 30;
      run_build(plan, expected);
      ready_percent = 100;
      plan = plan_split_reserve(5);
      plan.after_cut = 1;
      directed(plan);
    end

    // Overrun in the surplus phase, then the next build of the port from the
    // boundary phase that the abort started
    begin
      BuildPlan plan;
      map_rec_t expected[$];
      plan = plan_full_regions(4);
      plan.name = "cut in surplus";
      plan.cut_in_surplus = 1;
      run_build(plan, expected);
      plan = plan_split_reserve(4);
      plan.after_cut = 1;
      directed(plan);
    end

    // Random builds on every port at once
    random_running = 1;
    fork
      begin
        while (random_running) begin
          repeat ($urandom_range(4000, 500)) @(negedge clk);
          case ($urandom_range(
              3, 0
          ))
            0: ready_percent = 100;
            1: ready_percent = 70;
            2: ready_percent = 25;
            default: ready_percent = 0;
          endcase
          if (ready_percent == 0) begin
            repeat ($urandom_range(600, 50)) @(negedge clk);
            ready_percent = 90;
          end
        end
        ready_percent = 100;
      end
      begin
        for (int port = 0; port < PORTS; port++) begin
          automatic int build_port = port;
          fork
            begin
              map_rec_t expected[$];
              repeat ($urandom_range(3000, 0)) @(negedge clk);
              for (int build = 0; build < RandomBuildsPerPort; build++) begin
                run_build(random_plan(build_port, build), expected);
                repeat ($urandom_range(200, 0)) @(negedge clk);
              end
            end
          join_none
        end
        wait fork;
        random_running = 0;
      end
    join


    $display(
        "maps %0d, records %0d, queries %0d, sums %0d, directed %0d, aborts %0d, cuts %0d, syncs at the last record %0d, stalls %0d",
        maps_checked, records_checked, queries_checked, sums_checked, directed_checked,
        aborts_checked, cuts_checked, syncs_at_last, stalled_cycles);
    $display(
        "T-CONT flags: %0d aborts held for %0d cycles, %0d late surplus requests set a flag, %0d pass starts cleared, %0d of them set",
        flag_hold_aborts, flag_holds_checked, flag_late_sets, flag_clears_checked, flag_clears_nonzero);
    if (errors == 0 && maps_checked >= 6 * PORTS && records_checked > 1000
        && queries_checked > 1000 && directed_checked == 14 && aborts_checked == 1
        && cuts_checked == 1 && syncs_at_last == 4 && stalled_cycles > 1000 && flag_hold_aborts == 2
        && flag_holds_checked > 100 && flag_clears_nonzero > PORTS) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
