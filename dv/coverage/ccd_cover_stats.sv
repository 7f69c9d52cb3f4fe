// ============================================================================
// ccd_cover_stats.sv  Statistics read during the snapshot copy
// ============================================================================

module ccd_cover_stats
  import ccd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              read_valid,
    input logic [PORT_W-1:0] read_port,
    input logic [ PORTS-1:0] snapshot_active
);

  cover_meet_stats_snapshot: cover property (@(posedge clk)
      rst_n && read_valid && snapshot_active[read_port]);

endmodule
