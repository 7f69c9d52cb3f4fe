// =============================================================================
// ccd_fifo_sva.sv
// Checker for the synchronous FIFO
// =============================================================================

module ccd_fifo_sva #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  upstream_fifo_valid,
    input logic [     WIDTH-1:0] upstream_fifo_data,
    input logic                  fifo_upstream_ready,
    input logic                  fifo_downstream_valid,
    input logic [     WIDTH-1:0] fifo_downstream_data,
    input logic                  downstream_fifo_ready,
    input logic [CountWidth-1:0] fifo_count
);

  logic push;
  logic pop;

  assign push = upstream_fifo_valid && fifo_upstream_ready;
  assign pop  = fifo_downstream_valid && downstream_fifo_ready;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= DEPTH);

  ready_unless_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_upstream_ready == (int'(fifo_count) < DEPTH));

  valid_unless_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_downstream_valid == (fifo_count != '0));

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  ccd_watch_order_sva #(
      .WIDTH  (WIDTH),
      .COUNT_W(CountWidth)
  ) u_watch_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_push      (push),
      .queue_push_data (upstream_fifo_data),
      .queue_pop       (pop),
      .queue_head_valid(fifo_downstream_valid),
      .queue_head_data (fifo_downstream_data),
      .queue_held      (fifo_count)
  );

`ifndef FORMAL
  // ===========================================================================
  // Transfers and data, simulation only
  // ===========================================================================

  // The attempt that starts in the release cycle is not disabled, because
  // disable iff reads the current reset, so the step is checked only from
  // the second cycle out of reset.
  count_tracks_transfers_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(fifo_count) == int'($past(
      fifo_count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )));

  handshake_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {upstream_fifo_valid, fifo_upstream_ready, fifo_downstream_valid, downstream_fifo_ready}
  ));

  // Every entry against a shadow queue
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop) begin
        data_order_a : assert (shadow.size() != 0 && fifo_downstream_data == shadow[0]);
        if (shadow.size() != 0) begin
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(upstream_fifo_data);
      end
    end
  end
`endif

endmodule
