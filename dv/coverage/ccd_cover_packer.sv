// ============================================================================
// ccd_cover_packer.sv  Splits at regions and the frame end
// ============================================================================

module ccd_cover_packer (
    input logic clk,
    input logic rst_n,
    input logic place_split,
    input logic place_past_end
);

  // An allocation split around a reserved region
  cover_pack_split: cover property (@(posedge clk) rst_n && place_split);

  // A burst whose whole placement would end past the last word
  cover_pack_frame_end: cover property (@(posedge clk) rst_n && place_past_end);

endmodule
