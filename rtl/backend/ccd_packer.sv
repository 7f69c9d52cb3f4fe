// =============================================================================
// ccd_packer.sv
// Burst packing of the grant table into map records
// =============================================================================

// Slot plan of the packing engine, in cycles after the wheel cycle s of port
// p. One turn places at most one record.
//
//   Offset  Work
//   -1      select the region, cursor and next ONU of the port
//   0       room and burst ends from the selection, mode and queue check
//   1       decide, write the port state, load the output; read the next ONU
//   2       ONU entry in, overhead added to the position; read the next node
//   3       node in, written to the port state
//
// Offset -1 reads the port state in the cycle before the turn. The last
// write of the previous turn lands at offset 3, four cycles earlier.
//
// Each record is held per port for one turn before it goes out, so the last
// record of a map can carry its flag without looking ahead.

module ccd_packer
  import ccd_pkg::*;
#(
    parameter  int QUEUE_DEPTH      = 4,
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1)
) (
    input logic clk,
    input logic rst_n,

    // Sequencing
    input  logic   [PORT_W-1:0]              seq_wheel_port,
    input  logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input  phase_e [ PORTS-1:0]              seq_all_phase,
    input  logic   [ PORTS-1:0]              seq_all_phase_start,
    input  logic   [ PORTS-1:0]              seq_all_abort,
    output logic   [ PORTS-1:0]              pck_seq_done,
    output logic                             pck_seq_init_done,

    // Configuration
    input profile_cfg_t [PORTS-1:0][PROFILES-1:0] cfg_all_profile,

    // Allocation requests
    input logic       sla_pck_alloc_valid,
    input alloc_req_t sla_pck_alloc,
    input logic       tns_pck_alloc_valid,
    input alloc_req_t tns_pck_alloc,

    // Allocation queries
    input  logic               tns_pck_query_valid,
    input  logic [ PORT_W-1:0] tns_pck_query_port,
    input  logic [TCONT_W-1:0] tns_pck_query_tcont,
    input  logic [  ONU_W-1:0] tns_pck_query_onu,
    output logic               pck_tns_query_tcont_has,
    output logic               pck_tns_query_onu_has,

    // Calendar
    output logic [PORTS-1:0][TCONTS-1:0] pck_cal_tcont_has,

    // Placer
    output logic    [PORTS-1:0][           TCONT_W:0] pck_plc_alloc_count,
    output logic    [PORTS-1:0][           CAP_W-1:0] pck_plc_alloc_words,
    output logic    [PORTS-1:0][           CAP_W-1:0] pck_plc_overhead_words,
    input  region_t [PORTS-1:0][     RegionSlots-1:0] plc_all_region,
    input  logic    [PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count,

    // Map writer
    output logic     pck_map_rec_valid,
    output map_rec_t pck_map_rec,
    input  logic     pck_map_rec_ready
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PACK_IDLE  = 3'd0,
    PACK_START = 3'd1,
    PACK_PLACE = 3'd2,
    PACK_TAIL  = 3'd3,
    PACK_LAST  = 3'd4
  } pack_mode_e;

  // Signed room and positions, wide enough for a word count past the frame
  localparam int SpanWidth = WORD_W + 2;
  localparam logic [WORD_W-1:0] FrameEnd = WORD_W'(FRAME_WORDS);
  localparam logic [SpanWidth-1:0] MinGrantSpan = SpanWidth'(MIN_GRANT);
  localparam logic [WORD_W-1:0] MinGrantWords = WORD_W'(MIN_GRANT);
  localparam logic [WORD_W-1:0] SplitWordsMin = WORD_W'(2 * MIN_GRANT);

  // ---------------------------------------------------------------------------
  // Wheel
  // ---------------------------------------------------------------------------

  // Local copies of the wheel, registered so that the port selections start
  // at flops of this unit. wheel_port equals seq_wheel_port in every cycle
  // after reset, and ahead_port is one port later for offset -1.
  logic [PORT_W-1:0] wheel_port;
  logic [PORT_W-1:0] ahead_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_port <= '0;
      ahead_port <= PORT_W'(1);
    end else begin
      wheel_port <= seq_wheel_port + PORT_W'(1);
      ahead_port <= seq_wheel_port + PORT_W'(2);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant table
  // ---------------------------------------------------------------------------


  logic [     PORTS-1:0]           table_engine_idle;
  logic [     PORTS-1:0][ONUS-1:0] table_engine_onu_map;
  logic                            engine_table_onu_read_s1;
  logic [    PORT_W-1:0]           engine_table_onu_port_s1;
  logic [     ONU_W-1:0]           engine_table_onu_index_s1;
  logic [   TCONT_W-1:0]           table_engine_onu_head_s2;
  logic [   TCONT_W-1:0]           table_engine_onu_tail_s2;
  logic [ PROFILE_W-1:0]           table_engine_onu_profile_s2;
  logic                            engine_table_node_read_s2;
  logic [    PORT_W-1:0]           engine_table_node_port_s2;
  logic [   TCONT_W-1:0]           engine_table_node_index_s2;
  logic [   TCONT_W-1:0]           table_engine_node_next_s3;
  logic [    WORD_W-1:0]           table_engine_node_words_s3;
  logic [ALLOC_ID_W-1:0]           table_engine_node_alloc_id_s3;
  logic [  TENANT_W-1:0]           table_engine_node_tenant_s3;

  ccd_grant_table #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_grant_table (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .seq_wheel_port               (wheel_port),
      .seq_all_phase                (seq_all_phase),
      .seq_all_phase_start          (seq_all_phase_start),
      .seq_all_abort                (seq_all_abort),
      .cfg_all_profile              (cfg_all_profile),
      .sla_pck_alloc_valid          (sla_pck_alloc_valid),
      .sla_pck_alloc                (sla_pck_alloc),
      .tns_pck_alloc_valid          (tns_pck_alloc_valid),
      .tns_pck_alloc                (tns_pck_alloc),
      .tns_pck_query_valid          (tns_pck_query_valid),
      .tns_pck_query_port           (tns_pck_query_port),
      .tns_pck_query_tcont          (tns_pck_query_tcont),
      .tns_pck_query_onu            (tns_pck_query_onu),
      .pck_tns_query_tcont_has      (pck_tns_query_tcont_has),
      .pck_tns_query_onu_has        (pck_tns_query_onu_has),
      .pck_cal_tcont_has            (pck_cal_tcont_has),
      .pck_plc_alloc_count          (pck_plc_alloc_count),
      .pck_plc_alloc_words          (pck_plc_alloc_words),
      .pck_plc_overhead_words       (pck_plc_overhead_words),
      .table_engine_idle            (table_engine_idle),
      .table_engine_onu_map         (table_engine_onu_map),
      .engine_table_onu_read_s1     (engine_table_onu_read_s1),
      .engine_table_onu_port_s1     (engine_table_onu_port_s1),
      .engine_table_onu_index_s1    (engine_table_onu_index_s1),
      .table_engine_onu_head_s2     (table_engine_onu_head_s2),
      .table_engine_onu_tail_s2     (table_engine_onu_tail_s2),
      .table_engine_onu_profile_s2  (table_engine_onu_profile_s2),
      .engine_table_node_read_s2    (engine_table_node_read_s2),
      .engine_table_node_port_s2    (engine_table_node_port_s2),
      .engine_table_node_index_s2   (engine_table_node_index_s2),
      .table_engine_node_next_s3    (table_engine_node_next_s3),
      .table_engine_node_words_s3   (table_engine_node_words_s3),
      .table_engine_node_alloc_id_s3(table_engine_node_alloc_id_s3),
      .table_engine_node_tenant_s3  (table_engine_node_tenant_s3)
  );

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------

  pack_mode_e [           PORTS-1:0]                       pack_mode;
  logic       [           PORTS-1:0][          WORD_W-1:0] pack_position;
  logic       [           PORTS-1:0]                       pack_placed;
  logic       [           PORTS-1:0][RegionCountWidth-1:0] pack_region_index;
  logic       [           PORTS-1:0][          WORD_W-1:0] pack_remaining;
  logic       [           PORTS-1:0][      OVERHEAD_W-1:0] pack_overhead;
  logic       [           PORTS-1:0][       PROFILE_W-1:0] pack_profile;
  logic       [           PORTS-1:0][         TCONT_W-1:0] pack_onu_tail;
  logic       [           PORTS-1:0][         TCONT_W-1:0] pack_node_tcont;
  logic       [           PORTS-1:0][         TCONT_W-1:0] pack_node_next;
  logic       [           PORTS-1:0][      ALLOC_ID_W-1:0] pack_node_alloc_id;
  logic       [           PORTS-1:0][        TENANT_W-1:0] pack_node_tenant;
  logic       [           PORTS-1:0]                       pack_held_valid;
  map_rec_t   [           PORTS-1:0]                       pack_held;

  // ---------------------------------------------------------------------------
  // Offset -1: selection
  // ---------------------------------------------------------------------------

  logic       [          PORT_W-1:0]                       port_ahead;
  logic                                                    select_ahead;
  logic       [RegionCountWidth-1:0]                       region_index_ahead;
  logic                                                    region_valid_ahead;
  region_t                                                 region_ahead;
  logic                                                    onu_any_ahead;
  logic       [           ONU_W-1:0]                       onu_next_ahead;

  assign port_ahead = ahead_port;
  // The packing start can come in this cycle, so the phase decides, not the
  // mode
  assign select_ahead = (seq_all_phase[port_ahead] == PHASE_PACKING);
  assign region_index_ahead = pack_region_index[port_ahead];

  always_comb begin
    region_valid_ahead = region_index_ahead < plc_all_region_count[port_ahead];
    region_ahead = '0;
    for (int slot = 0; slot < RegionSlots; slot++) begin
      if (region_index_ahead == RegionCountWidth'(slot)) begin
        region_ahead = plc_all_region[port_ahead][slot];
      end
    end
  end

  // Next ONU by a two-level find-first over the ONUs not yet packed
  localparam int OnuGroups = 16;
  localparam int OnuGroupSize = ONUS / OnuGroups;
  localparam int OnuGroupWidth = $clog2(OnuGroups);
  localparam int OnuMemberWidth = $clog2(OnuGroupSize);

  function automatic logic [3:0] first_of_16(logic [15:0] bits);
    logic [3:0] index;
    index = '0;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) begin
        index = 4'(bit_index);
      end
    end
    return index;
  endfunction

  logic [          ONUS-1:0]                   onu_map_ahead;
  logic [     OnuGroups-1:0]                   onu_group_any_ahead;
  logic [     OnuGroups-1:0][OnuGroupSize-1:0] onu_groups_ahead;
  logic [ OnuGroupWidth-1:0]                   onu_group_ahead;
  logic [OnuMemberWidth-1:0]                   onu_member_ahead;

  assign onu_map_ahead = table_engine_onu_map[port_ahead];
  assign onu_groups_ahead = onu_map_ahead;

  for (genvar group = 0; group < OnuGroups; group++) begin : g_onu_group
    assign onu_group_any_ahead[group] = |onu_groups_ahead[group];
  end

  assign onu_any_ahead = |onu_group_any_ahead;
  assign onu_group_ahead = first_of_16(onu_group_any_ahead);
  assign onu_member_ahead = first_of_16(onu_groups_ahead[onu_group_ahead]);
  assign onu_next_ahead = {onu_group_ahead, onu_member_ahead};

  logic                     region_valid_s0;
  region_t                  region_s0;
  logic    [    WORD_W-1:0] position_s0;
  logic    [    WORD_W-1:0] remaining_s0;
  logic    [OVERHEAD_W-1:0] overhead_s0;
  logic                     onu_any_s0;
  logic    [     ONU_W-1:0] onu_next_s0;

  always_ff @(posedge clk) begin
    if (select_ahead) begin
      region_valid_s0 <= region_valid_ahead;
      region_s0       <= region_ahead;
      position_s0     <= pack_position[port_ahead];
      remaining_s0    <= pack_remaining[port_ahead];
      overhead_s0     <= pack_overhead[port_ahead];
      onu_any_s0      <= onu_any_ahead;
      onu_next_s0     <= onu_next_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Offset 0: room and burst ends
  // ---------------------------------------------------------------------------

  logic                       issue_s0;
  logic       [   PORT_W-1:0] port_s0;
  pack_mode_e                 mode_s0;
  logic       [   WORD_W-1:0] region_start_s0;
  logic       [SpanWidth-1:0] room_s0;
  logic       [   WORD_W-1:0] end_whole_s0;
  logic       [   WORD_W-1:0] end_split_s0;
  logic       [   WORD_W-1:0] region_resume_s0;
  map_rec_t                   region_record_s0;

  assign port_s0 = wheel_port;
  assign mode_s0 = pack_mode[port_s0];
  assign issue_s0 = ((mode_s0 == PACK_START) || (mode_s0 == PACK_PLACE) || (mode_s0 == PACK_TAIL))
      && table_engine_idle[port_s0] && !seq_all_abort[port_s0];

  always_comb begin
    region_start_s0 = region_valid_s0 ? region_s0.region_start : FrameEnd;
    room_s0 = SpanWidth'(region_start_s0) - SpanWidth'(position_s0);
    end_whole_s0 = position_s0 + remaining_s0;
    end_split_s0 = end_whole_s0 - MinGrantWords;
    region_resume_s0 = region_s0.region_end + WORD_W'(overhead_s0);

    region_record_s0 = '0;
    region_record_s0.rec.kind = region_s0.kind;
    region_record_s0.rec.port = port_s0;
    region_record_s0.rec.profile = region_s0.profile;
    region_record_s0.rec.tcont = region_s0.tcont;
    region_record_s0.rec.alloc_id = region_s0.alloc_id;
    region_record_s0.rec.start = region_s0.payload_start;
    region_record_s0.rec.size = region_s0.words;
    region_record_s0.rec.first = (region_s0.kind == GRANT_ALLOC);
    region_record_s0.frame = seq_all_build[port_s0] + 1'b1;
    region_record_s0.tenant = region_s0.tenant;
  end

  logic                              issue_s1;
  logic       [          PORT_W-1:0] port_s1;
  pack_mode_e                        mode_s1;
  map_rec_t                          region_record_s1;
  logic                              region_valid_s1;
  logic       [          WORD_W-1:0] region_start_s1;
  logic       [       SpanWidth-1:0] room_s1;
  logic       [          WORD_W-1:0] end_whole_s1;
  logic       [          WORD_W-1:0] end_split_s1;
  logic       [          WORD_W-1:0] region_resume_s1;
  logic                              onu_any_s1;
  logic       [           ONU_W-1:0] onu_next_s1;
  logic       [          WORD_W-1:0] position_s1;
  logic                              placed_s1;
  logic       [RegionCountWidth-1:0] region_index_s1;
  logic       [          WORD_W-1:0] remaining_s1;
  logic       [       PROFILE_W-1:0] profile_s1;
  logic       [         TCONT_W-1:0] node_tcont_s1;
  logic       [         TCONT_W-1:0] node_next_s1;
  logic       [      ALLOC_ID_W-1:0] node_alloc_id_s1;
  logic       [        TENANT_W-1:0] node_tenant_s1;
  logic                              node_is_tail_s1;
  logic       [         FRAME_W-1:0] frame_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s1 <= 1'b0;
    end else begin
      issue_s1 <= issue_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s0) begin
      port_s1          <= port_s0;
      mode_s1          <= mode_s0;
      region_record_s1 <= region_record_s0;
      region_valid_s1  <= region_valid_s0;
      region_start_s1  <= region_start_s0;
      room_s1          <= room_s0;
      end_whole_s1     <= end_whole_s0;
      end_split_s1     <= end_split_s0;
      region_resume_s1 <= region_resume_s0;
      onu_any_s1       <= onu_any_s0;
      onu_next_s1      <= onu_next_s0;
      position_s1      <= position_s0;
      placed_s1        <= pack_placed[port_s0];
      region_index_s1  <= pack_region_index[port_s0];
      remaining_s1     <= remaining_s0;
      profile_s1       <= pack_profile[port_s0];
      node_tcont_s1    <= pack_node_tcont[port_s0];
      node_next_s1     <= pack_node_next[port_s0];
      node_alloc_id_s1 <= pack_node_alloc_id[port_s0];
      node_tenant_s1   <= pack_node_tenant[port_s0];
      node_is_tail_s1  <= pack_node_tcont[port_s0] == pack_onu_tail[port_s0];
      frame_s1         <= seq_all_build[port_s0] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Offset 1: decision
  // ---------------------------------------------------------------------------

  logic                              fits_s1;
  logic                              split_s1;
  logic                              split_short_s1;
  logic       [          WORD_W-1:0] split_words_s1;
  logic                              record_valid_s1;
  map_rec_t                          record_s1;
  logic                              final_s1;
  logic                              overflow_s1;
  logic                              fetch_onu_s1;
  logic                              fetch_node_s1;
  pack_mode_e                        mode_next_s1;
  logic       [          WORD_W-1:0] position_next_s1;
  logic                              placed_next_s1;
  logic       [RegionCountWidth-1:0] region_index_next_s1;
  logic       [          WORD_W-1:0] remaining_next_s1;
  logic                              remaining_write_s1;
  logic                              held_valid_s1;
  map_rec_t                          held_s1;
  logic                              output_needed_s1;
  logic                              output_blocked_s1;
  logic                              commit_s1;
  map_rec_t                          piece_s1;
  map_rec_t                          empty_record_s1;
  logic                              output_valid;
  map_rec_t                          output_record;

  assign held_valid_s1 = pack_held_valid[port_s1];
  assign held_s1 = pack_held[port_s1];

  // Room is signed. The overhead of a fresh burst can already pass the region.
  assign fits_s1 = !room_s1[SpanWidth-1] && (room_s1 >= SpanWidth'(remaining_s1));
  assign split_s1 = !room_s1[SpanWidth-1] && (room_s1 >= MinGrantSpan)
      && (remaining_s1 >= SplitWordsMin);
  assign split_short_s1 = room_s1 < SpanWidth'(remaining_s1 - MinGrantWords);
  assign split_words_s1 = split_short_s1 ? room_s1[WORD_W-1:0] : remaining_s1 - MinGrantWords;

  always_comb begin
    piece_s1 = '0;
    piece_s1.rec.kind = GRANT_ALLOC;
    piece_s1.rec.port = port_s1;
    piece_s1.rec.profile = profile_s1;
    piece_s1.rec.tcont = node_tcont_s1;
    piece_s1.rec.alloc_id = node_alloc_id_s1;
    piece_s1.rec.start = position_s1;
    piece_s1.rec.size = fits_s1 ? remaining_s1 : split_words_s1;
    piece_s1.rec.first = !placed_s1;
    piece_s1.frame = frame_s1;
    piece_s1.tenant = node_tenant_s1;



    empty_record_s1 = '0;
    empty_record_s1.rec.kind = GRANT_EMPTY;
    empty_record_s1.rec.port = port_s1;
    empty_record_s1.frame = frame_s1;
    empty_record_s1.last = 1'b1;
  end

  always_comb begin
    record_valid_s1 = 1'b0;
    record_s1 = piece_s1;
    final_s1 = 1'b0;
    overflow_s1 = 1'b0;
    fetch_onu_s1 = 1'b0;
    fetch_node_s1 = 1'b0;
    mode_next_s1 = mode_s1;
    position_next_s1 = position_s1;
    placed_next_s1 = placed_s1;
    region_index_next_s1 = region_index_s1;
    remaining_next_s1 = remaining_s1;
    remaining_write_s1 = 1'b0;

    unique case (mode_s1)
      PACK_START: begin
        position_next_s1 = '0;
        placed_next_s1 = 1'b0;
        region_index_next_s1 = '0;
        fetch_onu_s1 = onu_any_s1;
        mode_next_s1 = onu_any_s1 ? PACK_PLACE : PACK_TAIL;
      end
      PACK_PLACE: begin
        if (fits_s1 || !region_valid_s1) begin
          // The whole allocation goes in. Past the last region it cannot fit
          // only when the capacity step was wrong, and then it is dropped.
          overflow_s1 = !fits_s1;
          record_valid_s1 = fits_s1;
          if (fits_s1) begin
            position_next_s1 = end_whole_s1;
            placed_next_s1   = 1'b1;
          end
          if (!node_is_tail_s1) begin
            fetch_node_s1 = 1'b1;
          end else if (onu_any_s1) begin
            fetch_onu_s1 = 1'b1;
          end else begin
            mode_next_s1 = PACK_TAIL;
          end
        end else if (split_s1) begin
          record_valid_s1 = 1'b1;
          position_next_s1 = split_short_s1 ? region_start_s1 : end_split_s1;
          placed_next_s1 = 1'b1;
          remaining_next_s1 = remaining_s1 - split_words_s1;
          remaining_write_s1 = 1'b1;
        end else begin
          record_valid_s1 = 1'b1;
          record_s1 = region_record_s1;
          position_next_s1 = region_resume_s1;
          placed_next_s1 = 1'b0;
          region_index_next_s1 = region_index_s1 + 1'b1;
        end
      end
      PACK_TAIL: begin
        if (region_valid_s1) begin
          record_valid_s1 = 1'b1;
          record_s1 = region_record_s1;
          region_index_next_s1 = region_index_s1 + 1'b1;
        end else begin
          final_s1 = 1'b1;
          mode_next_s1 = PACK_LAST;
        end
      end
      default: ;
    endcase
  end

  // A new record replaces the held one, which goes out. The final turn sends
  // the held record, or the empty-map record, with the last flag.
  assign output_needed_s1 = (record_valid_s1 && held_valid_s1) || final_s1;
  assign output_blocked_s1 = output_needed_s1 && output_valid && !pck_map_rec_ready;
  assign commit_s1 = issue_s1 && !seq_all_abort[port_s1] && !output_blocked_s1;

  // ---------------------------------------------------------------------------
  // Offsets 1 to 3: fetch of the next ONU and node
  // ---------------------------------------------------------------------------

  logic                  fetch_onu_s2;
  logic                  fetch_node_s2;
  logic [    PORT_W-1:0] fetch_port_s2;
  logic [   TCONT_W-1:0] fetch_next_s2;
  logic [OVERHEAD_W-1:0] fetch_overhead_s2;
  logic                  fetch_valid_s3;
  logic [    PORT_W-1:0] fetch_port_s3;
  logic [   TCONT_W-1:0] fetch_tcont_s3;

  assign engine_table_onu_read_s1  = commit_s1 && fetch_onu_s1;
  assign engine_table_onu_port_s1  = port_s1;
  assign engine_table_onu_index_s1 = onu_next_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_onu_s2   <= 1'b0;
      fetch_node_s2  <= 1'b0;
      fetch_valid_s3 <= 1'b0;
    end else begin
      fetch_onu_s2   <= commit_s1 && fetch_onu_s1;
      fetch_node_s2  <= commit_s1 && fetch_node_s1;
      fetch_valid_s3 <= engine_table_node_read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_s1 && (fetch_onu_s1 || fetch_node_s1)) begin
      fetch_port_s2 <= port_s1;
      fetch_next_s2 <= node_next_s1;
    end
    if (engine_table_node_read_s2) begin
      fetch_port_s3  <= fetch_port_s2;
      fetch_tcont_s3 <= engine_table_node_index_s2;
    end
  end

  assign fetch_overhead_s2 = cfg_all_profile[fetch_port_s2][table_engine_onu_profile_s2].overhead;
  assign engine_table_node_read_s2 = fetch_onu_s2 || fetch_node_s2;
  assign engine_table_node_port_s2 = fetch_port_s2;
  assign engine_table_node_index_s2 = fetch_onu_s2 ? table_engine_onu_head_s2 : fetch_next_s2;

  // ---------------------------------------------------------------------------
  // Port state update
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_state
    logic decide;
    logic onu_arrives;
    logic node_arrives;
    logic packing_start;

    assign decide = commit_s1 && (port_s1 == PORT_W'(port));
    assign onu_arrives = fetch_onu_s2 && (fetch_port_s2 == PORT_W'(port));
    assign node_arrives = fetch_valid_s3 && (fetch_port_s3 == PORT_W'(port));
    assign packing_start = seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_PACKING);

    // Mode
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pack_mode[port] <= PACK_IDLE;
      end else if (seq_all_abort[port]) begin
        pack_mode[port] <= PACK_IDLE;
      end else if (packing_start) begin
        pack_mode[port] <= PACK_START;
      end else if (decide) begin
        pack_mode[port] <= mode_next_s1;
      end else if ((pack_mode[port] == PACK_LAST) && pck_map_rec_valid && pck_map_rec_ready
                   && (pck_map_rec.rec.port == PORT_W'(port))) begin
        pack_mode[port] <= PACK_IDLE;
      end
    end

    // Cursor
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pack_position[port]     <= '0;
        pack_placed[port]       <= 1'b0;
        pack_region_index[port] <= '0;
      end else if (decide) begin
        pack_position[port]     <= position_next_s1;
        pack_placed[port]       <= placed_next_s1;
        pack_region_index[port] <= region_index_next_s1;
      end else if (onu_arrives) begin
        pack_position[port] <= pack_position[port] + WORD_W'(fetch_overhead_s2);
        pack_placed[port]   <= 1'b0;
      end
    end

    // ONU of the burst
    always_ff @(posedge clk) begin
      if (onu_arrives) begin
        pack_overhead[port] <= fetch_overhead_s2;
        pack_profile[port]  <= table_engine_onu_profile_s2;
        pack_onu_tail[port] <= table_engine_onu_tail_s2;
      end
    end

    // Allocation being placed
    always_ff @(posedge clk) begin
      if (node_arrives) begin
        pack_node_tcont[port]    <= fetch_tcont_s3;
        pack_node_next[port]     <= table_engine_node_next_s3;
        pack_node_alloc_id[port] <= table_engine_node_alloc_id_s3;
        pack_node_tenant[port]   <= table_engine_node_tenant_s3;
      end
    end

    always_ff @(posedge clk) begin
      if (node_arrives) begin
        pack_remaining[port] <= table_engine_node_words_s3;
      end else if (decide && remaining_write_s1) begin
        pack_remaining[port] <= remaining_next_s1;
      end
    end

    // Held record
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pack_held_valid[port] <= 1'b0;
      end else if (seq_all_abort[port] || packing_start) begin
        pack_held_valid[port] <= 1'b0;
      end else if (decide && (record_valid_s1 || final_s1)) begin
        pack_held_valid[port] <= record_valid_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (decide && record_valid_s1) begin
        pack_held[port] <= record_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  logic     output_load_s1;
  map_rec_t output_next_s1;
  logic     output_transfer;
  logic     output_killed;

  assign output_load_s1 = commit_s1 && output_needed_s1;
  assign output_transfer = output_valid && pck_map_rec_ready;
  assign output_killed = output_valid && !pck_map_rec_ready
      && seq_all_abort[output_record.rec.port];

  always_comb begin
    output_next_s1 = held_s1;
    output_next_s1.last = final_s1;
    if (final_s1 && !held_valid_s1) begin
      output_next_s1 = empty_record_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid <= 1'b0;
    end else if (output_load_s1) begin
      output_valid <= 1'b1;
    end else if (output_transfer || output_killed) begin
      output_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (output_load_s1) begin
      output_record <= output_next_s1;
    end
  end

  assign pck_map_rec_valid = output_valid;
  assign pck_map_rec = output_record;

  // Done in the cycle in which the map writer takes the last record. A sync
  // in that cycle must find the map finished, because the record is queued.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      pck_seq_done[port] = output_transfer && output_record.last
          && (output_record.rec.port == PORT_W'(port)) && !seq_all_abort[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_seq_init_done <= 1'b0;
    end else begin
      pck_seq_init_done <= 1'b1;
    end
  end

endmodule
