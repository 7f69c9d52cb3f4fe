// =============================================================================
// ccd_formal_wheel.sv
// Reset at the first step and a free-running port wheel
// =============================================================================

module ccd_formal_wheel
  import ccd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    output logic              started,
    output logic [PORT_W-1:0] seq_wheel_port
);

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wheel_port <= '0;
    end else begin
      seq_wheel_port <= seq_wheel_port + 1'b1;
    end
  end

endmodule
