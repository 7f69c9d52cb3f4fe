// =============================================================================
// ccd_watch_order_sva.sv
// Watched-entry order checker for queues
// =============================================================================

module ccd_watch_order_sva #(
    parameter int WIDTH   = 32,
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               queue_push,
    input logic [  WIDTH-1:0] queue_push_data,
    input logic               queue_pop,
    input logic               queue_head_valid,
    input logic [  WIDTH-1:0] queue_head_data,
    input logic [COUNT_W-1:0] queue_held
);

  // One pushed entry, chosen freely, is followed to the head. It must reach
  // the head unchanged after exactly the entries that were ahead of it, so no
  // entry is lost, duplicated or reordered. The choice is free under proof and
  // pseudo-random in simulation.
  localparam logic [15:0] WatchSeed = 16'hACE1;

  logic               watch_pick;
  logic               watch_start;
  logic               watch_leave;
  logic               watch_active;
  logic [  WIDTH-1:0] watch_data;
  logic [COUNT_W-1:0] watch_ahead;

  // ===========================================================================
  // Pick
  // ===========================================================================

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

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  assign watch_start = queue_push && watch_pick && !watch_active;
  assign watch_leave = watch_active && queue_pop && (watch_ahead == '0);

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
      watch_ahead <= queue_held - COUNT_W'(queue_pop);
    end else if (watch_active && queue_pop && (watch_ahead != '0)) begin
      watch_ahead <= watch_ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_data <= queue_push_data;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  watch_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n) !watch_active || (watch_ahead < queue_held));

  watch_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watch_active || (watch_ahead != '0) ||
      (queue_head_valid && (queue_head_data == watch_data)));

endmodule
