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

  // One pushed entry, chosen freely, is followed to the head. It must reach
  // the head unchanged after exactly the entries that were ahead of it, so no
  // entry is lost, duplicated or reordered. The choice is free under proof and
  // pseudo-random in simulation.
  localparam logic [15:0] WatchSeed = 16'hACE1;

  logic                  watch_pick;
  logic                  watch_start;
  logic                  watch_leave;
  logic                  watch_active;
  logic [     WIDTH-1:0] watch_data;
  logic [CountWidth-1:0] watch_ahead;

`ifdef FORMAL
  (* anyseq *) logic watch_choice;
  assign watch_pick = watch_choice;
`else
  logic [15:0] watch_lfsr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_lfsr <= WatchSeed;
    end else begin
      watch_lfsr <= {
        watch_lfsr[14:0], watch_lfsr[15] ^ watch_lfsr[13] ^ watch_lfsr[12] ^ watch_lfsr[10]
      };
    end
  end

  assign watch_pick = watch_lfsr[0];
`endif

  assign watch_start = push && watch_pick && !watch_active;
  assign watch_leave = watch_active && pop && (watch_ahead == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active <= 1'b0;
    end else if (watch_start) begin
      watch_active <= 1'b1;
    end else if (watch_leave) begin
      watch_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_ahead <= '0;
    end else if (watch_start) begin
      watch_ahead <= fifo_count - CountWidth'(pop);
    end else if (watch_active && pop && (watch_ahead != '0)) begin
      watch_ahead <= watch_ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_data <= upstream_fifo_data;
    end
  end

  watch_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n) !watch_active || (watch_ahead < fifo_count));

  watch_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watch_active || (watch_ahead != '0) ||
      (fifo_downstream_valid && (fifo_downstream_data == watch_data)));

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
