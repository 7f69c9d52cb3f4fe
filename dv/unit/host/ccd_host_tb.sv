// =============================================================================
// ccd_host_tb.sv
// Register header test of the host units
// =============================================================================

module ccd_host_tb;

  import ccd_pkg::*;

  import "DPI-C" function int ccd_header_known(input string name);
  import "DPI-C" function int unsigned ccd_header_value(input string name);
  import "DPI-C" function int unsigned ccd_header_port_reg(
    input int which,
    input int port
  );
  import "DPI-C" function int unsigned ccd_header_ind_addr(
    input int table_id,
    input int port,
    input int index
  );
  import "DPI-C" function int unsigned ccd_header_cmd_word(
    input int op,
    input int port
  );

  localparam int WatchdogCycles = 100_000;
  localparam int InitLimit = 1_200;
  localparam int CopyLimit = 20_000;
  localparam int DataWidth = 32;
  localparam int IndWords = 4;

  typedef logic [IndWords-1:0][DataWidth-1:0] words_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                                        s_axil_awvalid;
  logic                                                        s_axil_awready;
  logic           [                      11:0]                 s_axil_awaddr;
  logic                                                        s_axil_wvalid;
  logic                                                        s_axil_wready;
  logic           [                      31:0]                 s_axil_wdata;
  logic           [                       3:0]                 s_axil_wstrb;
  logic                                                        s_axil_bvalid;
  logic                                                        s_axil_bready;
  logic           [                       1:0]                 s_axil_bresp;
  logic                                                        s_axil_arvalid;
  logic                                                        s_axil_arready;
  logic           [                      11:0]                 s_axil_araddr;
  logic                                                        s_axil_rvalid;
  logic                                                        s_axil_rready;
  logic           [                      31:0]                 s_axil_rdata;
  logic           [                       1:0]                 s_axil_rresp;
  logic                                                        irq;

  logic           [                PORT_W-1:0]                 seq_wheel_port;
  logic                                                        seq_all_init_done;
  logic           [                 PORTS-1:0][   FRAME_W-1:0] seq_all_frame;
  logic           [                 PORTS-1:0][   FRAME_W-1:0] seq_all_build;
  phase_e         [                 PORTS-1:0]                 seq_all_phase;
  logic           [                 PORTS-1:0]                 seq_all_phase_start;
  logic                                                        cfg_seq_init_done;
  logic                                                        sts_seq_init_done;
  logic           [                 PORTS-1:0]                 cfg_seq_done;
  logic           [                 PORTS-1:0]                 cfg_seq_decided;

  logic                                                        seq_evt_build;
  logic           [                PORT_W-1:0]                 seq_evt_build_port;
  logic                                                        seq_evt_overrun;
  logic           [                PORT_W-1:0]                 seq_evt_overrun_port;
  logic                                                        ing_evt_dropped;
  logic           [                PORT_W-1:0]                 ing_evt_dropped_port;
  logic                                                        ing_evt_stale;
  logic           [                PORT_W-1:0]                 ing_evt_stale_port;
  logic                                                        plc_evt_dropped;
  logic           [                PORT_W-1:0]                 plc_evt_dropped_port;
  logic                                                        plc_evt_late;
  logic           [                PORT_W-1:0]                 plc_evt_late_port;
  logic                                                        plc_evt_quiet_placed;
  logic           [                PORT_W-1:0]                 plc_evt_quiet_placed_port;
  logic                                                        plc_evt_quiet_deferred;
  logic           [                PORT_W-1:0]                 plc_evt_quiet_deferred_port;
  logic                                                        cfg_evt_commit_done;
  logic           [                PORT_W-1:0]                 cfg_evt_commit_done_port;
  logic                                                        cfg_evt_commit_rejected;
  logic           [                PORT_W-1:0]                 cfg_evt_commit_rejected_port;

  logic                                                        map_reg_build_valid;
  logic           [                PORT_W-1:0]                 map_reg_build_port;
  logic           [                      31:0]                 map_reg_build_cycles;
  logic           [                 PORTS-1:0]                 cfg_reg_commit_pending;
  logic           [                 PORTS-1:0]                 cfg_reg_copy_busy;
  logic           [                 PORTS-1:0]                 plc_reg_quiet_pending;
  logic           [                 PORTS-1:0]                 plc_reg_quiet_deferred;
  logic           [                 PORTS-1:0]                 seq_reg_overrun;
  logic           [                 PORTS-1:0]                 tns_reg_budget_short;
  logic           [                 PORTS-1:0]                 seq_reg_cut_write;
  cut_status_t    [                 PORTS-1:0]                 seq_reg_cut;
  logic           [                 PORTS-1:0]                 frame_sync;

  logic                                                        reg_cfg_ind_valid;
  ind_op_e                                                     reg_cfg_ind_op;
  table_e                                                      reg_cfg_ind_table;
  logic           [                PORT_W-1:0]                 reg_cfg_ind_port;
  logic           [               TCONT_W-1:0]                 reg_cfg_ind_index;
  logic                                                        reg_cfg_ind_active;
  words_t                                                      reg_cfg_ind_data;
  logic                                                        cfg_reg_ind_done;
  result_e                                                     cfg_reg_ind_result;
  words_t                                                      cfg_reg_ind_data;
  logic                                                        reg_sts_read_valid;
  logic                                                        reg_sts_read_snapshot;
  logic           [                PORT_W-1:0]                 reg_sts_read_port;
  logic           [                       4:0]                 reg_sts_read_index;
  logic                                                        sts_reg_read_done;
  words_t                                                      sts_reg_read_data;
  logic                                                        reg_cfg_cmd_valid;
  cmd_op_e                                                     reg_cfg_cmd_op;
  logic           [                PORT_W-1:0]                 reg_cfg_cmd_port;
  logic           [               FRAME_W-1:0]                 reg_cfg_cmd_stamp;
  logic                                                        cfg_reg_cmd_done;
  result_e                                                     cfg_reg_cmd_result;
  logic                                                        reg_plc_quiet_valid;
  logic           [                PORT_W-1:0]                 reg_plc_quiet_port;
  logic           [               FRAME_W-1:0]                 reg_plc_quiet_stamp;
  logic           [               FRAME_W-1:0]                 reg_plc_quiet_frame;
  logic           [                WORD_W-1:0]                 reg_plc_quiet_length;
  logic           [            ALLOC_ID_W-1:0]                 reg_plc_quiet_alloc_id;
  logic                                                        plc_reg_quiet_done;
  result_e                                                     plc_reg_quiet_result;

  logic                                                        sla_cfg_tcont_req_valid;
  logic           [                PORT_W-1:0]                 sla_cfg_tcont_req_port;
  logic           [               TCONT_W-1:0]                 sla_cfg_tcont_req_index;
  logic                                                        cfg_sla_tcont_rsp_valid;
  tcont_cfg_t                                                  cfg_sla_tcont_rsp_entry;
  logic           [             PROFILE_W-1:0]                 cfg_sla_tcont_rsp_profile;
  tenant_cfg_t    [                 PORTS-1:0][   TENANTS-1:0] cfg_all_tenant;
  profile_cfg_t   [                 PORTS-1:0][  PROFILES-1:0] cfg_all_profile;
  placement_cfg_t [                 PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement;
  port_cfg_t      [                 PORTS-1:0]                 cfg_all_port;
  logic           [                 PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax;
  logic           [                 PORTS-1:0]                 cfg_all_flip;

  logic                                                        map_sts_grant_valid;
  logic           [                PORT_W-1:0]                 map_sts_grant_port;
  logic           [              TENANT_W-1:0]                 map_sts_grant_tenant;
  logic           [                WORD_W-1:0]                 map_sts_grant_words;
  logic                                                        tns_sts_stat_valid;
  logic           [PORT_W+TENANT_W+2*STAT_W:0]                 tns_sts_stat;
  ;
  ;

  ccd_regs u_regs (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .irq                         (irq),
      .seq_all_init_done           (seq_all_init_done),
      .seq_all_frame               (seq_all_frame),
      .ing_evt_dropped             (ing_evt_dropped),
      .ing_evt_stale               (ing_evt_stale),
      .plc_evt_dropped             (plc_evt_dropped),
      .plc_evt_late                (plc_evt_late),
      .plc_evt_quiet_placed        (plc_evt_quiet_placed),
      .plc_evt_quiet_deferred      (plc_evt_quiet_deferred),
      .seq_evt_overrun             (seq_evt_overrun),
      .cfg_evt_commit_done         (cfg_evt_commit_done),
      .cfg_evt_commit_done_port    (cfg_evt_commit_done_port),
      .cfg_evt_commit_rejected     (cfg_evt_commit_rejected),
      .cfg_evt_commit_rejected_port(cfg_evt_commit_rejected_port),
      .map_reg_build_valid         (map_reg_build_valid),
      .map_reg_build_port          (map_reg_build_port),
      .map_reg_build_cycles        (map_reg_build_cycles),
      .cfg_reg_commit_pending      (cfg_reg_commit_pending),
      .cfg_reg_copy_busy           (cfg_reg_copy_busy),
      .plc_reg_quiet_pending       (plc_reg_quiet_pending),
      .plc_reg_quiet_deferred      (plc_reg_quiet_deferred),
      .seq_reg_overrun             (seq_reg_overrun),
      .tns_reg_budget_short        (tns_reg_budget_short),
      .seq_reg_cut_write           (seq_reg_cut_write),
      .seq_reg_cut                 (seq_reg_cut),
      .reg_cfg_ind_valid           (reg_cfg_ind_valid),
      .reg_cfg_ind_op              (reg_cfg_ind_op),
      .reg_cfg_ind_table           (reg_cfg_ind_table),
      .reg_cfg_ind_port            (reg_cfg_ind_port),
      .reg_cfg_ind_index           (reg_cfg_ind_index),
      .reg_cfg_ind_active          (reg_cfg_ind_active),
      .reg_cfg_ind_data            (reg_cfg_ind_data),
      .cfg_reg_ind_done            (cfg_reg_ind_done),
      .cfg_reg_ind_result          (cfg_reg_ind_result),
      .cfg_reg_ind_data            (cfg_reg_ind_data),
      .reg_sts_read_valid          (reg_sts_read_valid),
      .reg_sts_read_snapshot       (reg_sts_read_snapshot),
      .reg_sts_read_port           (reg_sts_read_port),
      .reg_sts_read_index          (reg_sts_read_index),
      .sts_reg_read_done           (sts_reg_read_done),
      .sts_reg_read_data           (sts_reg_read_data),
      .reg_cfg_cmd_valid           (reg_cfg_cmd_valid),
      .reg_cfg_cmd_op              (reg_cfg_cmd_op),
      .reg_cfg_cmd_port            (reg_cfg_cmd_port),
      .reg_cfg_cmd_stamp           (reg_cfg_cmd_stamp),
      .cfg_reg_cmd_done            (cfg_reg_cmd_done),
      .cfg_reg_cmd_result          (cfg_reg_cmd_result),
      .reg_plc_quiet_valid         (reg_plc_quiet_valid),
      .reg_plc_quiet_port          (reg_plc_quiet_port),
      .reg_plc_quiet_stamp         (reg_plc_quiet_stamp),
      .reg_plc_quiet_frame         (reg_plc_quiet_frame),
      .reg_plc_quiet_length        (reg_plc_quiet_length),
      .reg_plc_quiet_alloc_id      (reg_plc_quiet_alloc_id),
      .plc_reg_quiet_done          (plc_reg_quiet_done),
      .plc_reg_quiet_result        (plc_reg_quiet_result)
  );

  ccd_cfg_bank u_cfg (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_wheel_port              (seq_wheel_port),
      .seq_all_build               (seq_all_build),
      .seq_all_phase               (seq_all_phase),
      .seq_all_phase_start         (seq_all_phase_start),
      .cfg_seq_init_done           (cfg_seq_init_done),
      .cfg_seq_done                (cfg_seq_done),
      .cfg_seq_decided             (cfg_seq_decided),
      .sla_cfg_tcont_req_valid     (sla_cfg_tcont_req_valid),
      .sla_cfg_tcont_req_port      (sla_cfg_tcont_req_port),
      .sla_cfg_tcont_req_index     (sla_cfg_tcont_req_index),
      .cfg_sla_tcont_rsp_valid     (cfg_sla_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry     (cfg_sla_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile   (cfg_sla_tcont_rsp_profile),
      .cfg_all_tenant              (cfg_all_tenant),
      .cfg_all_profile             (cfg_all_profile),
      .cfg_all_placement           (cfg_all_placement),
      .cfg_all_port                (cfg_all_port),
      .cfg_all_hmax                (cfg_all_hmax),
      .cfg_all_flip                (cfg_all_flip),
      .reg_cfg_ind_valid           (reg_cfg_ind_valid),
      .reg_cfg_ind_op              (reg_cfg_ind_op),
      .reg_cfg_ind_table           (reg_cfg_ind_table),
      .reg_cfg_ind_port            (reg_cfg_ind_port),
      .reg_cfg_ind_index           (reg_cfg_ind_index),
      .reg_cfg_ind_active          (reg_cfg_ind_active),
      .reg_cfg_ind_data            (reg_cfg_ind_data),
      .cfg_reg_ind_done            (cfg_reg_ind_done),
      .cfg_reg_ind_result          (cfg_reg_ind_result),
      .cfg_reg_ind_data            (cfg_reg_ind_data),
      .reg_cfg_cmd_valid           (reg_cfg_cmd_valid),
      .reg_cfg_cmd_op              (reg_cfg_cmd_op),
      .reg_cfg_cmd_port            (reg_cfg_cmd_port),
      .reg_cfg_cmd_stamp           (reg_cfg_cmd_stamp),
      .cfg_reg_cmd_done            (cfg_reg_cmd_done),
      .cfg_reg_cmd_result          (cfg_reg_cmd_result),
      .cfg_reg_commit_pending      (cfg_reg_commit_pending),
      .cfg_reg_copy_busy           (cfg_reg_copy_busy),
      .cfg_evt_commit_done         (cfg_evt_commit_done),
      .cfg_evt_commit_done_port    (cfg_evt_commit_done_port),
      .cfg_evt_commit_rejected     (cfg_evt_commit_rejected),
      .cfg_evt_commit_rejected_port(cfg_evt_commit_rejected_port)
  );

  ccd_stats u_stats (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_wheel_port              (seq_wheel_port),
      .frame_sync                  (frame_sync),
      .seq_all_phase               (seq_all_phase),
      .cfg_all_flip                (cfg_all_flip),
      .sts_seq_init_done           (sts_seq_init_done),
      .seq_evt_build               (seq_evt_build),
      .seq_evt_build_port          (seq_evt_build_port),
      .seq_evt_overrun             (seq_evt_overrun),
      .seq_evt_overrun_port        (seq_evt_overrun_port),
      .plc_evt_late                (plc_evt_late),
      .plc_evt_late_port           (plc_evt_late_port),
      .ing_evt_dropped             (ing_evt_dropped),
      .ing_evt_dropped_port        (ing_evt_dropped_port),
      .plc_evt_dropped             (plc_evt_dropped),
      .plc_evt_dropped_port        (plc_evt_dropped_port),
      .ing_evt_stale               (ing_evt_stale),
      .ing_evt_stale_port          (ing_evt_stale_port),
      .cfg_evt_commit_rejected     (cfg_evt_commit_rejected),
      .cfg_evt_commit_rejected_port(cfg_evt_commit_rejected_port),
      .plc_evt_quiet_deferred      (plc_evt_quiet_deferred),
      .plc_evt_quiet_deferred_port (plc_evt_quiet_deferred_port),
      .plc_evt_quiet_placed        (plc_evt_quiet_placed),
      .plc_evt_quiet_placed_port   (plc_evt_quiet_placed_port),
      .map_sts_grant_valid         (map_sts_grant_valid),
      .map_sts_grant_port          (map_sts_grant_port),
      .map_sts_grant_tenant        (map_sts_grant_tenant),
      .map_sts_grant_words         (map_sts_grant_words),
      .tns_sts_stat_valid          (tns_sts_stat_valid),
      .tns_sts_stat                (tns_sts_stat),
      .reg_sts_read_valid          (reg_sts_read_valid),
      .reg_sts_read_snapshot       (reg_sts_read_snapshot),
      .reg_sts_read_port           (reg_sts_read_port),
      .reg_sts_read_index          (reg_sts_read_index),
      .sts_reg_read_done           (sts_reg_read_done),
      .sts_reg_read_data           (sts_reg_read_data)
  );

  // ---------------------------------------------------------------------------
  // Sequencer and neighbour models
  // ---------------------------------------------------------------------------

  int               builds     [PORTS];
  int               flips_seen [PORTS];
  int               boundaries [PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wheel_port    <= '0;
      seq_all_init_done <= 1'b0;
    end else begin
      seq_wheel_port    <= seq_wheel_port + 1'b1;
      seq_all_init_done <= cfg_seq_init_done && sts_seq_init_done;
    end
  end

  // A sync counts the frame in the next cycle and, after initialization,
  // opens the boundary phase of the new build.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        seq_all_frame[port] <= '0;
        seq_all_build[port] <= '0;
        seq_all_phase[port] <= PHASE_IDLE;
      end
      seq_all_phase_start <= '0;
      seq_evt_build       <= 1'b0;
      seq_evt_build_port  <= '0;
    end else begin
      seq_all_phase_start <= '0;
      seq_evt_build       <= 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (frame_sync[port]) begin
          seq_all_frame[port] <= seq_all_frame[port] + 1'b1;
          if (seq_all_init_done) begin
            seq_all_build[port]       <= seq_all_frame[port] + 1'b1;
            seq_all_phase[port]       <= PHASE_BOUNDARY;
            seq_all_phase_start[port] <= 1'b1;
            seq_evt_build             <= 1'b1;
            seq_evt_build_port        <= PORT_W'(port);
          end
        end else if (cfg_seq_done[port]) begin
          seq_all_phase[port] <= PHASE_IDLE;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && cfg_all_flip[port]) begin
        flips_seen[port]++;
      end
      if (rst_n && cfg_seq_done[port]) begin
        boundaries[port]++;
      end
    end
  end

  // The placer answers a quiet request two cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_reg_quiet_done <= 1'b0;
    end else begin
      plc_reg_quiet_done <= reg_plc_quiet_valid;
    end
  end

  assign plc_reg_quiet_result  = RESULT_OK;
  assign plc_reg_quiet_pending = '0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic string check_context();
    return $sformatf("cycle %0d: ", cycle);
  endfunction

  `include "ccd_unit_check.svh"

  function automatic void check_value(logic [31:0] actual, logic [31:0] expected, string what);
    check(actual === expected, $sformatf("%s: read %h, expected %h", what, actual, expected));
  endfunction

  // Header values, each looked up by name
  function automatic int unsigned hdr(string name);
    if (ccd_header_known(name) == 0) begin
      errors++;
      $display("ERROR: %s is not in the header table", name);
      return 32'hDEAD_BEEF;
    end
    return ccd_header_value(name);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0] sync_with_write;

  task automatic idle_bus();
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
  endtask

  // Signals are driven on the falling edge and sampled just before the rising
  // edge; a sync requested with the write lands in the handshake cycle.
  task automatic axi_write(input int unsigned address, input logic [31:0] data,
                           input logic [3:0] strobes, output logic [1:0] response);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address[11:0];
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strobes;
    #0.4;
    while (!(s_axil_awready && s_axil_wready)) begin
      @(negedge clk);
      #0.4;
    end
    frame_sync = sync_with_write;
    @(negedge clk);
    frame_sync = '0;
    sync_with_write = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    #0.4;
    while (!s_axil_bvalid) begin
      @(negedge clk);
      #0.4;
    end
    response = s_axil_bresp;
    @(posedge clk);
  endtask

  task automatic axi_read(input int unsigned address, output logic [31:0] data,
                          output logic [1:0] response);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address[11:0];
    #0.4;
    while (!s_axil_arready) begin
      @(negedge clk);
      #0.4;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    #0.4;
    while (!s_axil_rvalid) begin
      @(negedge clk);
      #0.4;
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(posedge clk);
  endtask

  task automatic reg_write(input int unsigned address, input logic [31:0] data);
    logic [1:0] response;
    axi_write(address, data, 4'hF, response);
    check(response == 2'b00, $sformatf("write of %h answered %0d", address, response));
  endtask

  task automatic reg_read(input int unsigned address, output logic [31:0] data);
    logic [1:0] response;
    axi_read(address, data, response);
    check(response == 2'b00, $sformatf("read of %h answered %0d", address, response));
  endtask

  task automatic ind_access(input int table_id, input int port, input int index, input bit active,
                            input int command, input words_t data_in, output words_t data_out,
                            output int status);
    logic [31:0] word;
    int unsigned address;
    address = ccd_header_ind_addr(table_id, port, index) |
        (active ? hdr("CCD_IND_ADDR_ACTIVE") : 0);
    reg_write(hdr("CCD_REG_IND_ADDR"), address);
    if (command == int'(hdr("CCD_IND_CMD_WRITE"))) begin
      reg_write(hdr("CCD_REG_IND_DATA0"), data_in[0]);
      reg_write(hdr("CCD_REG_IND_DATA1"), data_in[1]);
      reg_write(hdr("CCD_REG_IND_DATA2"), data_in[2]);
      reg_write(hdr("CCD_REG_IND_DATA3"), data_in[3]);
    end
    reg_write(hdr("CCD_REG_IND_CMD"), command);
    reg_read(hdr("CCD_REG_IND_STATUS"), word);
    status = int'(word);
    reg_read(hdr("CCD_REG_IND_DATA0"), data_out[0]);
    reg_read(hdr("CCD_REG_IND_DATA1"), data_out[1]);
    reg_read(hdr("CCD_REG_IND_DATA2"), data_out[2]);
    reg_read(hdr("CCD_REG_IND_DATA3"), data_out[3]);
  endtask

  task automatic ind_write(input int table_id, input int port, input int index, input words_t data,
                           output int status);
    words_t unused;
    ind_access(table_id, port, index, 1'b0, hdr("CCD_IND_CMD_WRITE"), data, unused, status);
  endtask

  task automatic ind_read(input int table_id, input int port, input int index, input bit active,
                          output words_t data, output int status);
    ind_access(table_id, port, index, active, hdr("CCD_IND_CMD_READ"), '0, data, status);
  endtask

  // Write that must succeed, then a read back of the shadow
  task automatic ind_write_ok(input int table_id, input int port, input int index,
                              input words_t data);
    int status;
    ind_write(table_id, port, index, data, status);
    check(status == int'(hdr("CCD_RESULT_OK")), $sformatf(
          "write of table %0d port %0d index %0d: status %0d", table_id, port, index, status));
  endtask

  task automatic expect_entry(input int table_id, input int port, input int index, input bit active,
                              input words_t expected, input string what);
    words_t data;
    int     status;
    ind_read(table_id, port, index, active, data, status);
    check(status == int'(hdr("CCD_RESULT_OK")), $sformatf("%s: read status %0d", what, status));
    for (int word = 0; word < IndWords; word++) begin
      check_value(data[word], expected[word], $sformatf("%s DATA%0d", what, word));
    end
  endtask

  task automatic expect_status(input int table_id, input int port, input int index, input bit write,
                               input words_t data, input int expected, input string what);
    words_t unused;
    int     status;
    if (write) begin
      ind_write(table_id, port, index, data, status);
    end else begin
      ind_read(table_id, port, index, 1'b0, unused, status);
    end
    check(status == expected, $sformatf("%s: status %0d, expected %0d", what, status, expected));
  endtask

  task automatic command(input int op, input int port, output int result);
    logic [31:0] word;
    reg_write(hdr("CCD_REG_CMD"), ccd_header_cmd_word(op, port));
    reg_read(hdr("CCD_REG_CMD_RESULT"), word);
    result = int'(word);
  endtask

  // The boundary ends with the configuration bank's done pulse
  task automatic wait_boundary(input int port, input int previous);
    while (boundaries[port] == previous) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic sync_port(input int port);
    int previous;
    previous = boundaries[port];
    @(negedge clk);
    frame_sync[port] = 1'b1;
    @(negedge clk);
    frame_sync = '0;
    if (seq_all_init_done) begin
      builds[port]++;
      wait_boundary(port, previous);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_copy_done(input int port);
    logic [31:0] status;
    int          start;
    start = cycle;
    do begin
      reg_read(hdr("CCD_REG_STATUS"), status);
    end while (status[hdr(
        "CCD_STATUS_COPY_BUSY_SHIFT"
    )+port] && (cycle - start) < 2 * CopyLimit);
    check(!status[hdr("CCD_STATUS_COPY_BUSY_SHIFT")+port], "copy-forward ended");
    check((cycle - start) <= CopyLimit, $sformatf("copy-forward took %0d cycles", cycle - start));
  endtask

  task automatic expect_irq_bits(input int unsigned mask, input bit expected, input string what);
    logic [31:0] status;
    reg_read(hdr("CCD_REG_IRQ_STATUS"), status);
    check(((status & mask) != 0) == expected, $sformatf(
          "%s: IRQ_STATUS %h, mask %h", what, status, mask));
  endtask

  task automatic clear_irq();
    reg_write(hdr("CCD_REG_IRQ_STATUS"), hdr("CCD_IRQ_ALL"));
  endtask

  // ---------------------------------------------------------------------------
  // Entry builders, fields placed with the header shifts
  // ---------------------------------------------------------------------------

  function automatic words_t tcont_words(int fixed, int assured, int nonassured, int besteffort,
                                         int alloc_id, int onu, int tenant, bit enable,
                                         bit reporting, int weight_na, int weight_be);
    words_t words;
    words = '0;
    words[0] = (fixed << hdr("CCD_TCONT_D0_FIXED_SHIFT")) |
        (assured << hdr("CCD_TCONT_D0_ASSURED_SHIFT"));
    words[1] = (nonassured << hdr("CCD_TCONT_D1_NONASSURED_SHIFT")) |
        (besteffort << hdr("CCD_TCONT_D1_BESTEFFORT_SHIFT"));
    words[2] = (alloc_id << hdr("CCD_TCONT_D2_ALLOC_ID_SHIFT")) |
        (onu << hdr("CCD_TCONT_D2_ONU_SHIFT")) | (tenant << hdr("CCD_TCONT_D2_TENANT_SHIFT")) |
        (enable ? hdr("CCD_TCONT_D2_ENABLE") : 0) | (reporting ? hdr("CCD_TCONT_D2_REPORTING") : 0);
    words[3] = (weight_na << hdr("CCD_TCONT_D3_WEIGHT_NA_SHIFT")) |
        (weight_be << hdr("CCD_TCONT_D3_WEIGHT_BE_SHIFT"));
    return words;
  endfunction

  function automatic words_t guaranteed_tcont(int fixed, int assured, int onu, bit enable);
    return tcont_words(fixed, assured, 0, 0, 0, onu, 0, enable, 1'b1, 0, 0);
  endfunction

  function automatic words_t tenant_words(bit enable, int weight, int min_rate, int max_rate);
    words_t words;
    words = '0;
    words[0] = (enable ? hdr("CCD_TENANT_D0_ENABLE") : 0) |
        (weight << hdr("CCD_TENANT_D0_WEIGHT_SHIFT"));
    words[1] = (min_rate << hdr("CCD_TENANT_D1_MIN_RATE_SHIFT")) |
        (max_rate << hdr("CCD_TENANT_D1_MAX_RATE_SHIFT"));
    return words;
  endfunction

  function automatic words_t one_word(int value);
    words_t words;
    words = '0;
    words[0] = value;
    return words;
  endfunction

  function automatic words_t placement_words(int start, int words_count, int tcont, bit enable,
                                             bit cooperative, int period_log, int phase);
    words_t words;
    words = '0;
    words[0] = (start << hdr("CCD_PLACE_D0_START_SHIFT")) |
        (words_count << hdr("CCD_PLACE_D0_WORDS_SHIFT"));
    words[1] = tcont | (enable ? hdr("CCD_PLACE_D1_ENABLE") : 0) |
        (cooperative ? hdr("CCD_PLACE_D1_COOPERATIVE") : 0) |
        (period_log << hdr("CCD_PLACE_D1_PERIOD_LOG_SHIFT"));
    words[2] = phase;
    return words;
  endfunction

  function automatic words_t port_words(int grain, int max_alloc, int poll_interval,
                                        int poll_budget);
    words_t words;
    words = '0;
    words[0] = (grain << hdr("CCD_PORT_D0_GRAIN_SHIFT")) |
        (max_alloc << hdr("CCD_PORT_D0_MAX_ALLOC_SHIFT"));
    words[1] = (poll_interval << hdr("CCD_PORT_D1_POLL_INTERVAL_SHIFT")) |
        (poll_budget << hdr("CCD_PORT_D1_POLL_BUDGET_SHIFT"));
    return words;
  endfunction

  // ---------------------------------------------------------------------------
  // Event drivers
  // ---------------------------------------------------------------------------

  task automatic idle_events();
    seq_evt_overrun = 1'b0;
    seq_evt_overrun_port = '0;
    ing_evt_dropped = 1'b0;
    ing_evt_dropped_port = '0;
    ing_evt_stale = 1'b0;
    ing_evt_stale_port = '0;
    plc_evt_dropped = 1'b0;
    plc_evt_dropped_port = '0;
    plc_evt_late = 1'b0;
    plc_evt_late_port = '0;
    plc_evt_quiet_placed = 1'b0;
    plc_evt_quiet_placed_port = '0;
    plc_evt_quiet_deferred = 1'b0;
    plc_evt_quiet_deferred_port = '0;
    map_reg_build_valid = 1'b0;
    seq_reg_cut_write = '0;
    seq_reg_cut = '0;
    map_reg_build_port = '0;
    map_reg_build_cycles = '0;
    map_sts_grant_valid = 1'b0;
    map_sts_grant_port = '0;
    map_sts_grant_tenant = '0;
    map_sts_grant_words = '0;
    tns_sts_stat_valid = 1'b0;
    tns_sts_stat = '0;
    sla_cfg_tcont_req_valid = 1'b0;
    sla_cfg_tcont_req_port = '0;
    sla_cfg_tcont_req_index = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  task automatic reset_and_first_read(input string what);
    logic [31:0] data;
    logic [ 1:0] response;
    int          release_cycle;
    idle_bus();
    idle_events();
    seq_reg_overrun = '0;
    tns_reg_budget_short = '0;
    plc_reg_quiet_deferred = '0;
    frame_sync = '0;
    sync_with_write = '0;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
            !s_axil_rvalid && !irq,
          {what, ": bus quiet during reset"});
    end
    for (int port = 0; port < PORTS; port++) begin
      builds[port] = 0;
      flips_seen[port] = 0;
      boundaries[port] = 0;
    end
    // Release on a falling edge and present a read in the same cycle
    rst_n = 1'b1;
    release_cycle = cycle;
    axi_read(hdr("CCD_REG_ID"), data, response);
    check(response == 2'b00, {what, ": first read after reset is OKAY"});
    check_value(data, 32'h4343_4401, {what, ": ID in the first cycle after reset"});
    check((cycle - release_cycle) < 8, {what, ": first read answered promptly"});
  endtask

  task automatic wait_init(input int unsigned release_cycle);
    logic [31:0] status;
    do begin
      reg_read(hdr("CCD_REG_STATUS"), status);
    end while ((status & hdr(
        "CCD_STATUS_INIT_DONE"
    )) == 0 && (cycle - release_cycle) < 4 * InitLimit);
    check((status & hdr("CCD_STATUS_INIT_DONE")) != 0, "STATUS.INIT_DONE set");
    check((cycle - release_cycle) <= InitLimit + 40, $sformatf(
          "initialization took %0d cycles", cycle - release_cycle));
    expect_irq_bits(hdr("CCD_IRQ_INIT_DONE"), 1'b1, "INIT_DONE cause raised");
  endtask

  // Identity, unmapped addresses, enables
  task automatic test_registers();
    logic [31:0] data;
    logic [1:0] response;
    int unsigned unmapped[7] = '{32'h01C, 32'h02C, 32'h048, 32'h0FC, 32'h10E, 32'h180, 32'h002};

    check_value(hdr("CCD_ID_VALUE"), 32'h4343_4401, "header ID value");
    reg_read(hdr("CCD_REG_ID"), data);
    check_value(data, hdr("CCD_ID_VALUE"), "ID");
    reg_read(hdr("CCD_REG_CAPS"), data);
    // 8 ports, 16 tenants, 1,024 T-CONTs
    check_value(data, 32'h0400_1008, "CAPS");
    check_value((data & hdr("CCD_CAPS_TCONTS_MASK")) >> hdr("CCD_CAPS_TCONTS_SHIFT"), 1024,
                "CAPS T-CONTs field");
    check_value((data & hdr("CCD_CAPS_TENANTS_MASK")) >> hdr("CCD_CAPS_TENANTS_SHIFT"), 16,
                "CAPS tenants field");
    check_value((data & hdr("CCD_CAPS_PORTS_MASK")) >> hdr("CCD_CAPS_PORTS_SHIFT"), 8,
                "CAPS ports field");

    foreach (unmapped[position]) begin
      axi_read(unmapped[position], data, response);
      check(response == 2'b10, $sformatf(
            "read of %h: SLVERR expected, got %0d", unmapped[position], response));
      axi_write(unmapped[position], 32'hFFFF_FFFF, 4'hF, response);
      check(response == 2'b10, $sformatf(
            "write of %h: SLVERR expected, got %0d", unmapped[position], response));
    end
    axi_read(ccd_header_port_reg(2, 7), data, response);
    check(response == 2'b00, "PORT_FLAGS(7) is mapped");
    axi_read(ccd_header_port_reg(3, 7), data, response);
    check(response == 2'b00, "PORT_CUT(7) is mapped");

    reg_write(hdr("CCD_REG_IRQ_ENABLE"), 32'h0000_02A5);
    reg_read(hdr("CCD_REG_IRQ_ENABLE"), data);
    check_value(data, 32'h0000_02A5, "IRQ_ENABLE read back");
    axi_write(hdr("CCD_REG_IRQ_ENABLE"), 32'hFFFF_FFFF, 4'b0001, response);
    reg_read(hdr("CCD_REG_IRQ_ENABLE"), data);
    check_value(data, 32'h0000_02FF, "IRQ_ENABLE after a byte write");
    reg_write(hdr("CCD_REG_IRQ_ENABLE"), 32'h0);
    reg_read(hdr("CCD_REG_IRQ_ENABLE"), data);
    check_value(data, 32'h0, "IRQ_ENABLE cleared");

    reg_write(hdr("CCD_REG_QW_FRAME"), 32'hABCD_1234);
    reg_read(hdr("CCD_REG_QW_FRAME"), data);
    check_value(data, 32'h0000_1234, "QW_FRAME keeps bits 15:0");
    reg_write(hdr("CCD_REG_QW_PARAM"), 32'hFFFF_0040);
    reg_read(hdr("CCD_REG_QW_PARAM"), data);
    check_value(data, 32'h3FFF_0040, "QW_PARAM keeps length and Alloc-ID");
    reg_read(hdr("CCD_REG_CMD"), data);
    check_value(data, 32'h0, "CMD reads as zero");
  endtask

  // Interrupt line follows IRQ_STATUS & IRQ_ENABLE
  task automatic test_irq_line();
    words_t unused;
    int     status;
    clear_irq();
    reg_write(hdr("CCD_REG_IRQ_ENABLE"), hdr("CCD_IRQ_REFUSED"));
    wait_cycles(2);
    check(!irq, "irq low with no cause");
    ind_read(6, 0, 0, 1'b0, unused, status);
    check(status == int'(hdr("CCD_RESULT_BAD_TABLE")), "table 6 is BAD_TABLE");
    wait_cycles(2);
    check(irq, "irq high for an enabled REFUSED cause");
    clear_irq();
    wait_cycles(2);
    check(!irq, "irq low after clearing");
    reg_write(hdr("CCD_REG_IRQ_ENABLE"), 0);
  endtask

  // Write and read back of one entry of every table, undefined bits ignored
  task automatic test_tables(input int port);
    words_t written;
    words_t expected;
    words_t data;
    int     status;

    // T-CONT: defined bits only, per the header masks
    written = '{
        32'hFFFF_FFFF,
        32'hF000_0000 | 32'h0155 | (32'h7F << 14) | (32'd9 << 22) | 32'h0C00_0000,
        32'h0050_0060,
        32'h1234_0040
    };
    expected = written;
    expected[0] = written[0] & hdr("CCD_TCONT_D0_USED");
    expected[1] = written[1] & hdr("CCD_TCONT_D1_USED");
    expected[2] = written[2] & hdr("CCD_TCONT_D2_USED");
    expected[3] = written[3] & hdr("CCD_TCONT_D3_USED");
    check_value(hdr("CCD_TCONT_D3_USED"), 32'h0000_3F3F, "header T-CONT DATA3 bits");
    check_value(hdr("CCD_TCONT_D2_USED"), 32'h0FFF_FFFF, "header T-CONT DATA2 bits");
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 1023, written);
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 1023, 1'b0, expected, "T-CONT shadow");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 1023, 1'b1, '0, "T-CONT active");

    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 200, one_word(32'hFFFF_FFFF));
    expect_entry(hdr("CCD_TABLE_ONU"), port, 200, 1'b0, one_word(3), "ONU shadow");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 200, 1'b1, '0, "ONU active");

    written = '{32'hAAAA_AAAA, 32'h5555_5555, 32'h1111_2222, 32'hFFFF_FFFF};
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 15, written);
    expected = tenant_words(1'b1, 63, 'h2222, 'h1111);
    check_value(expected[0], 32'h0000_3F01, "tenant DATA0 layout");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 15, 1'b0, expected, "tenant shadow");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 15, 1'b1, '0, "tenant active");

    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 3, one_word(32'hFFFF_FF55));
    expect_entry(hdr("CCD_TABLE_PROFILE"), port, 3, 1'b0, one_word(32'h55), "profile shadow");
    expect_entry(hdr("CCD_TABLE_PROFILE"), port, 3, 1'b1, '0, "profile active");

    written = '{32'hFFFF_FFFF, 32'hFFFF_FFAB, 32'h05FF_03FF, 32'h0020_1000};
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 7, written);
    expected = placement_words(32'h1000, 32'h20, 32'h3FF, 1'b1, 1'b1, 5, 32'hAB);
    check_value(expected[1], 32'h0503_03FF, "placement DATA1 layout");
    expect_entry(hdr("CCD_TABLE_PLACEMENT"), port, 7, 1'b0, expected, "placement shadow");
    expect_entry(hdr("CCD_TABLE_PLACEMENT"), port, 7, 1'b1, '0, "placement active");

    written = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_2005, 32'h07D0_0064};
    ind_write_ok(hdr("CCD_TABLE_PORT"), port, 0, written);
    expect_entry(hdr("CCD_TABLE_PORT"), port, 0, 1'b0, port_words(100, 2000, 5, 32), "port shadow");
    // Reset values: grain 64, max_alloc 1,024, poll_interval 16, poll_budget 4
    expected = port_words(64, 1024, 16, 4);
    check_value(expected[0], 32'h0400_0040, "port reset DATA0");
    check_value(expected[1], 32'h0000_0410, "port reset DATA1");
    check_value(hdr("CCD_PORT_GRAIN_RESET"), 64, "header grain reset");
    check_value(hdr("CCD_PORT_MAX_ALLOC_RESET"), 1024, "header max_alloc reset");
    expect_entry(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, expected, "port active reset value");

    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 16, 1'b0, data, status);
    check(status == int'(hdr("CCD_RESULT_OK")), "live statistics read");
    ind_read(hdr("CCD_TABLE_STATS_SNAPSHOT"), port, 16, 1'b0, data, status);
    check(status == int'(hdr("CCD_RESULT_OK")), "snapshot statistics read");
    check_value(data[3], 0, "snapshot empty previous any commit");
  endtask

  task automatic test_codes(input int port);
    words_t        previous;
    words_t        data;
    int            status;
    int            ok;
    int            bad_value;
    int            bad_index;
    int            bad_table;
    logic   [31:0] word;

    ok = hdr("CCD_RESULT_OK");
    bad_value = hdr("CCD_RESULT_BAD_VALUE");
    bad_index = hdr("CCD_RESULT_BAD_INDEX");
    bad_table = hdr("CCD_RESULT_BAD_TABLE");
    check(ok == 0 && hdr("CCD_RESULT_BUSY"
          ) == 1 && bad_table == 2 && bad_index == 3 && bad_value == 4, "header result codes");

    clear_irq();
    previous = tcont_words(100, 0, 0, 0, 7, 3, 1, 1'b1, 1'b0, 0, 0);
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 40, previous);
    for (int fixed = 1; fixed <= 15; fixed += 7) begin
      expect_status(hdr("CCD_TABLE_TCONT"), port, 40, 1'b1, tcont_words(
                    fixed, 0, 0, 0, 0, 0, 0, 1'b1, 1'b0, 0, 0), bad_value, $sformatf(
                    "T-CONT fixed %0d", fixed));
    end
    expect_status(hdr("CCD_TABLE_TCONT"), port, 40, 1'b1, tcont_words(
                  15, 0, 0, 0, 0, 0, 0, 1'b0, 1'b0, 0, 0), bad_value, "T-CONT fixed 15, disabled");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 40, 1'b0, previous, "refused write left the entry");
    expect_irq_bits(hdr("CCD_IRQ_REFUSED"), 1'b1, "REFUSED after BAD_VALUE");
    expect_status(hdr("CCD_TABLE_TCONT"), port, 41, 1'b1, tcont_words(
                  16, 0, 0, 0, 0, 0, 0, 1'b1, 1'b0, 0, 0), ok, "T-CONT fixed 16");
    expect_status(hdr("CCD_TABLE_TCONT"), port, 41, 1'b1, tcont_words(
                  0, 0, 0, 0, 0, 0, 0, 1'b1, 1'b0, 0, 0), ok, "T-CONT fixed 0");

    expect_status(hdr("CCD_TABLE_PLACEMENT"), port, 2, 1'b1, placement_words(
                  500, 15, 1, 1'b1, 1'b0, 0, 0), bad_value, "placement of 15 words enabled");
    expect_status(hdr("CCD_TABLE_PLACEMENT"), port, 2, 1'b1, placement_words(
                  500, 15, 1, 1'b0, 1'b0, 0, 0), ok, "placement of 15 words disabled");
    expect_status(hdr("CCD_TABLE_PLACEMENT"), port, 2, 1'b1, placement_words(
                  500, 0, 1, 1'b0, 1'b0, 0, 0), ok, "placement cleared");

    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(31, 1024, 16, 4), bad_value,
                  "grain 31");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(4097, 1024, 16, 4), bad_value,
                  "grain 4097");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(64, 31, 16, 4), bad_value,
                  "max_alloc 31");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(64, 38881, 16, 4), bad_value,
                  "max_alloc 38,881");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(64, 1024, 16, 65), bad_value,
                  "poll_budget 65");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(32, 38880, 0, 64), ok,
                  "port limits accepted");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(4096, 32, 16, 4), ok,
                  "port limits accepted, other ends");
    expect_status(hdr("CCD_TABLE_PORT"), port, 0, 1'b1, port_words(64, 1024, 16, 4), ok,
                  "port parameters restored");

    expect_status(hdr("CCD_TABLE_ONU"), port, 256, 1'b1, one_word(1), bad_index, "ONU 256");
    expect_status(hdr("CCD_TABLE_ONU"), port, 256, 1'b0, '0, bad_index, "ONU 256 read");
    expect_status(hdr("CCD_TABLE_TENANT"), port, 16, 1'b1, '0, bad_index, "tenant 16");
    expect_status(hdr("CCD_TABLE_PROFILE"), port, 4, 1'b0, '0, bad_index, "profile 4");
    expect_status(hdr("CCD_TABLE_PLACEMENT"), port, 16, 1'b1, '0, bad_index, "placement 16");
    expect_status(hdr("CCD_TABLE_PORT"), port, 1, 1'b0, '0, bad_index, "port index 1");
    expect_status(hdr("CCD_TABLE_STATS_LIVE"), port, 17, 1'b0, '0, bad_index, "statistics 17");

    expect_status(6, port, 0, 1'b0, '0, bad_table, "table 6");
    expect_status(7, port, 0, 1'b1, '0, bad_table, "table 7");
    expect_status(10, port, 0, 1'b0, '0, bad_table, "table 10");
    expect_status(15, port, 0, 1'b1, '0, bad_table, "table 15");
    expect_status(hdr("CCD_TABLE_STATS_LIVE"), port, 0, 1'b1, '0, bad_table,
                  "write to live statistics");
    expect_status(hdr("CCD_TABLE_STATS_SNAPSHOT"), port, 0, 1'b1, '0, bad_table,
                  "write to the snapshot");

    reg_write(hdr("CCD_REG_IND_CMD"), 3);
    reg_read(hdr("CCD_REG_IND_STATUS"), word);
    check_value(word, bad_value, "IND_CMD of 3");
    command(0, port, status);
    check(status == bad_value, "CMD operation 0 is BAD_VALUE");
    command(hdr("CCD_OP_QUIET"), port, status);
    check(status == ok, "QUIET forwarded to the placer");
    expect_irq_bits(hdr("CCD_IRQ_REFUSED"), 1'b1, "REFUSED after the code checks");
    ind_read(hdr("CCD_TABLE_TCONT"), port, 40, 1'b0, data, status);
    check(status == ok, "OK after refusals");
  endtask

  // Commit accepted at the next sync, with copy-forward
  task automatic test_commit(input int port);
    words_t             tenant;
    words_t             tcont;
    words_t             data;
    int                 result;
    logic        [31:0] word;
    int                 flips_before;
    int                 frames_before;
    int unsigned        accepted_before;

    tenant = tenant_words(1'b1, 5, 100, 2000);
    tcont  = tcont_words(0, 200, 0, 0, 77, 4, 3, 1'b1, 1'b1, 2, 3);
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 3, tenant);
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 10, tcont);
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 1, one_word(20));
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 4, one_word(1));
    clear_irq();

    // GW 200, GN 1, OW 20, HMAX 20, PW 4 * 36 = 144, MW 100: total 464
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "commit accepted for the next sync");
    reg_read(hdr("CCD_REG_STATUS"), word);
    check(word[hdr("CCD_STATUS_COMMIT_PENDING_SHIFT")+port], "COMMIT_PENDING set");
    expect_status(hdr("CCD_TABLE_TENANT"), port, 4, 1'b1, tenant, hdr("CCD_RESULT_BUSY"),
                  "write during a pending commit");
    expect_status(hdr("CCD_TABLE_TENANT"), (port + 1) % PORTS, 4, 1'b1, tenant, hdr("CCD_RESULT_OK"
                  ), "write to another port during a pending commit");
    expect_status(hdr("CCD_TABLE_TENANT"), (port + 1) % PORTS, 4, 1'b1, '0, hdr("CCD_RESULT_OK"),
                  "other port restored");
    expect_status(6, port, 0, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                  "write to table 6 during a pending commit");
    expect_status(hdr("CCD_TABLE_STATS_LIVE"), port, 0, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                  "write to live statistics during a pending commit");
    expect_status(hdr("CCD_TABLE_TENANT"), port, 16, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                  "write to tenant 16 during a pending commit");
    expect_status(hdr("CCD_TABLE_TCONT"), port, 0, 1'b1, tcont_words(
                  15, 0, 0, 0, 0, 0, 0, 1'b1, 1'b0, 0, 0), hdr("CCD_RESULT_BUSY"),
                  "bad value written during a pending commit");
    expect_status(hdr("CCD_TABLE_TENANT"), port, 16, 1'b0, '0, hdr("CCD_RESULT_BAD_INDEX"),
                  "read of tenant 16 during a pending commit");
    expect_status(6, port, 0, 1'b0, '0, hdr("CCD_RESULT_BAD_TABLE"),
                  "read of table 6 during a pending commit");
    command(0, port, result);
    check(result == int'(hdr("CCD_RESULT_BAD_VALUE")), "CMD operation 0 during a pending commit");
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_BUSY")), "second commit is BUSY");
    command(hdr("CCD_OP_DISCARD"), port, result);
    check(result == int'(hdr("CCD_RESULT_BUSY")), "discard during a commit is BUSY");
    expect_irq_bits(hdr("CCD_IRQ_REFUSED"), 1'b1, "REFUSED after BUSY");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 3, 1'b1, '0, "active unchanged previous the sync");

    wait_cycles(300);
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 16, 1'b0, data, result);
    accepted_before = (data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_MASK")) >>
        hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_SHIFT");
    check_value(data[0], builds[port], "frames before the commit sync");

    flips_before  = flips_seen[port];
    frames_before = builds[port];
    sync_port(port);
    check(flips_seen[port] == flips_before + 1, "flip pulse at the boundary");
    check(
        cfg_all_tenant[port][3].enable && cfg_all_tenant[port][3].min_rate == 100 &&
          cfg_all_tenant[port][3].weight == 5,
        "exported tenant follows the flip");
    check(cfg_all_hmax[port] == 20, "exported HMAX follows the flip");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 3, 1'b1, tenant, "active tenant after the flip");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 10, 1'b1, tcont, "active T-CONT after the flip");
    reg_read(hdr("CCD_REG_STATUS"), word);
    check(!word[hdr("CCD_STATUS_COMMIT_PENDING_SHIFT")+port], "COMMIT_PENDING cleared");
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "COMMIT_DONE raised");
    reg_read(ccd_header_port_reg(2, port), word);
    check_value(word, hdr("CCD_PORT_FLAGS_LAST_ACCEPTED"), "PORT_FLAGS after acceptance");

    // A write while the copy walks is refused
    reg_read(hdr("CCD_REG_STATUS"), word);
    if (word[hdr("CCD_STATUS_COPY_BUSY_SHIFT")+port]) begin
      expect_status(hdr("CCD_TABLE_TENANT"), port, 4, 1'b1, tenant, hdr("CCD_RESULT_BUSY"),
                    "write during copy-forward");
      expect_status(7, port, 0, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                    "write to table 7 during copy-forward");
      expect_status(hdr("CCD_TABLE_PLACEMENT"), port, 16, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                    "write to placement 16 during copy-forward");
    end else begin
      check(0, "copy-forward should still run right after the flip");
    end
    wait_copy_done(port);
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 3, 1'b0, tenant, "shadow tenant after copy");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 10, 1'b0, tcont, "shadow T-CONT after copy");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 4, 1'b0, one_word(1), "shadow ONU after copy");
    expect_entry(hdr("CCD_TABLE_PROFILE"), port, 1, 1'b0, one_word(20),
                 "shadow profile after copy");

    // Counted once, and the snapshot was taken at the same sync
    wait_cycles(300);
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 16, 1'b0, data, result);
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_ACCEPTED_SHIFT"), accepted_before + 1,
                "commits_accepted");
    check_value(data[0], builds[port], "frames counts the builds");
    check(frames_before + 1 == builds[port], "one build for the sync");

    // The snapshot holds the counters from just before the accepting sync
    ind_read(hdr("CCD_TABLE_STATS_SNAPSHOT"), port, 16, 1'b0, data, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "snapshot read after the commit");
    check_value(data[0], frames_before, "snapshot frames");
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_ACCEPTED_SHIFT"), accepted_before,
                "snapshot commits_accepted");
  endtask

  // The pass reads the active entry and its ONU's profile three cycles later
  task automatic test_pass_read(input int port);
    tcont_cfg_t entry;
    logic [PROFILE_W-1:0] profile;
    bit seen;
    @(negedge clk);
    while (seq_wheel_port != PORT_W'(port)) @(negedge clk);
    sla_cfg_tcont_req_valid = 1'b1;
    sla_cfg_tcont_req_port  = PORT_W'(port);
    sla_cfg_tcont_req_index = 10;
    @(negedge clk);
    sla_cfg_tcont_req_valid = 1'b0;
    seen = 1'b0;
    for (int delay = 1; delay <= 3; delay++) begin
      check(cfg_sla_tcont_rsp_valid == (delay == 3), $sformatf(
            "pass response valid %0b at %0d cycles", cfg_sla_tcont_rsp_valid, delay));
      if (cfg_sla_tcont_rsp_valid) begin
        entry   = cfg_sla_tcont_rsp_entry;
        profile = cfg_sla_tcont_rsp_profile;
        seen    = 1'b1;
      end
      if (delay < 3) @(negedge clk);
    end
    check(
        seen && entry.assured == 200 && entry.onu == 4 && entry.tenant == 3 &&
          entry.alloc_id == 77 && entry.enable,
        "pass entry");
    check(seen && profile == 1, "pass profile of the entry's ONU");
  endtask

  // Hand-computed admission case on one port
  task automatic test_admission(input int port);
    int result;
    words_t data;
    logic [31:0] word;

    // Profile 2 overhead 50 is HMAX. ONU 7 on profile 2, ONU 8 on profile 0.
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 2, one_word(50));
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 7, one_word(2));
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 8, one_word(0));
    // GW: 20,000 + max(10, 16) + (16 + 5,000) = 25,032, GN 3
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 0, guaranteed_tcont(20000, 0, 7, 1'b1));
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 1, guaranteed_tcont(0, 10, 7, 1'b1));
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 2, guaranteed_tcont(16, 5000, 8, 1'b1));
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 3, guaranteed_tcont(30000, 0, 9, 1'b0));
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 4, tcont_words(
                 0, 0, 5000, 0, 0, 9, 0, 1'b1, 1'b1, 0, 0));
    // RW: (100 + 100 + 31) + (200 + 100 + 31) = 562, RN 2
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 0, placement_words(1000, 100, 5, 1'b1, 1'b0, 0, 0
                 ));
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 1, placement_words(2000, 200, 6, 1'b1, 1'b0, 0, 0
                 ));
    // MW: 1,000 from tenant 0; tenant 1 is disabled
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 0, tenant_words(1'b1, 0, 1000, 0));
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 1, tenant_words(1'b0, 0, 5000, 0));
    // OW 50, PW 4 * (16 + 50) = 264. Total 25,032 + 50 + 264 + 562 + 1,000 = 26,908,
    // so tenant 2 may take 38,880 - 26,908 = 11,972 words.
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 2, tenant_words(1'b1, 0, 11972, 0));

    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "commit at exactly 38,880 words");
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "commit at the limit accepted");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 2, 1'b1, tenant_words(1'b1, 0, 11972, 0),
                 "active tenant 2 at the limit");
    wait_copy_done(port);

    // One more minimum-rate word makes 38,881
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 2, tenant_words(1'b1, 0, 11973, 0));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "one word over the frame rejected");
    command(hdr("CCD_OP_DISCARD"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "discard of the extra word");
    wait_copy_done(port);

    // One more assured word and ONU 8 moved to profile 2: 38,881 + 50 words
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 2, guaranteed_tcont(16, 5001, 8, 1'b1));
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 8, one_word(2));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "oversubscribing commit taken");
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "COMMIT_REJECTED raised");
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b0, "no COMMIT_DONE for a rejection");
    reg_read(ccd_header_port_reg(2, port), word);
    check_value(word, hdr("CCD_PORT_FLAGS_LAST_REJECTED"), "PORT_FLAGS after rejection");
    reg_read(hdr("CCD_REG_STATUS"), word);
    check(!word[hdr("CCD_STATUS_COMMIT_PENDING_SHIFT")+port], "shadow open after rejection");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 2, 1'b1, guaranteed_tcont(16, 5000, 8, 1'b1),
                 "old generation intact");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 8, 1'b1, one_word(0), "old ONU intact");
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 2, 1'b0, guaranteed_tcont(16, 5001, 8, 1'b1),
                 "shadow keeps its edits");

    // Discard returns the shadow and its sums to the active generation
    command(hdr("CCD_OP_DISCARD"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "discard");
    reg_read(hdr("CCD_REG_STATUS"), word);
    if (word[hdr("CCD_STATUS_COPY_BUSY_SHIFT")+port]) begin
      expect_status(hdr("CCD_TABLE_STATS_SNAPSHOT"), port, 17, 1'b1, '0, hdr("CCD_RESULT_BUSY"),
                    "write to snapshot row 17 during the discard copy");
    end else begin
      check(0, "discard copy should still run right after the command");
    end
    wait_copy_done(port);
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 2, 1'b0, guaranteed_tcont(16, 5000, 8, 1'b1),
                 "discarded T-CONT");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 8, 1'b0, one_word(0), "discarded ONU");
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "sums restored by the discard");
    wait_copy_done(port);

    // The same total reached through a placement overlap is rejected
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 2, tenant_words(1'b1, 0, 0, 0));
    // [1,950, 2,200) against [1,000 - 50, 1,100) and a new [1,049, 1,150)
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 3, placement_words(1099, 51, 5, 1'b1, 1'b0, 0, 0
                 ));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "overlapping placements rejected");
    // Start 1,150 leaves [1,100, 1,201), which touches but does not overlap
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 3, placement_words(1150, 51, 5, 1'b1, 1'b0, 0, 0
                 ));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "adjacent placements accepted");
    wait_copy_done(port);
    // A placement ending past word 38,879 is rejected
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 4, placement_words(38800, 81, 5, 1'b1, 1'b0, 0, 0
                 ));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "placement past the frame rejected");
    ind_write_ok(hdr("CCD_TABLE_PLACEMENT"), port, 4, placement_words(38800, 80, 5, 1'b1, 1'b0, 0, 0
                 ));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "placement up to the frame end accepted");
    wait_copy_done(port);

    wait_cycles(300);
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 16, 1'b0, data, result);
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_ACCEPTED_SHIFT"), 4, "accepted commits counted");
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_REJECTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_REJECTED_SHIFT"), 4, "rejected commits counted");

    // The last snapshot leaves out its own commit and build, but not the
    // rejection counted at an earlier sync
    ind_read(hdr("CCD_TABLE_STATS_SNAPSHOT"), port, 16, 1'b0, data, result);
    check_value(data[0], builds[port] - 1, "snapshot frames after the last acceptance");
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_ACCEPTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_ACCEPTED_SHIFT"), 3, "snapshot accepted commits");
    check_value((data[3] & hdr("CCD_STATS_PORT_D3_COMMITS_REJECTED_MASK")) >> hdr(
                "CCD_STATS_PORT_D3_COMMITS_REJECTED_SHIFT"), 4, "snapshot rejected commits");
  endtask

  // Record budget: GN + poll_budget + 2 * RN + 2 <= 256
  task automatic test_records(input int port);
    int result;
    ind_write_ok(hdr("CCD_TABLE_PORT"), port, 0, port_words(64, 1024, 16, 64));
    // 190 + 64 + 2 = 256 records, 190 * 16 + 64 * 16 = 4,064 words
    for (int index = 0; index < 190; index++) begin
      ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 100 + index, guaranteed_tcont(16, 0, 0, 1'b1));
    end
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "256 records accepted");
    wait_copy_done(port);
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 900, guaranteed_tcont(0, 1, 0, 1'b1));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "257 records rejected");
    // Disabling one guaranteed T-CONT brings it back to 256
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 100, guaranteed_tcont(16, 0, 0, 1'b0));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "back to 256 records");
    wait_copy_done(port);
  endtask

  // Only ONU table writes change an ONU's profile, and OW follows it
  task automatic test_onu_profile_kept(input int port);
    int result;

    // Profile 1 overhead 100 is HMAX, profile 2 overhead 40. ONU 9 on profile 1.
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 1, one_word(100));
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 2, one_word(40));
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 9, one_word(1));
    // T-CONT 9 of ONU 9: fixed 18, so DATA0 bits 1:0 are 2. GW 18, GN 1.
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 9, guaranteed_tcont(18, 0, 9, 1'b1));
    // OW 100, PW 4 * (16 + 100) = 464. Total 18 + 100 + 464 = 582 before MW.
    // MW 38,299 makes 38,881, one word over the frame.
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 0, tenant_words(1'b1, 0, 38299, 0));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "commit with ONU 9 on profile 1 taken");
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), 1'b1, "OW of profile 1 one word over");
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b0, "no COMMIT_DONE one word over");

    // MW 38,298 makes exactly 38,880
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 0, tenant_words(1'b1, 0, 38298, 0));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), "commit at the limit taken");
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "OW of profile 1 at the limit accepted");
    wait_copy_done(port);
    expect_entry(hdr("CCD_TABLE_ONU"), port, 9, 1'b1, one_word(1), "ONU 9 active profile");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 9, 1'b0, one_word(1), "ONU 9 shadow profile");

    // Reads leave a shadow ONU profile as written
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 10, one_word(3));
    expect_entry(hdr("CCD_TABLE_TCONT"), port, 10, 1'b0, '0, "T-CONT 10 shadow");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 10, 1'b0, one_word(3), "ONU 10 shadow, first read");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 10, 1'b0, one_word(3), "ONU 10 shadow, second read");
    expect_entry(hdr("CCD_TABLE_ONU"), port, 10, 1'b1, '0, "ONU 10 active");
  endtask

  // ---------------------------------------------------------------------------
  // Admission sums of the frame words, computed apart from the design
  // ---------------------------------------------------------------------------

  localparam int FrameWords = 38_880;
  localparam int SmallTconts = 4;
  localparam int SmallOnus = 4;

  // A few T-CONTs on a few ONUs, no placements
  typedef struct {
    int fixed[SmallTconts];
    int assured[SmallTconts];
    int onu[SmallTconts];
    bit enable[SmallTconts];
    int onu_profile[SmallOnus];
    int overhead[4];
    int poll_budget;
    int min_rate;
  } small_config_t;

  function automatic int effective_assured(int assured);
    if (assured == 0) return 0;
    return (assured > 16) ? assured : 16;
  endfunction

  // GW + OW + PW + MW
  function automatic int frame_words_used(small_config_t setup);
    int gw;
    int ow;
    int hmax;
    bit holds_guaranteed[SmallOnus];
    gw = 0;
    ow = 0;
    hmax = 0;
    foreach (holds_guaranteed[onu]) holds_guaranteed[onu] = 1'b0;
    for (int tcont = 0; tcont < SmallTconts; tcont++) begin
      if (!setup.enable[tcont]) continue;
      gw += setup.fixed[tcont] + effective_assured(setup.assured[tcont]);
      if (setup.fixed[tcont] > 0 || setup.assured[tcont] > 0)
        holds_guaranteed[setup.onu[tcont]] = 1'b1;
    end
    for (int onu = 0; onu < SmallOnus; onu++) begin
      if (holds_guaranteed[onu]) ow += setup.overhead[setup.onu_profile[onu]];
    end
    foreach (setup.overhead[profile]) begin
      if (setup.overhead[profile] > hmax) hmax = setup.overhead[profile];
    end
    return gw + ow + setup.poll_budget * (16 + hmax) + setup.min_rate;
  endfunction

  // The ONUs of the small configuration sit at ONU 20 onwards and its
  // T-CONTs at T-CONT 30 onwards
  task automatic write_small_tcont(input int port, input small_config_t setup, input int tcont);
    ind_write_ok(hdr("CCD_TABLE_TCONT"), port, 30 + tcont, guaranteed_tcont(
                 setup.fixed[tcont], setup.assured[tcont], 20 + setup.onu[tcont],
                 setup.enable[tcont]));
  endtask

  // Commit with tenant 0 taking the frame words left plus extra, and check
  // acceptance against the independent sum
  task automatic commit_small(input int port, input small_config_t setup, input int extra,
                              input string what);
    int result;
    bit accept;
    setup.min_rate = 0;
    setup.min_rate = FrameWords - frame_words_used(setup) + extra;
    accept = frame_words_used(setup) <= FrameWords;
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 0, tenant_words(1'b1, 0, setup.min_rate, 0));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), port, result);
    check(result == int'(hdr("CCD_RESULT_OK")), {what, ": commit taken"});
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), accept, {what, ": COMMIT_DONE"});
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_REJECTED"), !accept, {what, ": COMMIT_REJECTED"});
    if (accept) wait_copy_done(port);
  endtask

  // OW counts an ONU only while it holds a guaranteed T-CONT, so moving or
  // disabling its last one takes the ONU's overhead out of the sum
  task automatic test_onu_guaranteed_count(input int port);
    small_config_t setup;

    check(hdr("CCD_FRAME_WORDS") == FrameWords, "header frame words");
    setup.poll_budget = 4;
    setup.overhead = '{0, 200, 120, 0};
    setup.onu_profile = '{1, 0, 2, 0};
    setup.fixed = '{16, 0, 0, 0};
    setup.assured = '{0, 10, 0, 0};
    setup.onu = '{0, 0, 0, 0};
    setup.enable = '{1'b1, 1'b1, 1'b0, 1'b0};
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 1, one_word(setup.overhead[1]));
    ind_write_ok(hdr("CCD_TABLE_PROFILE"), port, 2, one_word(setup.overhead[2]));
    for (int onu = 0; onu < SmallOnus; onu++) begin
      ind_write_ok(hdr("CCD_TABLE_ONU"), port, 20 + onu, one_word(setup.onu_profile[onu]));
    end

    // Two guaranteed T-CONTs on ONU 0 of profile 1: 32 + 200 + 4 * 216 = 1,096
    write_small_tcont(port, setup, 0);
    write_small_tcont(port, setup, 1);
    check(frame_words_used(setup) == 1_096, "independent sum of two T-CONTs on one ONU");
    commit_small(port, setup, 0, "two T-CONTs on one ONU at the limit");

    // One moves to ONU 1 of profile 0, so ONU 0 keeps its overhead
    setup.onu[0] = 1;
    write_small_tcont(port, setup, 0);
    commit_small(port, setup, 1, "one T-CONT moved, one word over");
    commit_small(port, setup, 0, "one T-CONT moved, at the limit");

    // The last one of ONU 0 is disabled: 16 + 0 + 864 = 880
    setup.enable[1] = 1'b0;
    write_small_tcont(port, setup, 1);
    check(frame_words_used(setup) == 880, "independent sum after ONU 0 emptied");
    commit_small(port, setup, 1, "ONU 0 emptied, one word over");
    commit_small(port, setup, 0, "ONU 0 emptied, at the limit");

    // ONU 0 moves to profile 2 while empty, then takes its T-CONT back:
    // 32 + 120 + 864 = 1,016
    setup.onu_profile[0] = 2;
    ind_write_ok(hdr("CCD_TABLE_ONU"), port, 20, one_word(setup.onu_profile[0]));
    setup.enable[1] = 1'b1;
    write_small_tcont(port, setup, 1);
    check(frame_words_used(setup) == 1_016, "independent sum after ONU 0 refilled");
    commit_small(port, setup, 1, "ONU 0 refilled on profile 2, one word over");
    commit_small(port, setup, 0, "ONU 0 refilled on profile 2, at the limit");
  endtask

  // A commit written in the cycle of its port's sync flips at that sync
  task automatic test_commit_with_sync(input int port);
    int result;
    int previous;
    logic [31:0] word;
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 9, tenant_words(1'b1, 1, 7, 7));
    clear_irq();
    previous = boundaries[port];
    sync_with_write = '0;
    sync_with_write[port] = 1'b1;
    reg_write(hdr("CCD_REG_CMD"), ccd_header_cmd_word(hdr("CCD_OP_COMMIT"), port));
    builds[port]++;
    wait_boundary(port, previous);
    reg_read(hdr("CCD_REG_CMD_RESULT"), word);
    check_value(word, hdr("CCD_RESULT_OK"), "commit in the sync cycle");
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "commit in the sync cycle flips now");
    expect_entry(hdr("CCD_TABLE_TENANT"), port, 9, 1'b1, tenant_words(1'b1, 1, 7, 7),
                 "active after a commit in the sync cycle");
    wait_copy_done(port);

    // One cycle after the sync the commit waits for the next one
    ind_write_ok(hdr("CCD_TABLE_TENANT"), port, 9, tenant_words(1'b1, 1, 8, 8));
    clear_irq();
    previous = boundaries[port];
    @(negedge clk);
    frame_sync[port] = 1'b1;
    @(negedge clk);
    frame_sync = '0;
    builds[port]++;
    command(hdr("CCD_OP_COMMIT"), port, result);
    wait_boundary(port, previous);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b0, "commit after the sync waits");
    reg_read(hdr("CCD_REG_STATUS"), word);
    check(word[hdr("CCD_STATUS_COMMIT_PENDING_SHIFT")+port], "still pending");
    sync_port(port);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "flipped at the following sync");
    wait_copy_done(port);
  endtask

  // Counters of several sources, some in the same cycle
  task automatic test_stats(input int port);
    words_t data;
    int     result;
    @(negedge clk);
    for (int record = 0; record < 10; record++) begin
      map_sts_grant_valid = 1'b1;
      map_sts_grant_port = PORT_W'(port);
      map_sts_grant_tenant = 5;
      map_sts_grant_words = (record == 9) ? 16'hFFFF : 16'd100;
      ing_evt_dropped = (record < 3);
      ing_evt_dropped_port = PORT_W'(port);
      plc_evt_dropped = (record < 3);
      plc_evt_dropped_port = PORT_W'(port);
      plc_evt_late = (record == 4);
      plc_evt_late_port = PORT_W'(port);
      ing_evt_stale = (record == 5);
      ing_evt_stale_port = PORT_W'(port);
      seq_evt_overrun = (record == 6);
      seq_evt_overrun_port = PORT_W'(port);
      plc_evt_quiet_placed = (record == 7);
      plc_evt_quiet_placed_port = PORT_W'(port);
      plc_evt_quiet_deferred = (record == 7);
      plc_evt_quiet_deferred_port = PORT_W'((port + 5) % PORTS);
      if (record == 7) plc_reg_quiet_deferred[(port+5)%PORTS] = 1'b1;
      // Beat: port, tenant, surplus words, unmet words, starved
      tns_sts_stat_valid = (record < 2);
      tns_sts_stat = {
        PORT_W'(port),
        TENANT_W'((record == 0) ? 5 : 6),
        STAT_W'((record == 0) ? 300 : 0),
        STAT_W'((record == 0) ? 50 : 70),
        record == 1
      };
      map_reg_build_valid = (record == 8);
      map_reg_build_port = PORT_W'(port);
      map_reg_build_cycles = 32'd12345;
      @(negedge clk);
    end
    idle_events();
    wait_cycles(400);

    // 9 * 100 + 65,535 = 66,435 words
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 5, 1'b0, data, result);
    check_value(data[hdr("CCD_STATS_TENANT_D0_GRANTED")], 66435, "granted_words");
    check_value(data[hdr("CCD_STATS_TENANT_D1_SURPLUS")], 300, "surplus_words");
    check_value(data[hdr("CCD_STATS_TENANT_D2_UNMET")], 50, "unmet_words");
    check_value(data[hdr("CCD_STATS_TENANT_D3_STARVED")], 0, "starved_frames of tenant 5");
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 6, 1'b0, data, result);
    check_value(data[2], 70, "unmet_words of tenant 6");
    check_value(data[3], 1, "starved_frames of tenant 6");
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), port, 16, 1'b0, data, result);
    // Three cycles with a drop from each of the two sources
    check_value(data[2], 32'h0001_0006, "dropped and stale");
    check_value(data[1], 32'h0001_0001, "overruns and late hints");
    check_value(data[3] & 32'hFFFF_0000, 32'h0100_0000, "quiet windows");
    expect_irq_bits(hdr("CCD_IRQ_DROPPED") | hdr("CCD_IRQ_STALE") | hdr("CCD_IRQ_LATE_HINT") | hdr(
                    "CCD_IRQ_OVERRUN") | hdr("CCD_IRQ_QUIET_PLACED") | hdr("CCD_IRQ_QUIET_DEFERRED"
                    ), 1'b1, "event causes");
    clear_irq();
    reg_read(hdr("CCD_REG_IRQ_STATUS"), data[0]);
    check_value(data[0], 0, "IRQ_STATUS cleared");
    reg_read(ccd_header_port_reg(1, port), data[0]);
    check_value(data[0], 12345, "PORT_BUILD");
    reg_read(ccd_header_port_reg(2, (port + 5) % PORTS), data[0]);
    check_value(data[0], hdr("CCD_PORT_FLAGS_QUIET_DEFERRED"), "QUIET_DEFERRED of next port");
    plc_reg_quiet_deferred = '0;

    // OVERRUN follows the sequencer's flag of the port
    seq_reg_overrun[port] = 1'b1;
    reg_read(ccd_header_port_reg(2, port), data[0]);
    check_value(data[0] & hdr("CCD_PORT_FLAGS_OVERRUN"), hdr("CCD_PORT_FLAGS_OVERRUN"),
                "OVERRUN while the sequencer holds it");
    seq_reg_overrun = '0;
    reg_read(ccd_header_port_reg(2, port), data[0]);
    check_value(data[0] & hdr("CCD_PORT_FLAGS_OVERRUN"), 0, "OVERRUN cleared with the sequencer");

    // BUDGET_SHORT follows the tenant scheduler's flag of the port only
    tns_reg_budget_short[port] = 1'b1;
    reg_read(ccd_header_port_reg(2, port), data[0]);
    check_value(data[0] & hdr("CCD_PORT_FLAGS_BUDGET_SHORT"), hdr("CCD_PORT_FLAGS_BUDGET_SHORT"),
                "BUDGET_SHORT of the port");
    reg_read(ccd_header_port_reg(2, (port + 1) % PORTS), data[0]);
    check_value(data[0] & hdr("CCD_PORT_FLAGS_BUDGET_SHORT"), 0, "BUDGET_SHORT of another port");
    tns_reg_budget_short = '0;
    reg_read(ccd_header_port_reg(2, port), data[0]);
    check_value(data[0] & hdr("CCD_PORT_FLAGS_BUDGET_SHORT"), 0, "BUDGET_SHORT cleared");
    reg_read(ccd_header_port_reg(0, port), data[0]);
    check_value(data[0], 32'(seq_all_frame[port]), "PORT_FRAME");
  endtask

  // PORT_CUT: reset value, writes from the sequencer, bus writes ignored
  function automatic logic [31:0] cut_word(input int phase, input bit decided, input int visits,
                                           input int takes, input int dispatches);
    return ((phase << hdr("CCD_PORT_CUT_PHASE_SHIFT")) & hdr("CCD_PORT_CUT_PHASE_MASK")) |
        (decided ? hdr("CCD_PORT_CUT_DECIDED") : 0) |
        ((visits << hdr("CCD_PORT_CUT_VISITS_SHIFT")) & hdr("CCD_PORT_CUT_VISITS_MASK")) |
        ((takes << hdr("CCD_PORT_CUT_TAKES_SHIFT")) & hdr("CCD_PORT_CUT_TAKES_MASK")) |
        ((dispatches << hdr("CCD_PORT_CUT_DISPATCHES_SHIFT")) &
         hdr("CCD_PORT_CUT_DISPATCHES_MASK"));
  endfunction

  task automatic cut_write(input int port, input int phase, input bit decided, input int visits,
                           input int takes, input int dispatches);
    @(negedge clk);
    seq_reg_cut[port].phase      = phase_e'(phase);
    seq_reg_cut[port].decided    = decided;
    seq_reg_cut[port].visits     = CUT_VISITS_W'(visits);
    seq_reg_cut[port].takes      = CUT_TAKES_W'(takes);
    seq_reg_cut[port].dispatches = CUT_DISPATCHES_W'(dispatches);
    seq_reg_cut_write[port]      = 1'b1;
    @(negedge clk);
    seq_reg_cut_write[port] = 1'b0;
  endtask

  task automatic expect_cuts(input logic [PORTS-1:0][31:0] expected, input string what);
    logic [31:0] data;
    for (int port = 0; port < PORTS; port++) begin
      reg_read(ccd_header_port_reg(3, port), data);
      check_value(data, expected[port], $sformatf("%s, PORT_CUT(%0d)", what, port));
    end
  endtask

  task automatic test_port_cut(input int port);
    logic [PORTS-1:0][31:0] expected;
    logic [          31:0] data;
    logic [           1:0] response;
    int                    other;

    check_value(ccd_header_port_reg(3, 2), 32'h12C, "PORT_CUT(2) address");
    expected = '0;
    expect_cuts(expected, "after reset");

    // A surplus cut with every field at a value of its own
    cut_write(port, hdr("CCD_PORT_CUT_PHASE_SURPLUS"), 1'b1, 1024, 16, 2430);
    expected[port] = cut_word(hdr("CCD_PORT_CUT_PHASE_SURPLUS"), 1'b1, 1024, 16, 2430);
    check_value(expected[port], 32'h97E8_400C, "PORT_CUT word of a surplus cut");
    expect_cuts(expected, "after a surplus cut");

    // The sequencer's bus moving without a write changes nothing
    @(negedge clk);
    seq_reg_cut[port] = '1;
    wait_cycles(4);
    expect_cuts(expected, "sequencer bus moved without a write");

    // Bus writes complete and are ignored
    axi_write(ccd_header_port_reg(3, port), 32'hFFFF_FFFF, 4'hF, response);
    check(response == 2'b00, "write to PORT_CUT is OKAY");
    axi_write(ccd_header_port_reg(3, port), 32'h0, 4'hF, response);
    expect_cuts(expected, "after bus writes");

    // A later cut replaces it, and other ports keep their own
    other = (port + 3) % PORTS;
    cut_write(other, hdr("CCD_PORT_CUT_PHASE_PASS"), 1'b1, 517, 0, 0);
    expected[other] = cut_word(hdr("CCD_PORT_CUT_PHASE_PASS"), 1'b1, 517, 0, 0);
    cut_write(port, hdr("CCD_PORT_CUT_PHASE_BOUNDARY"), 1'b0, 0, 0, 0);
    expected[port] = cut_word(hdr("CCD_PORT_CUT_PHASE_BOUNDARY"), 1'b0, 0, 0, 0);
    check_value(expected[port], 32'h1, "PORT_CUT word of a boundary cut");
    expect_cuts(expected, "after two more cuts");
    cut_write(port, hdr("CCD_PORT_CUT_PHASE_PACKING"), 1'b1, 1024, 3, 1);
    expected[port] = cut_word(hdr("CCD_PORT_CUT_PHASE_PACKING"), 1'b1, 1024, 3, 1);
    reg_read(ccd_header_port_reg(3, port), data);
    check_value(data, expected[port], "PORT_CUT of a packing cut");
    check_value(32'(data[2:0]), 5, "PHASE field of a packing cut");
    check_value(32'(data[31:20]), 1, "DISPATCHES field of a packing cut");
  endtask

  // Reset in the middle of an indirect access and event traffic
  task automatic test_reset_in_traffic();
    words_t data;
    int     result;
    int     release_cycle;
    fork
      begin
        ind_write_ok(hdr("CCD_TABLE_TCONT"), 2, 10, guaranteed_tcont(64, 0, 1, 1'b1));
      end
      begin
        wait_cycles(25);
      end
    join_any
    disable fork;
    map_sts_grant_valid = 1'b1;
    map_sts_grant_port  = 2;
    map_sts_grant_words = 50;
    @(negedge clk);
    rst_n = 1'b0;
    idle_bus();
    idle_events();
    @(negedge clk);
    check(
        !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
          !s_axil_rvalid && !irq,
        "bus quiet in a reset during traffic");
    reset_and_first_read("reset in traffic");
    release_cycle = cycle;
    wait_init(release_cycle);
    expect_entry(hdr("CCD_TABLE_TCONT"), 2, 10, 1'b1, '0, "active cleared by reset");
    expect_entry(hdr("CCD_TABLE_TCONT"), 2, 10, 1'b0, '0, "shadow cleared by reset");
    expect_entry(hdr("CCD_TABLE_TENANT"), 2, 3, 1'b1, '0, "tenant cleared by reset");
    expect_entry(hdr("CCD_TABLE_PORT"), 3, 0, 1'b1, port_words(64, 1024, 16, 4),
                 "port parameters back to reset values");
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), 2, 16, 1'b0, data, result);
    check(data == '0, "statistics cleared by reset");
    ind_read(hdr("CCD_TABLE_STATS_LIVE"), 1, 5, 1'b0, data, result);
    check(data == '0, "tenant statistics cleared by reset");
    reg_read(hdr("CCD_REG_IRQ_STATUS"), data[0]);
    check_value(data[0], hdr("CCD_IRQ_INIT_DONE"), "only INIT_DONE after reset");
    expect_cuts('0, "reset in traffic");
    reg_read(hdr("CCD_REG_STATUS"), data[0]);
    check_value(data[0], hdr("CCD_STATUS_INIT_DONE"), "STATUS after reset");
    // The block works again: a commit on port 2
    ind_write_ok(hdr("CCD_TABLE_TENANT"), 2, 0, tenant_words(1'b1, 0, 10, 10));
    clear_irq();
    command(hdr("CCD_OP_COMMIT"), 2, result);
    sync_port(2);
    expect_irq_bits(hdr("CCD_IRQ_COMMIT_DONE"), 1'b1, "commit after reset");
  endtask

  initial begin
    int unsigned        seed;
    int                 release_cycle;
    logic        [31:0] word;
    int                 status;
    words_t             unused;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    frame_sync = '0;
    sync_with_write = '0;
    idle_bus();
    idle_events();
    repeat (2) @(negedge clk);

    reset_and_first_read("power-on");
    release_cycle = cycle;

    // Indirect accesses and commands are BUSY until the sweep ends
    ind_read(hdr("CCD_TABLE_TCONT"), 0, 0, 1'b0, unused, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "indirect read during initialization");
    ind_write(hdr("CCD_TABLE_TENANT"), 1, 0, '0, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "indirect write during initialization");
    ind_read(6, 0, 0, 1'b0, unused, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "read of table 6 during initialization");
    ind_write(hdr("CCD_TABLE_STATS_LIVE"), 0, 0, '0, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "write to live statistics during initialization");
    ind_read(hdr("CCD_TABLE_ONU"), 0, 256, 1'b0, unused, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "read of ONU 256 during initialization");
    command(0, 0, status);
    check(status == int'(hdr("CCD_RESULT_BAD_VALUE")), "CMD operation 0 during initialization");
    command(hdr("CCD_OP_COMMIT"), 0, status);
    check(status == int'(hdr("CCD_RESULT_BUSY")), "commit during initialization");
    reg_read(hdr("CCD_REG_STATUS"), word);
    check((word & hdr("CCD_STATUS_INIT_DONE")) == 0, "INIT_DONE clear during the sweep");
    expect_irq_bits(hdr("CCD_IRQ_REFUSED"), 1'b1, "REFUSED during initialization");
    sync_port(0);
    check(seq_all_frame[0] == 1, "sync during initialization counts the frame");
    wait_init(release_cycle);
    clear_irq();

    test_registers();
    test_port_cut(4);
    test_irq_line();
    test_tables(5);
    test_codes(6);
    test_commit(2);
    test_pass_read(2);
    test_admission(3);
    test_records(4);
    test_onu_profile_kept(0);
    test_commit_with_sync(7);
    test_stats(1);
    test_reset_in_traffic();
    test_onu_guaranteed_count(5);

    if (errors == 0 && checks > 300) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("ERROR: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
