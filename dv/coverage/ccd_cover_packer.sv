// ============================================================================
// ccd_cover_packer.sv  Splits at regions and the frame end
// ============================================================================

module ccd_cover_packer (
    input logic clk,
    input logic rst_n,
    input logic place_split,
    input logic place_last_word
);

  // An allocation split around a reserved region
  cover_pack_split: cover property (@(posedge clk) rst_n && place_split);

  // An allocation placed whole up to the last word of the frame. One that
  // would pass it cannot be placed at all, which the packer checker asserts.
  cover_pack_frame_end: cover property (@(posedge clk) rst_n && place_last_word);

endmodule
