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

  logic upstream_transfer;
  logic downstream_transfer;

  assign upstream_transfer   = upstream_slice_tvalid && slice_upstream_tready;
  assign downstream_transfer = slice_downstream_tvalid && downstream_slice_tready;

  // Stream rules on both sides
  upstream_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    upstream_slice_tvalid && !slice_upstream_tready |=> upstream_slice_tvalid);

  upstream_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    upstream_slice_tvalid && !slice_upstream_tready |=> $stable(
      upstream_slice_tdata
  ));

  downstream_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_downstream_tvalid && !downstream_slice_tready |=> slice_downstream_tvalid);

  downstream_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_downstream_tvalid && !downstream_slice_tready |=> $stable(
      slice_downstream_tdata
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

  // At most two beats are held, and ready is up whenever one or none is
  logic [WIDTH-1:0] shadow[$];

  ready_when_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (shadow.size() < 2) |-> slice_upstream_tready);

  // Data order against a shadow queue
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
      occupancy_a : assert (shadow.size() <= 2);
    end
  end

endmodule
