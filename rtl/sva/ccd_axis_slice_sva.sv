// =============================================================================
// ccd_axis_slice_sva.sv
// Checker for the AXI4-Stream register slice
// =============================================================================

module ccd_axis_slice_sva #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             upstream_slice_tvalid,
    input logic [WIDTH-1:0] upstream_slice_tdata,
    input logic             slice_upstream_tready,
    input logic             slice_downstream_tvalid,
    input logic [WIDTH-1:0] slice_downstream_tdata,
    input logic             downstream_slice_tready
);

  localparam int unsigned HeldWidth = 2;

  logic                 upstream_transfer;
  logic                 downstream_transfer;
  logic [HeldWidth-1:0] held;

  assign upstream_transfer   = upstream_slice_tvalid && slice_upstream_tready;
  assign downstream_transfer = slice_downstream_tvalid && downstream_slice_tready;

  // Beats inside the slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (upstream_transfer != downstream_transfer) begin
      held <= upstream_transfer ? held + 1'b1 : held - 1'b1;
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Ready is low in reset and rises by the first edge after release
  logic released;

  ccd_release_count_sva #(
      .LIMIT(1)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released)
  );

  // At most two beats are held, ready is up out of reset whenever one or
  // none is, and the output is valid whenever one is held
  occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HeldWidth'(2));

  ready_low_in_reset_a :
  assert property (@(posedge clk) rst_n || !slice_upstream_tready);

  ready_when_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !released || (held == HeldWidth'(2)) || slice_upstream_tready);

  valid_when_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) slice_downstream_tvalid == (held != '0));

  // ===========================================================================
  // Output stream rule
  // ===========================================================================

  logic             stalled;
  logic [WIDTH-1:0] stalled_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= slice_downstream_tvalid && !downstream_slice_tready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_data <= slice_downstream_tdata;
  end

  downstream_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !stalled || (slice_downstream_tvalid && (slice_downstream_tdata == stalled_data)));

  // ===========================================================================
  // Watched beat
  // ===========================================================================

  ccd_watch_order_sva #(
      .WIDTH  (WIDTH),
      .COUNT_W(HeldWidth)
  ) u_watch_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_push      (upstream_transfer),
      .queue_push_data (upstream_slice_tdata),
      .queue_pop       (downstream_transfer),
      .queue_head_valid(slice_downstream_tvalid),
      .queue_head_data (slice_downstream_tdata),
      .queue_held      (held)
  );

`ifndef FORMAL
  // ===========================================================================
  // Input stream rule and data, simulation only
  // ===========================================================================

  upstream_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    upstream_slice_tvalid && !slice_upstream_tready |=> upstream_slice_tvalid);

  upstream_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    upstream_slice_tvalid && !slice_upstream_tready |=> $stable(
      upstream_slice_tdata
  ));

  handshake_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        upstream_slice_tvalid,
        slice_upstream_tready,
        slice_downstream_tvalid,
        downstream_slice_tready
      }
  ));

  // Every beat against a shadow queue
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (downstream_transfer) begin
        data_order_a : assert (shadow.size() != 0 && slice_downstream_tdata == shadow[0]);
        if (shadow.size() != 0) begin
          void'(shadow.pop_front());
        end
      end
      if (upstream_transfer) begin
        shadow.push_back(upstream_slice_tdata);
      end
    end
  end
`endif

endmodule
