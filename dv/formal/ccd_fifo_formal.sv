// =============================================================================
// ccd_fifo_formal.sv
// Proof harness of the synchronous FIFO
// =============================================================================

module ccd_fifo_formal #(
    parameter  int WIDTH      = 4,
    parameter  int DEPTH      = 3,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             upstream_fifo_valid,
    input logic [WIDTH-1:0] upstream_fifo_data,
    input logic             downstream_fifo_ready
);

  logic                  fifo_upstream_ready;
  logic                  fifo_downstream_valid;
  logic [     WIDTH-1:0] fifo_downstream_data;
  logic [CountWidth-1:0] fifo_count;

  ccd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (upstream_fifo_valid),
      .upstream_fifo_data   (upstream_fifo_data),
      .fifo_upstream_ready  (fifo_upstream_ready),
      .fifo_downstream_valid(fifo_downstream_valid),
      .fifo_downstream_data (fifo_downstream_data),
      .downstream_fifo_ready(downstream_fifo_ready),
      .fifo_count           (fifo_count)
  );

  ccd_fifo_sva #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_checker (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (upstream_fifo_valid),
      .upstream_fifo_data   (upstream_fifo_data),
      .fifo_upstream_ready  (fifo_upstream_ready),
      .fifo_downstream_valid(fifo_downstream_valid),
      .fifo_downstream_data (fifo_downstream_data),
      .downstream_fifo_ready(downstream_fifo_ready),
      .fifo_count           (fifo_count)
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
