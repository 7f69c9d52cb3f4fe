// =============================================================================
// fakeram7_64x25.sv
// Simulation model of the 64x25 single-port macro
// =============================================================================

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  logic [24:0] memory[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // The output is unknown after a write, so that a wrapper relying on it fails
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : memory[addr_in];
    end
  end

endmodule
