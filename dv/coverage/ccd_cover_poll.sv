// ============================================================================
// ccd_cover_poll.sv  Polls granted by the pass
// ============================================================================

module ccd_cover_poll (
    input logic clk,
    input logic rst_n,
    input logic poll_grant
);

  cover_poll: cover property (@(posedge clk) rst_n && poll_grant);

endmodule
