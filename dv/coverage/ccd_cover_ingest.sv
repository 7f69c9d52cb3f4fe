// ============================================================================
// ccd_cover_ingest.sv  Stale and moved reports
// ============================================================================

module ccd_cover_ingest (
    input logic clk,
    input logic rst_n,
    input logic demand_visit,
    input logic demand_stale,
    input logic demand_moved
);

  // Too old for the history window, with no move behind it
  cover_report_stale: cover property (@(posedge clk)
      rst_n && demand_visit && demand_stale && !demand_moved);

  // From before a move or disable of its T-CONT
  cover_report_moved: cover property (@(posedge clk)
      rst_n && demand_visit && demand_stale && demand_moved);

endmodule
