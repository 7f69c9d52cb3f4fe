// ============================================================================
// ccd_tb_top.sv  Top-level testbench of ccd_top
// ============================================================================

`timescale 1ns / 1ps

module ccd_tb_top;

  import ccd_pkg::*;
  import ccd_model_pkg::*;
  import ccd_tb_pkg::*;

  localparam int SYNC_PERIOD = FRAME_WORDS;

  // ==========================================================================
  // Clock, reset, cycle count
  // ==========================================================================

  logic clk;
  logic rst_n;

  // Reset starts released, so that asserting it is an edge the design sees
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
  end

  // 311.04 MHz
  always #1.6075 clk = ~clk;

  longint watchdog_cycles;

  always @(negedge clk) begin
    cycle_now++;
    if (cycle_now > watchdog_cycles) begin
      $display("ERROR watchdog: %0d cycles without the test ending", cycle_now);
      u_checker.summary();
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ==========================================================================
  // Frame syncs and the stamps the testbench expects
  // ==========================================================================

  logic [PORTS-1:0]       frame_sync;
  logic [PORTS-1:0][15:0] tb_frame_count;
  logic [PORTS-1:0]       sync_force;
  bit                     sync_run;
  int                     sync_period    [PORTS];
  int                     sync_phase     [PORTS];
  int                     sync_count_down[PORTS];
  bit                     sync_armed;

  // A sync_early of n gives the next sync of the port a second one n cycles
  // after it, as a faulty framer would, and the period runs on from there
  int                     sync_early     [PORTS];

  initial begin
    frame_sync     = '0;
    tb_frame_count = '0;
    sync_force     = '0;
    sync_run       = 1'b0;
    sync_armed     = 1'b0;
    foreach (sync_period[p]) begin
      sync_period[p]     = SYNC_PERIOD;
      sync_phase[p]      = 100 + p * 4861;
      sync_count_down[p] = 0;
      sync_early[p]      = 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_frame_count <= '0;
    else begin
      for (int p = 0; p < PORTS; p++)
      if (frame_sync[p]) tb_frame_count[p] <= tb_frame_count[p] + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!sync_run) begin
      sync_armed <= 1'b0;
      frame_sync <= sync_force;
    end else begin
      logic [PORTS-1:0] pulse;
      pulse = sync_force;
      for (int p = 0; p < PORTS; p++) begin
        if (!sync_armed) sync_count_down[p] = sync_phase[p];
        else if (sync_count_down[p] == 0) begin
          pulse[p] = 1'b1;
          sync_count_down[p] = sync_period[p] - 1;
          if (sync_early[p] > 0) begin
            sync_count_down[p] = sync_early[p] - 1;
            sync_early[p] = 0;
          end
        end else sync_count_down[p]--;
      end
      sync_armed <= 1'b1;
      frame_sync <= pulse;
    end
    sync_force <= '0;
  end

  // ==========================================================================
  // Grant stream backpressure
  // ==========================================================================

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_LOW
  } ready_mode_e;

  ready_mode_e ready_mode;
  int          ready_percent;
  logic        m_axis_grant_tready;

  initial begin
    ready_mode          = READY_ALWAYS;
    ready_percent       = 70;
    m_axis_grant_tready = 1'b0;
  end

  always @(posedge clk) begin
    case (ready_mode)
      READY_ALWAYS: m_axis_grant_tready <= 1'b1;
      READY_RANDOM: m_axis_grant_tready <= ($urandom_range(99, 0) < ready_percent);
      default:      m_axis_grant_tready <= 1'b0;
    endcase
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic        s_axis_report_tvalid;
  logic        s_axis_report_tready;
  logic [63:0] s_axis_report_tdata;
  logic [ 2:0] s_axis_report_tid;
  logic        s_axis_hint_tvalid;
  logic        s_axis_hint_tready;
  logic [63:0] s_axis_hint_tdata;
  logic [ 2:0] s_axis_hint_tid;
  logic        m_axis_grant_tvalid;
  logic [63:0] m_axis_grant_tdata;
  logic [ 2:0] m_axis_grant_tid;
  logic [15:0] m_axis_grant_tuser;
  logic        m_axis_grant_tlast;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        irq;

  ccd_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_sync          (frame_sync),
      .s_axis_report_tvalid(s_axis_report_tvalid),
      .s_axis_report_tready(s_axis_report_tready),
      .s_axis_report_tdata (s_axis_report_tdata),
      .s_axis_report_tid   (s_axis_report_tid),
      .s_axis_hint_tvalid  (s_axis_hint_tvalid),
      .s_axis_hint_tready  (s_axis_hint_tready),
      .s_axis_hint_tdata   (s_axis_hint_tdata),
      .s_axis_hint_tid     (s_axis_hint_tid),
      .m_axis_grant_tvalid (m_axis_grant_tvalid),
      .m_axis_grant_tready (m_axis_grant_tready),
      .m_axis_grant_tdata  (m_axis_grant_tdata),
      .m_axis_grant_tid    (m_axis_grant_tid),
      .m_axis_grant_tuser  (m_axis_grant_tuser),
      .m_axis_grant_tlast  (m_axis_grant_tlast),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq)
  );

  // ==========================================================================
  // Bus-functional models and checker
  // ==========================================================================

  ccd_host_bfm u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .tb_frame_count(tb_frame_count),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp)
  );

  ccd_framer_bfm u_framer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_sync          (frame_sync),
      .tb_frame_count      (tb_frame_count),
      .s_axis_report_tvalid(s_axis_report_tvalid),
      .s_axis_report_tready(s_axis_report_tready),
      .s_axis_report_tdata (s_axis_report_tdata),
      .s_axis_report_tid   (s_axis_report_tid),
      .m_axis_grant_tvalid (m_axis_grant_tvalid),
      .m_axis_grant_tready (m_axis_grant_tready),
      .m_axis_grant_tdata  (m_axis_grant_tdata),
      .m_axis_grant_tid    (m_axis_grant_tid),
      .m_axis_grant_tuser  (m_axis_grant_tuser),
      .m_axis_grant_tlast  (m_axis_grant_tlast)
  );

  ccd_hint_bfm u_hint (
      .clk               (clk),
      .rst_n             (rst_n),
      .tb_frame_count    (tb_frame_count),
      .s_axis_hint_tvalid(s_axis_hint_tvalid),
      .s_axis_hint_tready(s_axis_hint_tready),
      .s_axis_hint_tdata (s_axis_hint_tdata),
      .s_axis_hint_tid   (s_axis_hint_tid)
  );

  ccd_map_checker u_checker (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_sync         (frame_sync),
      .m_axis_grant_tvalid(m_axis_grant_tvalid),
      .m_axis_grant_tready(m_axis_grant_tready),
      .m_axis_grant_tdata (m_axis_grant_tdata),
      .m_axis_grant_tid   (m_axis_grant_tid),
      .m_axis_grant_tuser (m_axis_grant_tuser),
      .m_axis_grant_tlast (m_axis_grant_tlast)
  );

  // ==========================================================================
  // Stream rules seen from outside
  // ==========================================================================

  logic        grant_held;
  logic [83:0] grant_payload_held;
  logic        reset_settled;

  initial reset_settled = 1'b0;

  // The outputs are checked from the second edge of a reset on. A reset
  // synchronizer that starts low under random initial values gives the
  // asynchronous resets behind it no falling edge when rst_n is asserted, so
  // in simulation those flops clear at the first clock edge instead of at once.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_settled && (m_axis_grant_tvalid || s_axis_report_tready || s_axis_hint_tready || irq ||
          s_axil_bvalid || s_axil_rvalid || s_axil_awready || s_axil_wready || s_axil_arready))
        fail("a ready, valid or irq output is high during reset");
      reset_settled <= 1'b1;
      grant_held    <= 1'b0;
    end else begin
      reset_settled <= 1'b0;
      if (grant_held && (!m_axis_grant_tvalid ||
                         {m_axis_grant_tdata, m_axis_grant_tid, m_axis_grant_tuser,
                          m_axis_grant_tlast} != grant_payload_held))
        fail("grant TVALID or payload changed before TREADY");
      grant_held <= m_axis_grant_tvalid && !m_axis_grant_tready;
      grant_payload_held <= {
        m_axis_grant_tdata, m_axis_grant_tid, m_axis_grant_tuser, m_axis_grant_tlast
      };
    end
  end

  // ==========================================================================
  // Counts seen outside the design at the last sync of each port
  // ==========================================================================

  int     sync_frame  [PORTS];
  longint sync_granted[PORTS] [TENANTS];
  int     sync_aborts [PORTS];
  int     sync_late   [PORTS];
  int     sync_dropped[PORTS];
  int     sync_map    [PORTS] [TENANTS];
  bit     sync_seen   [PORTS];

  initial
    foreach (sync_frame[p]) begin
      sync_frame[p] = -1;
      sync_seen[p]  = 1'b0;
    end

  // Sampled half a cycle after the edge at which the design takes the sync,
  // with the transfers of that edge, as the map checker passes syncs to the model
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) if (rst_n && frame_sync[p]) sync_seen[p] = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!sync_seen[p]) continue;
        sync_seen[p]  = 1'b0;
        sync_frame[p] = int'(tb_frame_count[p]);
        foreach (sync_granted[p][t]) begin
          sync_granted[p][t] = u_checker.tenant_granted[p][t];
          sync_map[p][t]     = u_checker.map_words(p, sync_frame[p], t);
        end
        sync_aborts[p]  = u_checker.aborts[p];
        sync_late[p]    = u_hint.late[p];
        sync_dropped[p] = u_framer.dropped_sent[p] + u_hint.dropped[p];
      end
    end
  end

  // ==========================================================================
  // Test selection and verdict
  // ==========================================================================

  ccd_tb_tests u_tests ();

  string test_name;
  int    seed;

  initial begin
    int min_maps;
    cycle_now       = 0;
    errors          = 0;
    stop_at_error   = $test$plusargs("stop_at_error");
    watchdog_cycles = 1_000_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "guaranteed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;

    // The simulator's $urandom(seed) reseeds only the generator used outside
    // processes. Every draw of this block after its first wait, and of the
    // processes it forks, comes from its own generator, which is seeded here
    // because it was drawn from +verilator+seed alone.
    void'($urandom(seed));
    process::self().srandom(seed);
    model            = new();
    gps              = new(PORTS);
    mirror           = new();
    population       = new();
    check_guaranteed = 1'b0;
    check_bound      = 1'b0;
    check_lag        = 1'b0;
    check_placements = 1'b0;
    check_hints      = 1'b0;
    measure_on       = 1'b0;
    $display("test %s seed %0d", test_name, seed);

    u_tests.run(test_name, min_maps);

    u_checker.summary();
    $display("errors %0d, model errors %0d, maps compared %0d of %0d required", errors,
             model.errors(), u_checker.maps_compared, min_maps);
    if (errors == 0 && model.errors() == 0 && u_checker.records_mismatched == 0 &&
        u_checker.maps_compared >= min_maps && min_maps > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

endmodule
