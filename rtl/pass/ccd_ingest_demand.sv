// =============================================================================
// ccd_ingest_demand.sv
// Report, estimate, move and age rules of a visit
// =============================================================================

module ccd_ingest_demand
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  ccd_pass_pkg::demand_ctx_t                lane_demand_ctx_s2,
    input  ccd_pass_pkg::ingest_entry_t              lane_demand_entry_s2,
    output ccd_pass_pkg::ingest_entry_t              demand_lane_entry_s2,
    output logic                        [WORD_W-1:0] demand_lane_granted_s2,
    output logic                                     demand_lane_stale_s2
);

  localparam int unsigned SumWidth = WORD_W + HIST_IDX_W;
  localparam int unsigned EstWidth = WORD_W + 2;
  localparam logic [EstWidth-1:0] EstBoost = EstWidth'(MIN_GRANT);

  ingest_entry_t                  entry;
  logic          [   FRAME_W-1:0] build;
  logic          [   FRAME_W-1:0] build_next;
  logic          [   FRAME_W-1:0] build_minus_report;
  logic          [   FRAME_W-1:0] build_minus_count;
  logic          [   FRAME_W-1:0] move_frame;
  logic                           move_valid;
  logic                           move_held;
  logic          [HIST_IDX_W-1:0] slot_now;
  logic          [HIST_IDX_W-1:0] slot_next;
  logic          [    WORD_W-1:0] granted_back       [HISTORY];
  logic          [  SumWidth-1:0] granted_since      [HISTORY];
  logic          [  SumWidth-1:0] granted_pair_near;
  logic          [  SumWidth-1:0] granted_pair_far;
  logic          [   FRAME_W-1:0] report_age;
  logic          [       ACC_W:0] acc_grown_wide;
  logic          [     ACC_W-1:0] acc_base;
  logic          [     ACC_W-1:0] acc_grown;
  logic                           report_stale_move;
  logic                           report_stale_old;
  logic                           count_stale;
  logic                           count_stale_old;
  logic                           count_stale_move;
  logic          [    WORD_W-1:0] count_granted;
  logic          [  EstWidth-1:0] est_boosted;
  logic          [    WORD_W-1:0] est_raised;
  logic          [     AGE_W-1:0] age_next;

  assign build = lane_demand_ctx_s2.build;
  assign build_next = build + 1'b1;
  assign build_minus_report = build - FRAME_W'(HISTORY);
  assign build_minus_count = build - FRAME_W'(HISTORY - 1);
  assign slot_now = build[HIST_IDX_W-1:0];
  assign slot_next = build_next[HIST_IDX_W-1:0];

  // Move or disable first, so records from before it are stale. A move frame
  // is forgotten once it falls behind the report window, so the signed frame
  // compare never sees it come back as a future frame.
  assign move_held = lane_demand_entry_s2.move_valid && !frame_before(
      lane_demand_entry_s2.move_frame, build_minus_report
  );
  assign move_frame = lane_demand_ctx_s2.clear ? build_next : lane_demand_entry_s2.move_frame;
  assign move_valid = lane_demand_ctx_s2.clear || move_held;
  assign acc_base = lane_demand_ctx_s2.clear ? '0 : lane_demand_entry_s2.acc;

  // History of frames k, k-1, k-2, k-3 and its running sums
  for (genvar back = 0; back < HISTORY; back++) begin : g_back
    assign granted_back[back] = lane_demand_entry_s2.history[slot_now-HIST_IDX_W'(back)];
  end

  // Two adder levels: pairs first, then the three- and four-frame sums
  assign granted_pair_near = SumWidth'(granted_back[0]) + SumWidth'(granted_back[1]);
  assign granted_pair_far = SumWidth'(granted_back[2]) + SumWidth'(granted_back[3]);
  assign granted_since[0] = SumWidth'(granted_back[0]);
  assign granted_since[1] = granted_pair_near;
  assign granted_since[2] = granted_pair_near + SumWidth'(granted_back[2]);
  assign granted_since[3] = granted_pair_near + granted_pair_far;

  // Occupancy report
  assign report_age = build - lane_demand_entry_s2.occ_use.frame;
  assign report_stale_move = move_valid && frame_before(
      lane_demand_entry_s2.occ_use.frame, move_frame
  );
  assign report_stale_old = frame_before(lane_demand_entry_s2.occ_use.frame, build_minus_report);

  assign acc_grown_wide = {1'b0, acc_base} + (ACC_W + 1)'(granted_back[0]);
  assign acc_grown = acc_grown_wide[ACC_W] ? OCC_MAX : acc_grown_wide[ACC_W-1:0];

  // Received-word count
  assign count_stale_old = frame_before(lane_demand_entry_s2.rcv_use.frame, build_minus_count);
  assign count_stale_move = move_valid && frame_before(
      lane_demand_entry_s2.rcv_use.frame, move_frame
  );
  assign count_stale = count_stale_old || count_stale_move;
  assign count_granted = lane_demand_entry_s2.history[lane_demand_entry_s2.rcv_use.frame[HIST_IDX_W-1:0]];
  assign est_boosted = EstWidth'(lane_demand_entry_s2.rcv_use.value) +
      EstWidth'(lane_demand_entry_s2.rcv_use.value[WORD_W-1:1]) + EstBoost;
  assign est_raised = (est_boosted > EstWidth'(WORD_MAX)) ? WORD_MAX : est_boosted[WORD_W-1:0];

  // Grant age
  assign age_next = (granted_back[0] != '0) ? '0 :
      (lane_demand_entry_s2.age == AGE_MAX) ? AGE_MAX : lane_demand_entry_s2.age + 1'b1;

  always_comb begin
    entry = lane_demand_entry_s2;
    demand_lane_stale_s2 = 1'b0;

    if (lane_demand_ctx_s2.clear) begin
      entry.report_valid = 1'b0;
      entry.est          = '0;
    end
    entry.move_frame    = move_frame;
    entry.move_valid    = move_valid;
    entry.acc           = acc_base;

    // Records of both kinds are used up, whichever kind the T-CONT selects
    entry.occ_use.fresh = 1'b0;
    entry.rcv_use.fresh = 1'b0;

    if (lane_demand_ctx_s2.reporting) begin
      entry.acc = lane_demand_ctx_s2.clear ? '0 : acc_grown;
      if (lane_demand_entry_s2.occ_use.fresh) begin
        if (report_stale_move) begin
          // The held report stays and its accumulator grows as if no record
          // had come, since the ignored record says nothing about the queue.
          demand_lane_stale_s2 = 1'b1;
        end else if (report_stale_old) begin
          demand_lane_stale_s2 = 1'b1;
          entry.report_valid   = 1'b0;
          entry.acc            = '0;
        end else begin
          entry.report_valid = 1'b1;
          entry.report_occ   = lane_demand_entry_s2.occ_use.value;
          entry.acc          = ACC_W'(granted_since[report_age[HIST_IDX_W-1:0]-1'b1]);
        end
      end
    end else if (lane_demand_entry_s2.rcv_use.fresh) begin
      if (count_stale) begin
        demand_lane_stale_s2 = 1'b1;
      end else if (count_granted != '0) begin
        entry.est = (lane_demand_entry_s2.rcv_use.value >= count_granted) ?
            est_raised : lane_demand_entry_s2.rcv_use.value;
      end
    end

    entry.age                = age_next;
    entry.visit_build        = build;
    entry.history[slot_next] = '0;
  end

  assign demand_lane_entry_s2   = entry;
  assign demand_lane_granted_s2 = granted_back[0];

  // Unused
  logic unused_report_age;
  assign unused_report_age = ^report_age[FRAME_W-1:HIST_IDX_W];

endmodule
