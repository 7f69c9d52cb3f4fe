// ============================================================================
// ccd_cover_stats.sv  Statistics read during the snapshot copy
// ============================================================================

module ccd_cover_stats
  import ccd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            read_valid,
    input logic [PORT_W-1:0]               read_port,
    input logic [ PORTS-1:0]               copy_armed,
    input logic [ PORTS-1:0][TENANTS-1:0]  tenant_pending,
    input logic [ PORTS-1:0]               port_pending
);

  // From the accepting sync until the last snapshot row of the port is written
  cover_meet_stats_snapshot: cover property (@(posedge clk)
      rst_n && read_valid && (copy_armed[read_port] || |tenant_pending[read_port] ||
                              port_pending[read_port]));

endmodule
