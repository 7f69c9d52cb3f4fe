// ============================================================================
// ccd_axil_if.sv  AXI4-Lite signals seen by the host driver
// ============================================================================

interface ccd_axil_if
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                   awvalid;
  logic                   awready;
  logic [     11:0]       awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [     31:0]       wdata;
  logic [      3:0]       wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [      1:0]       bresp;
  logic                   arvalid;
  logic                   arready;
  logic [     11:0]       araddr;
  logic                   rvalid;
  logic                   rready;
  logic [     31:0]       rdata;
  logic [      1:0]       rresp;
  logic [PORTS-1:0][15:0] frame_count;
  time                    edge_time;

  initial edge_time = 0;

  always @(posedge clk) edge_time = $time;

endinterface
