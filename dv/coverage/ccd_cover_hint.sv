// ============================================================================
// ccd_cover_hint.sv  Timely and far-ahead hints
// ============================================================================

module ccd_cover_hint (
    input logic clk,
    input logic rst_n,
    input logic hint_timely,
    input logic hint_far_ahead
);

  cover_hint_timely: cover property (@(posedge clk) rst_n && hint_timely);
  cover_hint_far_ahead: cover property (@(posedge clk) rst_n && hint_far_ahead);

endmodule
