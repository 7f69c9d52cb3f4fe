// =============================================================================
// ccd_map_writer_sva.sv
// Checker for the map writer and the grant stream
// =============================================================================

module ccd_map_writer_sva
  import ccd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic     [  PORTS-1:0] seq_all_abort,
    input logic                   pck_map_rec_valid,
    input map_rec_t               pck_map_rec,
    input logic                   pck_map_rec_ready,
    input logic                   m_axis_grant_tvalid,
    input logic                   m_axis_grant_tready,
    input logic     [       63:0] m_axis_grant_tdata,
    input logic     [ PORT_W-1:0] m_axis_grant_tid,
    input logic     [FRAME_W-1:0] m_axis_grant_tuser,
    input logic                   m_axis_grant_tlast,
    input logic                   map_ing_hist_valid,
    input logic                   map_sts_grant_valid,
    input logic                   fifo_push,
    input logic     [  PORTS-1:0] abort_pending,
    input logic     [       63:0] fifo_in_record,
    input logic     [FRAME_W-1:0] fifo_in_frame,
    input logic                   fifo_in_last
);

  // Set by the first edge after reset release
  logic released;

  ccd_release_count_sva #(
      .LIMIT(1)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released)
  );

  grant_rec_t stream_record;
  grant_rec_t packer_record;

  assign stream_record = m_axis_grant_tdata;
  assign packer_record = pck_map_rec.rec;

  // ---------------------------------------------------------------------------
  // Grant stream
  // ---------------------------------------------------------------------------

  stream_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_grant_tvalid && !m_axis_grant_tready |=> m_axis_grant_tvalid);

  stream_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_grant_tvalid && !m_axis_grant_tready
    |=> $stable(
      {m_axis_grant_tdata, m_axis_grant_tid, m_axis_grant_tuser, m_axis_grant_tlast}
  ));

  stream_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axis_grant_tvalid, m_axis_grant_tready}
  ) && (m_axis_grant_tvalid -> !$isunknown(
      {m_axis_grant_tdata, m_axis_grant_tid, m_axis_grant_tuser, m_axis_grant_tlast}
  )));

  stream_port_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_grant_tvalid |-> (stream_record.port == m_axis_grant_tid));

  closing_kinds_are_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_grant_tvalid && (stream_record.kind == GRANT_ABORT || stream_record.kind == GRANT_EMPTY)
    |-> m_axis_grant_tlast);

  // ---------------------------------------------------------------------------
  // Packer side and feeds
  // ---------------------------------------------------------------------------

  no_record_during_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|seq_all_abort || |abort_pending) |-> !pck_map_rec_ready);

  no_push_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push |-> (pck_map_rec_valid && pck_map_rec_ready) || (|abort_pending));

  feeds_follow_grants_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid && pck_map_rec_ready && (packer_record.kind == GRANT_ALLOC)
    |=> map_ing_hist_valid && map_sts_grant_valid);

  feeds_only_for_grants_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_ing_hist_valid |-> released &&
      $past(pck_map_rec_valid && pck_map_rec_ready && (packer_record.kind == GRANT_ALLOC)));

  // After an abort the next record queued for the port is the abort record
  grant_rec_t             pushed_record;
  logic       [PORTS-1:0] abort_owed;

  assign pushed_record = fifo_in_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_owed <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (seq_all_abort[port]) begin
          abort_owed[port] <= 1'b1;
        end else if (fifo_push && (pushed_record.port == PORT_W'(port))) begin
          abort_owed[port] <= 1'b0;
        end
      end
    end
  end

  abort_queued_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && abort_owed[pushed_record.port] |-> (pushed_record.kind == GRANT_ABORT));

  abort_record_is_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && (pushed_record.kind == GRANT_ABORT) |-> fifo_in_last);

  // One close per map: no record of a map is queued after its TLAST record
  logic [PORTS-1:0]              map_closed;
  logic [PORTS-1:0][FRAME_W-1:0] closed_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_closed   <= '0;
      closed_frame <= '0;
    end else if (fifo_push && fifo_in_last) begin
      map_closed[pushed_record.port]   <= 1'b1;
      closed_frame[pushed_record.port] <= fifo_in_frame;
    end
  end

  one_close_per_map_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && map_closed[pushed_record.port]
    |-> (fifo_in_frame != closed_frame[pushed_record.port]));

endmodule

bind ccd_map_writer ccd_map_writer_sva u_ccd_map_writer_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_all_abort      (seq_all_abort),
    .pck_map_rec_valid  (pck_map_rec_valid),
    .pck_map_rec        (pck_map_rec),
    .pck_map_rec_ready  (pck_map_rec_ready),
    .m_axis_grant_tvalid(m_axis_grant_tvalid),
    .m_axis_grant_tready(m_axis_grant_tready),
    .m_axis_grant_tdata (m_axis_grant_tdata),
    .m_axis_grant_tid   (m_axis_grant_tid),
    .m_axis_grant_tuser (m_axis_grant_tuser),
    .m_axis_grant_tlast (m_axis_grant_tlast),
    .map_ing_hist_valid (map_ing_hist_valid),
    .map_sts_grant_valid(map_sts_grant_valid),
    .fifo_push          (fifo_push),
    .abort_pending      (abort_pending),
    .fifo_in_record     (fifo_in.rec),
    .fifo_in_frame      (fifo_in.frame),
    .fifo_in_last       (fifo_in.last)
);
