// =============================================================================
// ccd_ingest_promote.sv
// Pending records and history window at a pass visit
// =============================================================================

module ccd_ingest_promote
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  logic                        [FRAME_W-1:0] lane_promote_build_s1,
    input  ccd_pass_pkg::ingest_entry_t               lane_promote_entry_s1,
    output ccd_pass_pkg::ingest_entry_t               promote_lane_entry_s1
);

  ingest_entry_t                  entry;
  logic          [   FRAME_W-1:0] visit_gap;
  logic          [   HISTORY-1:0] slot_live;
  logic          [HIST_IDX_W-1:0] frame_slot[HISTORY];

  // Pending records stamped before the build are used by it
  always_comb begin
    entry = lane_promote_entry_s1;

    if (lane_promote_entry_s1.occ_pending.valid && frame_before(
            lane_promote_entry_s1.occ_pending.stamp, lane_promote_build_s1
        )) begin
      entry.occ_pending.valid = 1'b0;
      entry.occ_use.fresh     = 1'b1;
      entry.occ_use.frame     = lane_promote_entry_s1.occ_pending.frame;
      entry.occ_use.value     = lane_promote_entry_s1.occ_pending.value;
    end

    if (lane_promote_entry_s1.rcv_pending.valid && frame_before(
            lane_promote_entry_s1.rcv_pending.stamp, lane_promote_build_s1
        )) begin
      entry.rcv_pending.valid = 1'b0;
      entry.rcv_use.fresh     = 1'b1;
      entry.rcv_use.frame     = lane_promote_entry_s1.rcv_pending.frame;
      entry.rcv_use.value     = lane_promote_entry_s1.rcv_pending.value;
    end

    for (int back = 0; back < HISTORY; back++) begin
      if (!slot_live[back]) begin
        entry.history[frame_slot[back]] = '0;
      end
    end
  end

  // History window
  // A visit clears the slot of the next frame only. Builds cut before the
  // visit left older slots uncleared, and no map of those builds named the
  // T-CONT, so every slot newer than the last visit plus one reads as zero.
  assign visit_gap = lane_promote_build_s1 - lane_promote_entry_s1.visit_build;

  for (genvar back = 0; back < HISTORY; back++) begin : g_window
    assign frame_slot[back] = lane_promote_build_s1[HIST_IDX_W-1:0] - HIST_IDX_W'(back);
    assign slot_live[back]  = ($signed(visit_gap) <= $signed(FRAME_W'(back + 1)));
  end

  assign promote_lane_entry_s1 = entry;

endmodule
