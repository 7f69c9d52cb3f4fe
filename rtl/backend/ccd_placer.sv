// =============================================================================
// ccd_placer.sv
// Hints, reserved regions, quiet windows and capacity
// =============================================================================

module ccd_placer
  import ccd_pkg::*;
#(
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1)
) (
    input logic clk,
    input logic rst_n,

    // Sequencing
    input  logic   [PORT_W-1:0]              seq_wheel_port,
    input  logic                             seq_all_init_done,
    input  logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_frame,
    input  logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input  phase_e [ PORTS-1:0]              seq_all_phase,
    input  logic   [ PORTS-1:0]              seq_all_phase_start,
    input  logic   [ PORTS-1:0]              seq_all_abort,
    output logic   [ PORTS-1:0]              plc_seq_done,
    output logic                             plc_seq_init_done,

    // Hint stream
    input  logic              s_axis_hint_tvalid,
    output logic              s_axis_hint_tready,
    input  logic [      63:0] s_axis_hint_tdata,
    input  logic [PORT_W-1:0] s_axis_hint_tid,

    // Configuration, active generation
    input placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement,
    input profile_cfg_t   [PORTS-1:0][  PROFILES-1:0] cfg_all_profile,
    input tenant_cfg_t    [PORTS-1:0][   TENANTS-1:0] cfg_all_tenant,
    input logic           [PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax,

    // T-CONT reads of the placements
    output logic                       plc_cfg_tcont_req_valid,
    output logic       [   PORT_W-1:0] plc_cfg_tcont_req_port,
    output logic       [  TCONT_W-1:0] plc_cfg_tcont_req_index,
    input  logic                       cfg_plc_tcont_rsp_valid,
    input  tcont_cfg_t                 cfg_plc_tcont_rsp_entry,
    input  logic       [PROFILE_W-1:0] cfg_plc_tcont_rsp_profile,

    // Packer sums after the pass
    input logic [PORTS-1:0][TCONT_W:0] pck_plc_alloc_count,
    input logic [PORTS-1:0][CAP_W-1:0] pck_plc_alloc_words,
    input logic [PORTS-1:0][CAP_W-1:0] pck_plc_overhead_words,

    // Quiet-window requests
    input  logic                     reg_plc_quiet_valid,
    input  logic    [    PORT_W-1:0] reg_plc_quiet_port,
    input  logic    [   FRAME_W-1:0] reg_plc_quiet_stamp,
    input  logic    [   FRAME_W-1:0] reg_plc_quiet_frame,
    input  logic    [    WORD_W-1:0] reg_plc_quiet_length,
    input  logic    [ALLOC_ID_W-1:0] reg_plc_quiet_alloc_id,
    output logic                     plc_reg_quiet_done,
    output result_e                  plc_reg_quiet_result,
    output logic    [     PORTS-1:0] plc_reg_quiet_pending,
    output logic    [     PORTS-1:0] plc_reg_quiet_deferred,

    // Regions
    output region_t [PORTS-1:0][     RegionSlots-1:0] plc_all_region,
    output logic    [PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count,

    // Capacity and budget
    output logic [PORTS-1:0]                   plc_tns_cap_valid,
    output logic [PORTS-1:0][       CAP_W-1:0] plc_tns_capacity,
    output logic [PORTS-1:0][RECORD_CNT_W-1:0] plc_tns_budget,

    // Events
    output logic              plc_evt_late,
    output logic [PORT_W-1:0] plc_evt_late_port,
    output logic              plc_evt_dropped,
    output logic [PORT_W-1:0] plc_evt_dropped_port,
    output logic              plc_evt_quiet_placed,
    output logic [PORT_W-1:0] plc_evt_quiet_placed_port,
    output logic              plc_evt_quiet_deferred,
    output logic [PORT_W-1:0] plc_evt_quiet_deferred_port
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int HintSlots = HINT_AHEAD;
  localparam int HintSlotWidth = $clog2(HintSlots);
  localparam int GapCount = PLACEMENTS + 1;
  localparam int GapIndexWidth = $clog2(GapCount);
  localparam int RankWidth = $clog2(PLACEMENTS + 1);
  localparam int CostWidth = CAP_W + 4;
  localparam int PlaceIndexWidth = $clog2(PLACEMENTS);
  localparam int BoundaryStages = 9;

  localparam logic [WORD_W-1:0] FrameEnd = WORD_W'(FRAME_WORDS);

  typedef struct packed {
    logic                  enable;
    logic [TENANT_W-1:0]   tenant;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
  } fetched_t;

  typedef struct packed {
    logic [PORT_W-1:0]          port;
    logic [PlaceIndexWidth-1:0] place;
  } fetch_tag_t;

  typedef struct packed {
    logic [WORD_W-1:0]        length;
    logic [WORD_W-1:0]        start;
    logic [GapIndexWidth-1:0] index;
  } gap_t;


  function automatic gap_t larger_gap(gap_t earlier, gap_t later);
    return (later.length > earlier.length) ? later : earlier;
  endfunction

  // Due when the low period_log bits of the frame equal those of the phase
  function automatic logic due_in(logic [7:0] frame_low, logic [7:0] phase, logic [2:0] period_log);
    logic [7:0] mask;
    mask = ~(8'hFF << period_log);
    return ((frame_low ^ phase) & mask) == 8'h00;
  endfunction

  assign plc_seq_init_done = 1'b1;

  // ===========================================================================
  // Hints
  // ===========================================================================

  logic [   PLACEMENTS-1:0]             hints_builder_valid;
  logic [   PLACEMENTS-1:0][WORD_W-1:0] hints_builder_words;
  logic                                 boundary_load;
  logic [              7:0]             load_frame_low;
  logic [HintSlotWidth-1:0]             load_slot;

  ccd_hint_store u_hint_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_all_init_done    (seq_all_init_done),
      .seq_all_frame        (seq_all_frame),
      .cfg_all_placement    (cfg_all_placement),
      .s_axis_hint_tvalid   (s_axis_hint_tvalid),
      .s_axis_hint_tready   (s_axis_hint_tready),
      .s_axis_hint_tdata    (s_axis_hint_tdata),
      .s_axis_hint_tid      (s_axis_hint_tid),
      .builder_hints_consume(boundary_load),
      .builder_hints_port   (seq_wheel_port),
      .builder_hints_slot   (load_slot),
      .hints_builder_valid  (hints_builder_valid),
      .hints_builder_words  (hints_builder_words),
      .plc_evt_late         (plc_evt_late),
      .plc_evt_late_port    (plc_evt_late_port),
      .plc_evt_dropped      (plc_evt_dropped),
      .plc_evt_dropped_port (plc_evt_dropped_port)
  );

  // ===========================================================================
  // T-CONT fetch
  // ===========================================================================

  // The boundary phase of a port reads the T-CONT entry of each enabled
  // placement, one per turn in the wheel cycle of the port. The selection is
  // made in the cycle before, so the request leaves from flops.

  logic       [          PORTS-1:0]                 boundary_armed_s1;
  logic       [          PORTS-1:0]                 boundary_armed_s2;
  logic       [          PORTS-1:0][PLACEMENTS-1:0] fetch_pending;
  logic       [          PORTS-1:0]                 fetch_open;
  logic       [          PORTS-1:0]                 boundary_own;
  fetched_t   [          PORTS-1:0][PLACEMENTS-1:0] fetched;
  logic       [         PORT_W-1:0]                 select_port;
  logic       [     PLACEMENTS-1:0]                 select_pending;
  logic                                             select_valid;
  logic       [PlaceIndexWidth-1:0]                 select_place;
  logic       [                3:1]                 fetch_valid;
  fetch_tag_t [                3:1]                 fetch_tag;
  logic       [PlaceIndexWidth-1:0]                 request_place;
  logic                                             fetch_write;
  logic                                             fetch_complete;

  assign select_port    = seq_wheel_port + 1'b1;
  assign select_pending = fetch_pending[select_port];
  assign select_valid   = |select_pending;

  // Lowest pending placement
  always_comb begin
    select_place = '0;
    for (int place = PLACEMENTS - 1; place >= 0; place--) begin
      if (select_pending[place]) begin
        select_place = PlaceIndexWidth'(place);
      end
    end
  end

  // Request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_cfg_tcont_req_valid <= 1'b0;
    end else begin
      plc_cfg_tcont_req_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      plc_cfg_tcont_req_port  <= select_port;
      plc_cfg_tcont_req_index <= cfg_all_placement[select_port][select_place].tcont;
      request_place           <= select_place;
    end
  end

  // Requests in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= '0;
    end else begin
      fetch_valid <= {fetch_valid[2:1], plc_cfg_tcont_req_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (plc_cfg_tcont_req_valid) begin
      fetch_tag[1] <= '{port: plc_cfg_tcont_req_port, place: request_place};
    end
    if (fetch_valid[1]) begin
      fetch_tag[2] <= fetch_tag[1];
    end
    if (fetch_valid[2]) begin
      fetch_tag[3] <= fetch_tag[2];
    end
  end

  assign fetch_write = fetch_valid[3] && cfg_plc_tcont_rsp_valid;

  // Service levels belong to the pass
  logic unused_entry_fields;

  assign unused_entry_fields = ^{
      cfg_plc_tcont_rsp_entry.weight_be,
      cfg_plc_tcont_rsp_entry.weight_na,
      cfg_plc_tcont_rsp_entry.reporting,
      cfg_plc_tcont_rsp_entry.onu,
      cfg_plc_tcont_rsp_entry.besteffort,
      cfg_plc_tcont_rsp_entry.nonassured,
      cfg_plc_tcont_rsp_entry.assured,
      cfg_plc_tcont_rsp_entry.fixed
  };

  // A port has all its entries when nothing was left to select for it in the
  // cycle before its wheel cycle. The last response came five cycles before
  // that wheel cycle. The test is made a cycle early to keep the builder load
  // enable off the wheel multiplexers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_complete <= 1'b0;
    end else begin
      fetch_complete <= fetch_open[select_port] && !select_valid
          && !boundary_armed_s2[select_port] && !seq_all_abort[select_port];
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_fetch
    logic selected;
    logic loaded;

    assign selected = select_valid && (select_port == PORT_W'(port));
    assign loaded   = boundary_load && (seq_wheel_port == PORT_W'(port));

    // A fetch armed by a late start before the abort belongs to the cut
    // build and is dropped. A late start in the abort cycle is the new
    // build's.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_armed_s1[port] <= 1'b0;
        boundary_armed_s2[port] <= 1'b0;
      end else begin
        boundary_armed_s1[port] <= seq_all_phase_start[port]
            && (seq_all_phase[port] == PHASE_BOUNDARY);
        boundary_armed_s2[port] <= boundary_armed_s1[port] && !seq_all_abort[port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_open[port]    <= 1'b0;
        fetch_pending[port] <= '0;
      end else if (seq_all_abort[port]) begin
        fetch_open[port]    <= 1'b0;
        fetch_pending[port] <= '0;
      end else if (boundary_armed_s2[port]) begin
        fetch_open[port] <= 1'b1;
        for (int place = 0; place < PLACEMENTS; place++) begin
          fetch_pending[port][place] <= cfg_all_placement[port][place].enable;
        end
      end else begin
        if (selected) begin
          fetch_pending[port][select_place] <= 1'b0;
        end
        if (loaded) begin
          fetch_open[port] <= 1'b0;
        end
      end
    end

    for (genvar place = 0; place < PLACEMENTS; place++) begin : g_place
      always_ff @(posedge clk) begin
        if (fetch_write && (fetch_tag[3].port == PORT_W'(port))
            && (fetch_tag[3].place == PlaceIndexWidth'(place))) begin
          fetched[port][place] <= '{
              enable: cfg_plc_tcont_rsp_entry.enable,
              tenant: cfg_plc_tcont_rsp_entry.tenant,
              profile: cfg_plc_tcont_rsp_profile,
              alloc_id: cfg_plc_tcont_rsp_entry.alloc_id
          };
        end
      end
    end
  end

  // ===========================================================================
  // Region builder
  // ===========================================================================

  // A port loads the builder in its wheel cycle once its fetch is complete.
  // The boundary job is a pipeline, and each step holds its own port:
  //
  //   Step  Work
  //   0     load placements, fetched entries, overheads and hints
  //   1     candidate regions and their costs
  //   2     ordering matrix
  //   3     ranks and count
  //   4     sorted list
  //   5     list and region cost written, gaps of the frame
  //   6-8   largest gap
  //   9     largest gap written, done
  //
  // The candidates of step 1 are still read in step 4, so a load waits until
  // the previous one is three cycles old.

  logic [BoundaryStages:1]             boundary_step;
  logic [BoundaryStages:1][PORT_W-1:0] boundary_port;

  assign boundary_load = fetch_complete && !boundary_step[1] && !boundary_step[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_step <= '0;
    end else begin
      boundary_step <= {boundary_step[BoundaryStages-1:1], boundary_load};
    end
  end

  always_ff @(posedge clk) begin
    if (boundary_load) begin
      boundary_port[1] <= seq_wheel_port;
    end
    for (int step = 1; step < BoundaryStages; step++) begin
      if (boundary_step[step]) begin
        boundary_port[step+1] <= boundary_port[step];
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Step 0: load
  // ---------------------------------------------------------------------------

  placement_cfg_t [PLACEMENTS-1:0]                 raw_placement;
  logic           [PLACEMENTS-1:0]                 raw_enabled;
  logic           [PLACEMENTS-1:0][OVERHEAD_W-1:0] raw_overhead;
  logic           [PLACEMENTS-1:0][ PROFILE_W-1:0] raw_profile;
  logic           [PLACEMENTS-1:0][  TENANT_W-1:0] raw_tenant;
  logic           [PLACEMENTS-1:0][ALLOC_ID_W-1:0] raw_alloc_id;
  logic           [PLACEMENTS-1:0]                 raw_hint_valid;
  logic           [PLACEMENTS-1:0][    WORD_W-1:0] raw_hint_words;
  logic           [           7:0]                 raw_frame_low;
  logic           [OVERHEAD_W-1:0]                 raw_hmax;

  fetched_t       [PLACEMENTS-1:0]                 load_fetched;

  assign load_frame_low = seq_all_build[seq_wheel_port][7:0] + 1'b1;
  assign load_slot = load_frame_low[HintSlotWidth-1:0];
  assign load_fetched = fetched[seq_wheel_port];

  always_ff @(posedge clk) begin
    if (boundary_load) begin
      raw_frame_low <= load_frame_low;
      raw_hmax <= cfg_all_hmax[seq_wheel_port];
      for (int place = 0; place < PLACEMENTS; place++) begin
        raw_placement[place] <= cfg_all_placement[seq_wheel_port][place];
        raw_enabled[place] <= load_fetched[place].enable
            && cfg_all_tenant[seq_wheel_port][load_fetched[place].tenant].enable;
        raw_overhead[place] <= cfg_all_profile[seq_wheel_port]
            [load_fetched[place].profile].overhead;
        raw_profile[place] <= load_fetched[place].profile;
        raw_tenant[place] <= load_fetched[place].tenant;
        raw_alloc_id[place] <= load_fetched[place].alloc_id;
        raw_hint_valid[place] <= hints_builder_valid[place];
        raw_hint_words[place] <= hints_builder_words[place];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step 1: candidate regions
  // ---------------------------------------------------------------------------

  logic    [PLACEMENTS-1:0]                candidate_valid;
  region_t [PLACEMENTS-1:0]                candidate;
  logic    [PLACEMENTS-1:0][CostWidth-1:0] candidate_cost;

  always_ff @(posedge clk) begin
    if (boundary_step[1]) begin
      for (int place = 0; place < PLACEMENTS; place++) begin
        logic [WORD_W-1:0] words;
        logic              valid;
        words = raw_placement[place].cooperative ? raw_hint_words[place]
                                                 : raw_placement[place].words;
        valid = raw_placement[place].enable &&
            due_in(raw_frame_low, raw_placement[place].phase, raw_placement[place].period_log) &&
            raw_enabled[place] && (!raw_placement[place].cooperative || raw_hint_valid[place]);
        candidate_valid[place] <= valid;
        candidate[place] <= '{
            kind: GRANT_ALLOC,
            region_start: raw_placement[place].start - WORD_W'(raw_overhead[place]),
            region_end: raw_placement[place].start + words,
            payload_start: raw_placement[place].start,
            words: words,
            tcont: raw_placement[place].tcont,
            tenant: raw_tenant[place],
            alloc_id: raw_alloc_id[place],
            profile: raw_profile[place]
        };
        candidate_cost[place] <= valid ? CostWidth'(words) + CostWidth'(raw_overhead[place])
            + CostWidth'(raw_hmax) + CostWidth'(SPLIT_SLACK) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps 2 to 4: ordering by region start
  // ---------------------------------------------------------------------------

  // ahead_of[i][j]: candidate j sorts ahead of candidate i
  logic    [ PLACEMENTS-1:0][PLACEMENTS-1:0] ahead_of;
  logic    [ PLACEMENTS-1:0][ RankWidth-1:0] rank;
  logic    [  RankWidth-1:0]                 sorted_count;
  logic    [RegionSlots-1:0]                 sorted_valid;
  region_t [RegionSlots-1:0]                 sorted;

  always_ff @(posedge clk) begin
    if (boundary_step[2]) begin
      for (int self = 0; self < PLACEMENTS; self++) begin
        for (int other = 0; other < PLACEMENTS; other++) begin
          ahead_of[self][other] <= candidate_valid[other] && (other != self)
              && ((candidate[other].region_start < candidate[self].region_start)
                  || ((candidate[other].region_start == candidate[self].region_start)
                      && (other < self)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (boundary_step[3]) begin
      for (int self = 0; self < PLACEMENTS; self++) begin
        rank[self] <= RankWidth'($countones(ahead_of[self]));
      end
      sorted_count <= RankWidth'($countones(candidate_valid));
    end
  end



  always_ff @(posedge clk) begin
    if (boundary_step[4]) begin
      for (int slot = 0; slot < RegionSlots; slot++) begin
        region_t entry;
        entry = '0;
        for (int place = 0; place < PLACEMENTS; place++) begin
          if (candidate_valid[place] && (rank[place] == RankWidth'(slot))) begin
            entry = region_t'(entry | candidate[place]);
          end
        end
        sorted[slot] <= entry;
        sorted_valid[slot] <= (slot < int'(sorted_count));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step 5: gaps, steps 6 to 8: largest gap
  // ---------------------------------------------------------------------------

  gap_t [GapCount-1:0] gap;
  gap_t [         8:0] gap_round1;
  gap_t [         4:0] gap_round2;
  gap_t [         2:0] gap_round3;
  gap_t [         1:0] gap_round4;
  gap_t                gap_best;

  always_ff @(posedge clk) begin
    if (boundary_step[5]) begin
      for (int index = 0; index < GapCount; index++) begin
        logic [WORD_W-1:0] gap_start;
        logic [WORD_W-1:0] gap_end;
        gap_start = (index == 0) ? '0 : sorted[index-1].region_end;
        gap_end   = sorted_valid[index] ? sorted[index].region_start : FrameEnd;
        gap[index].index <= GapIndexWidth'(index);
        gap[index].start <= gap_start;
        if ((index == 0 || sorted_valid[index-1]) && (gap_end > gap_start)) begin
          gap[index].length <= gap_end - gap_start;
        end else begin
          gap[index].length <= '0;
        end
      end
    end
  end

  // Tournament in which the earlier gap wins a tie
  always_ff @(posedge clk) begin
    if (boundary_step[6]) begin
      for (int pair = 0; pair < 8; pair++) begin
        gap_round1[pair] <= larger_gap(gap[2*pair], gap[2*pair+1]);
      end
      gap_round1[8] <= gap[16];
    end
    if (boundary_step[7]) begin
      for (int pair = 0; pair < 4; pair++) begin
        gap_round2[pair] <= larger_gap(gap_round1[2*pair], gap_round1[2*pair+1]);
      end
      gap_round2[4] <= gap_round1[8];
    end
    if (boundary_step[8]) begin
      gap_round3[0] <= larger_gap(gap_round2[0], gap_round2[1]);
      gap_round3[1] <= larger_gap(gap_round2[2], gap_round2[3]);
      gap_round3[2] <= gap_round2[4];
    end
  end

  assign gap_round4[0] = larger_gap(gap_round3[0], gap_round3[1]);
  assign gap_round4[1] = gap_round3[2];
  assign gap_best = larger_gap(gap_round4[0], gap_round4[1]);

  // Region cost sum, one adder level per cycle
  logic [7:0][CostWidth-1:0] cost_round1;
  logic [3:0][CostWidth-1:0] cost_round2;
  logic [1:0][CostWidth-1:0] cost_round3;

  always_ff @(posedge clk) begin
    if (boundary_step[2]) begin
      for (int pair = 0; pair < 8; pair++) begin
        cost_round1[pair] <= candidate_cost[2*pair] + candidate_cost[2*pair+1];
      end
    end
    if (boundary_step[3]) begin
      for (int pair = 0; pair < 4; pair++) begin
        cost_round2[pair] <= cost_round1[2*pair] + cost_round1[2*pair+1];
      end
    end
    if (boundary_step[4]) begin
      cost_round3[0] <= cost_round2[0] + cost_round2[1];
      cost_round3[1] <= cost_round2[2] + cost_round2[3];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port region state
  // ---------------------------------------------------------------------------

  logic    [           PORTS-1:0][CostWidth-1:0] region_cost;
  gap_t    [           PORTS-1:0]                region_gap;
  logic    [RegionCountWidth-1:0]                sorted_list_count;
  logic                                          capacity_builder_write;
  logic    [          PORT_W-1:0]                capacity_builder_port;
  region_t [     RegionSlots-1:0]                capacity_builder_list;
  logic    [RegionCountWidth-1:0]                capacity_builder_count;
  logic                                          capacity_builder_done;

  assign sorted_list_count = RegionCountWidth'($countones(sorted_valid));

  // The sorted list at the boundary, or the list with a placed window
  for (genvar port = 0; port < PORTS; port++) begin : g_region_port
    logic boundary_write;
    logic capacity_write;

    assign boundary_write = boundary_step[5] && (boundary_port[5] == PORT_W'(port));
    assign capacity_write = capacity_builder_write && (capacity_builder_port == PORT_W'(port));

    always_ff @(posedge clk) begin
      if (boundary_write) begin
        plc_all_region[port] <= sorted;
      end else if (capacity_write) begin
        plc_all_region[port] <= capacity_builder_list;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plc_all_region_count[port] <= '0;
      end else if (boundary_write) begin
        plc_all_region_count[port] <= sorted_list_count;
      end else if (capacity_write) begin
        plc_all_region_count[port] <= capacity_builder_count;
      end
    end

    always_ff @(posedge clk) begin
      if (boundary_write) begin
        region_cost[port] <= cost_round3[0] + cost_round3[1];
      end
      if (boundary_step[BoundaryStages] && (boundary_port[BoundaryStages] == PORT_W'(port))) begin
        region_gap[port] <= gap_best;
      end
    end
  end



  // ===========================================================================
  // Capacity step and quiet windows
  // ===========================================================================

  logic [PORTS-1:0][       WORD_W-1:0] region_gap_start;
  logic [PORTS-1:0][       WORD_W-1:0] region_gap_length;
  logic [PORTS-1:0][GapIndexWidth-1:0] region_gap_index;

  for (genvar port = 0; port < PORTS; port++) begin : g_gap
    assign region_gap_start[port]  = region_gap[port].start;
    assign region_gap_length[port] = region_gap[port].length;
    assign region_gap_index[port]  = region_gap[port].index;
  end

  ccd_placer_capacity u_capacity (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_wheel_port             (seq_wheel_port),
      .seq_all_build              (seq_all_build),
      .seq_all_phase              (seq_all_phase),
      .seq_all_phase_start        (seq_all_phase_start),
      .seq_all_abort              (seq_all_abort),
      .cfg_all_hmax               (cfg_all_hmax),
      .pck_plc_alloc_count        (pck_plc_alloc_count),
      .pck_plc_alloc_words        (pck_plc_alloc_words),
      .pck_plc_overhead_words     (pck_plc_overhead_words),
      .plc_all_region             (plc_all_region),
      .plc_all_region_count       (plc_all_region_count),
      .builder_capacity_cost      (region_cost),
      .builder_capacity_gap_start (region_gap_start),
      .builder_capacity_gap_length(region_gap_length),
      .builder_capacity_gap_index (region_gap_index),
      .capacity_builder_write     (capacity_builder_write),
      .capacity_builder_port      (capacity_builder_port),
      .capacity_builder_list      (capacity_builder_list),
      .capacity_builder_count     (capacity_builder_count),
      .capacity_builder_done      (capacity_builder_done),
      .reg_plc_quiet_valid        (reg_plc_quiet_valid),
      .reg_plc_quiet_port         (reg_plc_quiet_port),
      .reg_plc_quiet_stamp        (reg_plc_quiet_stamp),
      .reg_plc_quiet_frame        (reg_plc_quiet_frame),
      .reg_plc_quiet_length       (reg_plc_quiet_length),
      .reg_plc_quiet_alloc_id     (reg_plc_quiet_alloc_id),
      .plc_reg_quiet_done         (plc_reg_quiet_done),
      .plc_reg_quiet_result       (plc_reg_quiet_result),
      .plc_reg_quiet_pending      (plc_reg_quiet_pending),
      .plc_reg_quiet_deferred     (plc_reg_quiet_deferred),
      .plc_tns_cap_valid          (plc_tns_cap_valid),
      .plc_tns_capacity           (plc_tns_capacity),
      .plc_tns_budget             (plc_tns_budget),
      .plc_evt_quiet_placed       (plc_evt_quiet_placed),
      .plc_evt_quiet_placed_port  (plc_evt_quiet_placed_port),
      .plc_evt_quiet_deferred     (plc_evt_quiet_deferred),
      .plc_evt_quiet_deferred_port(plc_evt_quiet_deferred_port)
  );

  // Done of the boundary and capacity phases
  // A boundary job that an abort meets runs to its end without a done, so
  // that the done cannot count for the new build.
  for (genvar port = 0; port < PORTS; port++) begin : g_boundary_own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_own[port] <= 1'b0;
      end else if (seq_all_abort[port]) begin
        boundary_own[port] <= 1'b0;
      end else if (boundary_load && (seq_wheel_port == PORT_W'(port))) begin
        boundary_own[port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_seq_done <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        plc_seq_done[port] <= (boundary_step[BoundaryStages]
            && (boundary_port[BoundaryStages] == PORT_W'(port)) && boundary_own[port]
            && !seq_all_abort[port])
            || (capacity_builder_done && (capacity_builder_port == PORT_W'(port)));
      end
    end
  end

endmodule
