// ============================================================================
// ccd_cover_aside.sv  Set-aside under a spent allocation budget
// ============================================================================

module ccd_cover_aside (
    input logic clk,
    input logic rst_n,
    input logic aside_push
);

  cover_set_aside: cover property (@(posedge clk) rst_n && aside_push);

endmodule
