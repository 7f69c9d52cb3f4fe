// =============================================================================
// ccd_release_count_sva.sv
// Cycles since reset release, for checker look-backs
// =============================================================================

module ccd_release_count_sva #(
    parameter  int LIMIT   = 1,
    localparam int COUNT_W = $clog2(LIMIT + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic [COUNT_W-1:0] released_cycles
);

  // Saturates at LIMIT, the longest look-back of the checker. A look-back of
  // n cycles reads only cycles after the release once the count reaches n,
  // and before that the property takes the history as idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_cycles <= '0;
    end else if (released_cycles != COUNT_W'(LIMIT)) begin
      released_cycles <= released_cycles + 1'b1;
    end
  end

endmodule
