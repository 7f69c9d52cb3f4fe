// ============================================================================
// ccd_gate_reset_tb.sv  Reset of the netlist from unknown state
// ============================================================================

`timescale 1ns / 1ps

module ccd_gate_reset_tb;

  import ccd_pkg::*;

  localparam realtime ClockHalf     = 1.6075;
  localparam int      ResetCycles   = 16;
  localparam int      SettleCycles  = 2;
  localparam int      ControlCount  = 9;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  int   cycle;
  int   check_cycles;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  // ==========================================================================
  // Block, inputs idle
  // ==========================================================================

  logic                  s_axis_report_tready;
  logic                  s_axis_hint_tready;
  logic                  m_axis_grant_tvalid;
  logic [          63:0] m_axis_grant_tdata;
  logic [    PORT_W-1:0] m_axis_grant_tid;
  logic [   FRAME_W-1:0] m_axis_grant_tuser;
  logic                  m_axis_grant_tlast;
  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  irq;

  ccd_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_sync          ('0),
      .s_axis_report_tvalid(1'b0),
      .s_axis_report_tready(s_axis_report_tready),
      .s_axis_report_tdata ('0),
      .s_axis_report_tid   ('0),
      .s_axis_hint_tvalid  (1'b0),
      .s_axis_hint_tready  (s_axis_hint_tready),
      .s_axis_hint_tdata   ('0),
      .s_axis_hint_tid     ('0),
      .m_axis_grant_tvalid (m_axis_grant_tvalid),
      .m_axis_grant_tready (1'b1),
      .m_axis_grant_tdata  (m_axis_grant_tdata),
      .m_axis_grant_tid    (m_axis_grant_tid),
      .m_axis_grant_tuser  (m_axis_grant_tuser),
      .m_axis_grant_tlast  (m_axis_grant_tlast),
      .s_axil_awvalid      (1'b0),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       ('0),
      .s_axil_wvalid       (1'b0),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        ('0),
      .s_axil_wstrb        ('0),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (1'b1),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (1'b0),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       ('0),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (1'b1),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  logic [ControlCount-1:0] controls;
  int                      unknown_count [ControlCount];
  string                   control_names [ControlCount] = '{
      "s_axis_report_tready",
      "s_axis_hint_tready",
      "m_axis_grant_tvalid",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };

  assign controls = {
    irq,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_axis_grant_tvalid,
    s_axis_hint_tready,
    s_axis_report_tready
  };

  // Sampled on the falling edge, once the asynchronous reset has reached
  // every register and the clock edge has settled.
  always @(negedge clk) begin
    if (cycle >= SettleCycles) begin
      for (int index = 0; index < ControlCount; index++) begin
        if ($isunknown(controls[index])) begin
          unknown_count[index]++;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("cycles=%d", check_cycles)) begin
      check_cycles = 20000;
    end
    foreach (unknown_count[index]) begin
      unknown_count[index] = 0;
    end
    cycle = 0;
    rst_n = 1'b0;

    repeat (ResetCycles) begin
      @(posedge clk);
      cycle++;
    end
    rst_n = 1'b1;

    repeat (check_cycles) begin
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);

    begin
      int failures;
      failures = 0;
      for (int index = 0; index < ControlCount; index++) begin
        $display("%s unknown in %0d of %0d cycles", control_names[index],
                 unknown_count[index], cycle - SettleCycles);
        if (unknown_count[index] != 0) begin
          failures++;
        end
      end
      if (failures != 0) begin
        $error("%0d control outputs were unknown after reset", failures);
      end else begin
        $display("TEST PASSED: every control output known from cycle %0d to %0d", SettleCycles,
                 cycle);
      end
    end
    $finish;
  end

endmodule
