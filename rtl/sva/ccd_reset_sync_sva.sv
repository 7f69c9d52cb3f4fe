// =============================================================================
// ccd_reset_sync_sva.sv
// Checker for the reset synchronizer
// =============================================================================

module ccd_reset_sync_sva (
    input logic clk,
    input logic rst_n,
    input logic sync_rst_n
);

  // Edges seen since the input last went low. A pulse shorter than a cycle can
  // fall between two samples, so the count is cleared by the input itself.
  logic [1:0] edges_since_release;

  ccd_release_count_sva #(
      .LIMIT(2)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(edges_since_release)
  );

  // Assertion follows the input at once
  assert_passes_a :
  assert property (@(posedge clk) !rst_n |-> !sync_rst_n);

  // Release comes on the second edge after the input rises, not before
  release_after_two_edges_a :
  assert property (@(posedge clk) (edges_since_release == 2'd2) |-> sync_rst_n);

  release_not_early_a :
  assert property (@(posedge clk) (edges_since_release != 2'd2) |-> !sync_rst_n);

endmodule
