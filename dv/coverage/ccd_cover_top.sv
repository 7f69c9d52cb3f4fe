// ============================================================================
// ccd_cover_top.sv  Cover points seen from the block's ports
// ============================================================================

module ccd_cover_top
  import ccd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 sync_rst_n,
    input logic        [   PORTS-1:0]           frame_sync,
    input logic                                 seq_all_init_done,
    input logic        [   PORTS-1:0][FRAME_W-1:0] seq_all_frame,
    input phase_e      [   PORTS-1:0]           seq_all_phase,
    input logic                                 seq_evt_overrun,
    input logic                                 s_axis_report_tvalid,
    input logic                                 s_axis_report_tready,
    input logic        [        63:0]           s_axis_report_tdata,
    input logic        [  PORT_W-1:0]           s_axis_report_tid,
    input logic                                 s_axis_hint_tvalid,
    input logic                                 s_axis_hint_tready,
    input logic        [        63:0]           s_axis_hint_tdata,
    input logic        [  PORT_W-1:0]           s_axis_hint_tid,
    input logic                                 m_axis_grant_tvalid,
    input logic                                 m_axis_grant_tready,
    input logic        [  PORT_W-1:0]           m_axis_grant_tid,
    input logic                                 m_axis_grant_tlast,
    input logic                                 s_axil_awvalid,
    input logic                                 s_axil_awready,
    input logic        [        11:0]           s_axil_awaddr,
    input logic        [        31:0]           s_axil_wdata,
    input logic                                 s_axil_bvalid,
    input logic                                 s_axil_bready,
    input logic        [         1:0]           s_axil_bresp,
    input logic                                 s_axil_arvalid,
    input logic                                 s_axil_arready,
    input logic                                 s_axil_rvalid,
    input logic                                 s_axil_rready,
    input logic        [         1:0]           s_axil_rresp,
    input logic                                 cfg_evt_commit_done,
    input logic                                 cfg_evt_commit_rejected,
    input logic        [   PORTS-1:0]           cfg_reg_commit_pending,
    input logic        [   PORTS-1:0]           cfg_reg_copy_busy,
    input logic                                 plc_evt_late,
    input logic                                 plc_evt_quiet_placed,
    input logic                                 plc_evt_quiet_deferred,
    input logic        [   PORTS-1:0]           plc_reg_quiet_pending,
    input logic                                 sla_ing_dem_req_valid,
    input logic        [  PORT_W-1:0]           sla_ing_dem_req_port,
    input logic        [ TCONT_W-1:0]           sla_ing_dem_req_tcont,
    input logic        [  PORT_W-1:0]           regs_ind_port,
    input result_e                              regs_ind_status,
    input result_e                              regs_cmd_result
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam longint MeetCycles = 16;
  localparam longint ResetWindow = 4;
  localparam int RecordKinds = 2;

  // ==========================================================================
  // Cycle count and reset edges
  // ==========================================================================

  longint cycle;
  longint release_cycle;
  logic   released;
  int     resets_cut;
  int     resets_cut_seen_q;
  phase_e [PORTS-1:0] phase_cut;

  initial begin
    cycle             = 0;
    release_cycle     = -1;
    released          = 1'b0;
    resets_cut        = 0;
    resets_cut_seen_q = 0;
  end

  always @(posedge clk) begin
    cycle             <= cycle + 1;
    resets_cut_seen_q <= resets_cut;
  end

  // The phases are read in the active region of the reset edge, ahead of the
  // flops that the reset clears. A reset counts only once an earlier one was
  // released, because the first one meets random state.
  always @(negedge rst_n) begin
    if (released) begin
      phase_cut = seq_all_phase;
      resets_cut++;
    end
  end

  always @(posedge rst_n) begin
    released = 1'b1;
    release_cycle = cycle;
  end

  logic after_reset_window;
  assign after_reset_window = rst_n && release_cycle >= 0 && cycle - release_cycle <= ResetWindow;

  function automatic logic reset_cut(phase_e phase);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < PORTS; p++) if (phase_cut[p] == phase) hit = 1'b1;
    return resets_cut != resets_cut_seen_q && hit;
  endfunction

  // ==========================================================================
  // Register writes and their results
  // ==========================================================================

  typedef enum logic [1:0] {
    WRITE_OTHER,
    WRITE_CMD,
    WRITE_IND_CMD
  } write_kind_e;

  logic        write_accept;
  write_kind_e write_kind_q;
  logic [31:0] write_data_q;
  logic [PORT_W-1:0] write_port_q;
  logic        write_init_q;
  logic        write_port_closed_q;
  logic        write_quiet_pending_q;
  longint      last_response_cycle;
  write_kind_e last_response_kind;
  logic [PORT_W-1:0] last_response_port;
  logic        back_to_back;
  logic        response;
  logic        response_ind;
  logic        response_cmd;
  result_e     response_code;

  assign write_accept = s_axil_awvalid && s_axil_awready;

  initial begin
    last_response_cycle = -1;
    last_response_kind  = WRITE_OTHER;
  end

  always @(posedge clk) begin
    if (write_accept) begin
      write_kind_q <= (s_axil_awaddr == REG_CMD) ? WRITE_CMD :
          (s_axil_awaddr == REG_IND_CMD) ? WRITE_IND_CMD : WRITE_OTHER;
      write_data_q <= s_axil_wdata;
      write_port_q <= (s_axil_awaddr == REG_CMD) ? s_axil_wdata[2:0] : regs_ind_port;
      write_init_q <= seq_all_init_done;
      write_port_closed_q <= cfg_reg_commit_pending[(s_axil_awaddr == REG_CMD) ?
          s_axil_wdata[2:0] : regs_ind_port] || cfg_reg_copy_busy[(s_axil_awaddr == REG_CMD) ?
          s_axil_wdata[2:0] : regs_ind_port];
      write_quiet_pending_q <= plc_reg_quiet_pending[s_axil_wdata[2:0]];
      back_to_back <= last_response_cycle >= 0 && cycle - last_response_cycle <= MeetCycles * 4 &&
          last_response_kind != WRITE_OTHER &&
          last_response_kind != ((s_axil_awaddr == REG_CMD) ? WRITE_CMD : WRITE_IND_CMD) &&
          (s_axil_awaddr == REG_CMD || s_axil_awaddr == REG_IND_CMD) &&
          last_response_port == ((s_axil_awaddr == REG_CMD) ? s_axil_wdata[2:0] : regs_ind_port);
    end
    if (response && write_kind_q != WRITE_OTHER) begin
      last_response_cycle <= cycle;
      last_response_kind  <= write_kind_q;
      last_response_port  <= write_port_q;
    end
  end

  assign response = rst_n && s_axil_bvalid && s_axil_bready;
  assign response_ind = response && write_kind_q == WRITE_IND_CMD;
  assign response_cmd = response && write_kind_q == WRITE_CMD;
  assign response_code = response_ind ? regs_ind_status : regs_cmd_result;

  cover_result_ok: cover property (@(posedge clk)
      (response_ind || response_cmd) && response_code == RESULT_OK);
  cover_result_busy: cover property (@(posedge clk)
      (response_ind || response_cmd) && response_code == RESULT_BUSY);
  cover_result_bad_table: cover property (@(posedge clk)
      (response_ind || response_cmd) && response_code == RESULT_BAD_TABLE);
  cover_result_bad_index: cover property (@(posedge clk)
      (response_ind || response_cmd) && response_code == RESULT_BAD_INDEX);
  cover_result_bad_value: cover property (@(posedge clk)
      (response_ind || response_cmd) && response_code == RESULT_BAD_VALUE);
  cover_result_slverr: cover property (@(posedge clk)
      rst_n && ((s_axil_bvalid && s_axil_bready && s_axil_bresp == RespSlverr) ||
                (s_axil_rvalid && s_axil_rready && s_axil_rresp == RespSlverr)));

  // ==========================================================================
  // Commits
  // ==========================================================================

  cover_commit_accepted: cover property (@(posedge clk) rst_n && cfg_evt_commit_done);
  cover_commit_rejected: cover property (@(posedge clk) rst_n && cfg_evt_commit_rejected);
  cover_commit_discarded: cover property (@(posedge clk)
      response_cmd && write_data_q[5:4] == CMD_DISCARD && regs_cmd_result == RESULT_OK);

  // ==========================================================================
  // Requests that meet
  // ==========================================================================

  logic report_transfer;
  logic hint_transfer;
  logic grant_transfer;
  logic [3:0] report_kind;
  logic [11:0] report_tcont;
  logic [FRAME_W-1:0] hint_frame;

  assign report_transfer = rst_n && s_axis_report_tvalid && s_axis_report_tready;
  assign hint_transfer = rst_n && s_axis_hint_tvalid && s_axis_hint_tready;
  assign grant_transfer = rst_n && m_axis_grant_tvalid && m_axis_grant_tready;
  assign report_kind = s_axis_report_tdata[63:60];
  assign report_tcont = s_axis_report_tdata[43:32];
  assign hint_frame = s_axis_hint_tdata[59:44];

  // Commit write in the cycle of its port's sync
  cover_meet_commit_sync: cover property (@(posedge clk)
      rst_n && write_accept && s_axil_awaddr == REG_CMD && s_axil_wdata[5:4] == CMD_COMMIT &&
      frame_sync[s_axil_wdata[2:0]]);

  // Hint in the cycle of the sync that starts its build
  cover_meet_hint_sync: cover property (@(posedge clk)
      hint_transfer && frame_sync[s_axis_hint_tid] &&
      FRAME_W'(hint_frame - seq_all_frame[s_axis_hint_tid]) == FRAME_W'(2));

  // Report of a T-CONT within two port turns of the pass reading its demand
  longint             demand_cycle [PORTS];
  logic [TCONT_W-1:0] demand_tcont [PORTS];
  longint             report_cycle [PORTS];
  logic [TCONT_W-1:0] report_tcont_q [PORTS];
  logic               report_meets_pass;

  initial begin
    foreach (demand_cycle[p]) begin
      demand_cycle[p] = -1;
      report_cycle[p] = -1;
    end
  end

  always @(posedge clk) begin
    if (sla_ing_dem_req_valid) begin
      demand_cycle[sla_ing_dem_req_port] <= cycle;
      demand_tcont[sla_ing_dem_req_port] <= sla_ing_dem_req_tcont;
    end
    if (report_transfer && report_tcont < 12'(TCONTS)) begin
      report_cycle[s_axis_report_tid]   <= cycle;
      report_tcont_q[s_axis_report_tid] <= TCONT_W'(report_tcont);
    end
  end

  always_comb begin
    report_meets_pass = 1'b0;
    if (report_transfer && demand_cycle[s_axis_report_tid] >= 0 &&
        cycle - demand_cycle[s_axis_report_tid] <= MeetCycles &&
        demand_tcont[s_axis_report_tid] == TCONT_W'(report_tcont))
      report_meets_pass = 1'b1;
    if (rst_n && sla_ing_dem_req_valid && report_cycle[sla_ing_dem_req_port] >= 0 &&
        cycle - report_cycle[sla_ing_dem_req_port] <= MeetCycles &&
        report_tcont_q[sla_ing_dem_req_port] == sla_ing_dem_req_tcont)
      report_meets_pass = 1'b1;
  end

  cover_meet_report_pass: cover property (@(posedge clk) report_meets_pass);

  // Report in the cycle of its port's sync
  cover_meet_report_sync: cover property (@(posedge clk)
      report_transfer && frame_sync[s_axis_report_tid]);

  // Two records of one kind and T-CONT with one stamp
  logic [FRAME_W:0] stamp_seen [PORTS][RecordKinds][TCONTS];
  logic             report_repeat;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stamp_seen[p, k, i]) stamp_seen[p][k][i] <= '0;
    end else if (report_transfer && (report_kind == 4'd1 || report_kind == 4'd2) &&
                 report_tcont < 12'(TCONTS)) begin
      stamp_seen[s_axis_report_tid][report_kind-1][report_tcont[TCONT_W-1:0]] <=
          {1'b1, seq_all_frame[s_axis_report_tid]};
    end
  end

  assign report_repeat = report_transfer && (report_kind == 4'd1 || report_kind == 4'd2) &&
      report_tcont < 12'(TCONTS) &&
      stamp_seen[s_axis_report_tid][report_kind-1][report_tcont[TCONT_W-1:0]] ==
      {1'b1, seq_all_frame[s_axis_report_tid]};

  cover_meet_report_repeat: cover property (@(posedge clk) report_repeat);

  // Indirect write refused while a commit or copy holds its port
  cover_meet_write_commit: cover property (@(posedge clk)
      response_ind && write_data_q[1:0] == IND_WRITE && write_port_closed_q && write_init_q &&
      regs_ind_status == RESULT_BUSY);

  // CMD and IND_CMD writes of one port in turn, within 64 cycles
  cover_meet_cmd_ind_cmd: cover property (@(posedge clk) response && back_to_back);

  // Sync while the tables are swept
  cover_meet_sync_init: cover property (@(posedge clk)
      sync_rst_n && !seq_all_init_done && |frame_sync);

  // Register read right after reset
  cover_meet_read_reset: cover property (@(posedge clk)
      after_reset_window && s_axil_arvalid && s_axil_arready);

  // Indirect access during the sweep
  cover_meet_ind_init: cover property (@(posedge clk)
      response_ind && !write_init_q && regs_ind_status == RESULT_BUSY);

  // Stream record offered right after reset
  cover_meet_stream_reset: cover property (@(posedge clk)
      after_reset_window && (s_axis_report_tvalid || s_axis_hint_tvalid));

  // Quiet request while one is pending
  cover_meet_quiet_pending: cover property (@(posedge clk)
      response_cmd && write_data_q[5:4] == CMD_QUIET && write_quiet_pending_q &&
      regs_cmd_result == RESULT_BUSY);

  // Record of one port while another port's map is open
  logic [PORTS-1:0] map_open_q;

  always @(posedge clk) begin
    if (!rst_n) map_open_q <= '0;
    else if (grant_transfer) map_open_q[m_axis_grant_tid] <= !m_axis_grant_tlast;
  end

  cover_meet_ports_interleave: cover property (@(posedge clk)
      grant_transfer && |(map_open_q & ~(PORTS'(1) << m_axis_grant_tid)));

  // ==========================================================================
  // Hints, quiet windows, stream and build events
  // ==========================================================================

  cover_hint_late: cover property (@(posedge clk) rst_n && plc_evt_late);
  cover_quiet_placed: cover property (@(posedge clk) rst_n && plc_evt_quiet_placed);
  cover_quiet_deferred: cover property (@(posedge clk) rst_n && plc_evt_quiet_deferred);
  cover_grant_backpressure: cover property (@(posedge clk)
      rst_n && m_axis_grant_tvalid && !m_axis_grant_tready);
  cover_overrun: cover property (@(posedge clk) rst_n && seq_evt_overrun);

  // ==========================================================================
  // Reset in each build phase
  // ==========================================================================

  cover_reset_boundary: cover property (@(posedge clk) reset_cut(PHASE_BOUNDARY));
  cover_reset_pass: cover property (@(posedge clk) reset_cut(PHASE_PASS));
  cover_reset_capacity: cover property (@(posedge clk) reset_cut(PHASE_CAPACITY));
  cover_reset_surplus: cover property (@(posedge clk) reset_cut(PHASE_SURPLUS));
  cover_reset_packing: cover property (@(posedge clk) reset_cut(PHASE_PACKING));

endmodule
