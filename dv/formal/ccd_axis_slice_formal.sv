// =============================================================================
// ccd_axis_slice_formal.sv
// Proof harness of the stream register slice
// =============================================================================

module ccd_axis_slice_formal #(
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             upstream_slice_tvalid,
    input logic [WIDTH-1:0] upstream_slice_tdata,
    input logic             downstream_slice_tready
);

  logic             slice_upstream_tready;
  logic             slice_downstream_tvalid;
  logic [WIDTH-1:0] slice_downstream_tdata;

  ccd_axis_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .upstream_slice_tvalid  (upstream_slice_tvalid),
      .upstream_slice_tdata   (upstream_slice_tdata),
      .slice_upstream_tready  (slice_upstream_tready),
      .slice_downstream_tvalid(slice_downstream_tvalid),
      .slice_downstream_tdata (slice_downstream_tdata),
      .downstream_slice_tready(downstream_slice_tready)
  );

  ccd_axis_slice_sva #(
      .WIDTH(WIDTH)
  ) u_checker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .upstream_slice_tvalid  (upstream_slice_tvalid),
      .upstream_slice_tdata   (upstream_slice_tdata),
      .slice_upstream_tready  (slice_upstream_tready),
      .slice_downstream_tvalid(slice_downstream_tvalid),
      .slice_downstream_tdata (slice_downstream_tdata),
      .downstream_slice_tready(downstream_slice_tready)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
