// ============================================================================
// ccd_host_bfm.sv  AXI4-Lite host bus-functional model
// ============================================================================

module ccd_host_bfm
  import ccd_pkg::*;
  import ccd_tb_pkg::*;
  import ccd_host_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [PORTS-1:0][15:0] tb_frame_count,

    output logic        s_axil_awvalid,
    input  logic        s_axil_awready,
    output logic [11:0] s_axil_awaddr,
    output logic        s_axil_wvalid,
    input  logic        s_axil_wready,
    output logic [31:0] s_axil_wdata,
    output logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_bvalid,
    output logic        s_axil_bready,
    input  logic [ 1:0] s_axil_bresp,
    output logic        s_axil_arvalid,
    input  logic        s_axil_arready,
    output logic [11:0] s_axil_araddr,
    input  logic        s_axil_rvalid,
    output logic        s_axil_rready,
    input  logic [31:0] s_axil_rdata,
    input  logic [ 1:0] s_axil_rresp
);

  ccd_axil_if bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign s_axil_awvalid  = bus.awvalid;
  assign s_axil_awaddr   = bus.awaddr;
  assign s_axil_wvalid   = bus.wvalid;
  assign s_axil_wdata    = bus.wdata;
  assign s_axil_wstrb    = bus.wstrb;
  assign s_axil_bready   = bus.bready;
  assign s_axil_arvalid  = bus.arvalid;
  assign s_axil_araddr   = bus.araddr;
  assign s_axil_rready   = bus.rready;
  assign bus.awready     = s_axil_awready;
  assign bus.wready      = s_axil_wready;
  assign bus.bvalid      = s_axil_bvalid;
  assign bus.bresp       = s_axil_bresp;
  assign bus.arready     = s_axil_arready;
  assign bus.rvalid      = s_axil_rvalid;
  assign bus.rdata       = s_axil_rdata;
  assign bus.rresp       = s_axil_rresp;
  assign bus.frame_count = tb_frame_count;

  ccd_host driver;

  initial driver = new(bus);

  always @(negedge rst_n) driver.on_reset();

  // Responses only to requests in flight, looked at once the edge has settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (s_axil_bvalid && !driver.write_open) fail("host: write response with no write in flight");
      if (s_axil_rvalid && !driver.read_open) fail("host: read response with no read in flight");
    end
  end

endmodule
