// =============================================================================
// ccd_ingest_update.sv
// Report record and grant history update of one entry
// =============================================================================

module ccd_ingest_update
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  ccd_pass_pkg::lane_op_e       lane_update_op_s1,
    input  ccd_pass_pkg::ingest_record_t lane_update_record_s1,
    input  ccd_pass_pkg::ingest_hist_t   lane_update_hist_s1,
    input  ccd_pass_pkg::ingest_entry_t  lane_update_entry_s1,
    output ccd_pass_pkg::ingest_entry_t  update_lane_entry_s1
);

  ingest_entry_t              entry;
  logic                       occ_promote;
  logic                       rcv_promote;
  logic          [  WORD_W:0] history_sum;
  logic          [WORD_W-1:0] history_next;

  // A newer stamp moves the pending record into use. A record with the same
  // stamp replaces the pending one, so the later of the two is used.
  assign occ_promote = lane_update_entry_s1.occ_pending.valid && frame_before(
      lane_update_entry_s1.occ_pending.stamp, lane_update_record_s1.stamp
  );
  assign rcv_promote = lane_update_entry_s1.rcv_pending.valid && frame_before(
      lane_update_entry_s1.rcv_pending.stamp, lane_update_record_s1.stamp
  );

  // History add
  assign history_sum = {1'b0, lane_update_entry_s1.history[lane_update_hist_s1.slot]} +
      {1'b0, lane_update_hist_s1.words};
  assign history_next = history_sum[WORD_W] ? WORD_MAX : history_sum[WORD_W-1:0];

  // Every value of the operation has an item, so only an unknown operation
  // matches none. That happens before reset and leaves the entry as read, so
  // the case does not report it. The checker of the report ingest requires a
  // known operation once reset is released.
  always_comb begin
    entry = lane_update_entry_s1;
    unique0 case (lane_update_op_s1)
      LANE_OP_RECORD: begin
        if (lane_update_record_s1.received) begin
          if (rcv_promote) begin
            entry.rcv_use.fresh = 1'b1;
            entry.rcv_use.frame = lane_update_entry_s1.rcv_pending.frame;
            entry.rcv_use.value = lane_update_entry_s1.rcv_pending.value;
          end
          entry.rcv_pending.valid = 1'b1;
          entry.rcv_pending.stamp = lane_update_record_s1.stamp;
          entry.rcv_pending.frame = lane_update_record_s1.frame;
          entry.rcv_pending.value = lane_update_record_s1.value[WORD_W-1:0];
        end else begin
          if (occ_promote) begin
            entry.occ_use.fresh = 1'b1;
            entry.occ_use.frame = lane_update_entry_s1.occ_pending.frame;
            entry.occ_use.value = lane_update_entry_s1.occ_pending.value;
          end
          entry.occ_pending.valid = 1'b1;
          entry.occ_pending.stamp = lane_update_record_s1.stamp;
          entry.occ_pending.frame = lane_update_record_s1.frame;
          entry.occ_pending.value = lane_update_record_s1.value;
        end
      end
      LANE_OP_HIST: begin
        entry.history[lane_update_hist_s1.slot] = history_next;
      end
      LANE_OP_NONE, LANE_OP_DEMAND: begin
      end
    endcase
  end

  assign update_lane_entry_s1 = entry;

  // Unused
  logic unused_address;
  assign unused_address = ^{lane_update_record_s1.port, lane_update_record_s1.tcont,
                            lane_update_hist_s1.tcont};

endmodule
