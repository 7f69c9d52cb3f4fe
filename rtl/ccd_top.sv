// ============================================================================
// ccd_top.sv  Changchun-DBA top level
// ============================================================================

module ccd_top
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
#(
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1),
    localparam int Units            = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0] frame_sync,

    input  logic              s_axis_report_tvalid,
    output logic              s_axis_report_tready,
    input  logic [      63:0] s_axis_report_tdata,
    input  logic [PORT_W-1:0] s_axis_report_tid,

    input  logic              s_axis_hint_tvalid,
    output logic              s_axis_hint_tready,
    input  logic [      63:0] s_axis_hint_tdata,
    input  logic [PORT_W-1:0] s_axis_hint_tid,

    output logic               m_axis_grant_tvalid,
    input  logic               m_axis_grant_tready,
    output logic [       63:0] m_axis_grant_tdata,
    output logic [ PORT_W-1:0] m_axis_grant_tid,
    output logic [FRAME_W-1:0] m_axis_grant_tuser,
    output logic               m_axis_grant_tlast,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  // ==========================================================================
  // Unit numbering for the frame sequencer
  // ==========================================================================

  localparam int UnitCfg = 0;
  localparam int UnitIng = 1;
  localparam int UnitSla = 2;
  localparam int UnitTcs = 3;
  localparam int UnitCal = 4;
  localparam int UnitTns = 5;
  localparam int UnitPlc = 6;
  localparam int UnitPck = 7;
  localparam int UnitMap = 8;
  localparam int UnitSts = 9;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic sync_rst_n;

  ccd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  logic [PORT_W-1:0] seq_wheel_port;
  logic seq_all_init_done;
  logic [PORTS-1:0][FRAME_W-1:0] seq_all_frame;
  logic [PORTS-1:0][FRAME_W-1:0] seq_all_build;
  phase_e [PORTS-1:0] seq_all_phase;
  logic [PORTS-1:0] seq_all_phase_start;
  logic [PORTS-1:0] seq_all_phase_start_late;
  logic [PORTS-1:0] seq_reg_overrun;
  logic [PORTS-1:0] seq_reg_cut_write;
  cut_status_t [PORTS-1:0] seq_reg_cut;
  logic [PORTS-1:0] seq_all_abort;
  logic seq_evt_overrun;
  logic [PORT_W-1:0] seq_evt_overrun_port;
  logic seq_evt_build;
  logic [PORT_W-1:0] seq_evt_build_port;

  logic [Units-1:0] unit_seq_init_done;
  logic [Units-1:0][PORTS-1:0] unit_seq_done;
  logic [int'(PHASE_PACKING):int'(PHASE_BOUNDARY)][Units-1:0] top_seq_phase_members;

  logic cfg_seq_init_done;
  logic [PORTS-1:0] cfg_seq_done;
  logic [PORTS-1:0] cfg_seq_decided;
  logic ing_seq_init_done;
  logic [PORTS-1:0] ing_seq_done;
  logic sla_seq_init_done;
  logic [PORTS-1:0] sla_seq_done;
  logic [PORTS-1:0][CUT_VISITS_W-1:0] sla_seq_visits;
  logic [PORTS-1:0] sla_tns_pass_busy;
  logic tcs_seq_init_done;
  logic cal_seq_init_done;
  logic tns_seq_init_done;
  logic [PORTS-1:0] tns_seq_done;
  logic [PORTS-1:0] tns_reg_budget_short;
  tenant_cut_t [PORTS-1:0] tns_seq_cut;
  logic plc_seq_init_done;
  logic [PORTS-1:0] plc_seq_done;
  logic pck_seq_init_done;
  logic [PORTS-1:0] pck_seq_done;
  logic map_seq_init_done;
  logic sts_seq_init_done;

  always_comb begin
    unit_seq_init_done          = '0;
    unit_seq_init_done[UnitCfg] = cfg_seq_init_done;
    unit_seq_init_done[UnitIng] = ing_seq_init_done;
    unit_seq_init_done[UnitSla] = sla_seq_init_done;
    unit_seq_init_done[UnitTcs] = tcs_seq_init_done;
    unit_seq_init_done[UnitCal] = cal_seq_init_done;
    unit_seq_init_done[UnitTns] = tns_seq_init_done;
    unit_seq_init_done[UnitPlc] = plc_seq_init_done;
    unit_seq_init_done[UnitPck] = pck_seq_init_done;
    unit_seq_init_done[UnitMap] = map_seq_init_done;
    unit_seq_init_done[UnitSts] = sts_seq_init_done;

    unit_seq_done               = '0;
    unit_seq_done[UnitCfg]      = cfg_seq_done;
    unit_seq_done[UnitIng]      = ing_seq_done;
    unit_seq_done[UnitSla]      = sla_seq_done;
    unit_seq_done[UnitTns]      = tns_seq_done;
    unit_seq_done[UnitPlc]      = plc_seq_done;
    unit_seq_done[UnitPck]      = pck_seq_done;
  end

  // Units that take part in each phase
  always_comb begin
    top_seq_phase_members                                = '0;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitCfg] = 1'b1;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitIng] = 1'b1;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitTns] = 1'b1;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitPlc] = 1'b1;
    top_seq_phase_members[int'(PHASE_PASS)][UnitSla]     = 1'b1;
    top_seq_phase_members[int'(PHASE_CAPACITY)][UnitPlc] = 1'b1;
    top_seq_phase_members[int'(PHASE_SURPLUS)][UnitTns]  = 1'b1;
    top_seq_phase_members[int'(PHASE_PACKING)][UnitPck]  = 1'b1;
  end

  ccd_frame_seq #(
      .UNITS    (Units),
      .FLIP_UNIT(UnitCfg)
  ) u_frame_seq (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .frame_sync              (frame_sync),
      .unit_seq_init_done      (unit_seq_init_done),
      .unit_seq_done           (unit_seq_done),
      .top_seq_phase_members   (top_seq_phase_members),
      .cfg_seq_decided         (cfg_seq_decided),
      .sla_seq_visits          (sla_seq_visits),
      .tns_seq_cut             (tns_seq_cut),
      .seq_wheel_port          (seq_wheel_port),
      .seq_all_init_done       (seq_all_init_done),
      .seq_all_frame           (seq_all_frame),
      .seq_all_build           (seq_all_build),
      .seq_all_phase           (seq_all_phase),
      .seq_all_phase_start     (seq_all_phase_start),
      .seq_all_phase_start_late(seq_all_phase_start_late),
      .seq_all_abort           (seq_all_abort),
      .seq_evt_overrun         (seq_evt_overrun),
      .seq_evt_overrun_port    (seq_evt_overrun_port),
      .seq_evt_build           (seq_evt_build),
      .seq_evt_build_port      (seq_evt_build_port),
      .seq_reg_overrun         (seq_reg_overrun),
      .seq_reg_cut_write       (seq_reg_cut_write),
      .seq_reg_cut             (seq_reg_cut)
  );

  // ==========================================================================
  // Configuration bank
  // ==========================================================================

  logic                                           sla_cfg_tcont_req_valid;
  logic           [   PORT_W-1:0]                 sla_cfg_tcont_req_port;
  logic           [  TCONT_W-1:0]                 sla_cfg_tcont_req_index;
  logic                                           cfg_sla_tcont_rsp_valid;
  tcont_cfg_t                                     cfg_sla_tcont_rsp_entry;
  logic           [PROFILE_W-1:0]                 cfg_sla_tcont_rsp_profile;

  tenant_cfg_t    [    PORTS-1:0][   TENANTS-1:0] cfg_all_tenant;
  profile_cfg_t   [    PORTS-1:0][  PROFILES-1:0] cfg_all_profile;
  placement_cfg_t [    PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement;
  port_cfg_t      [    PORTS-1:0]                 cfg_all_port;
  logic           [    PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax;
  logic           [    PORTS-1:0]                 cfg_all_flip;

  logic                                           reg_cfg_ind_valid;
  ind_op_e                                        reg_cfg_ind_op;
  table_e                                         reg_cfg_ind_table;
  logic           [   PORT_W-1:0]                 reg_cfg_ind_port;
  logic           [  TCONT_W-1:0]                 reg_cfg_ind_index;
  logic                                           reg_cfg_ind_active;
  logic           [          3:0][          31:0] reg_cfg_ind_data;
  logic                                           cfg_reg_ind_done;
  result_e                                        cfg_reg_ind_result;
  logic           [          3:0][          31:0] cfg_reg_ind_data;
  logic                                           reg_cfg_cmd_valid;
  cmd_op_e                                        reg_cfg_cmd_op;
  logic           [   PORT_W-1:0]                 reg_cfg_cmd_port;
  logic           [  FRAME_W-1:0]                 reg_cfg_cmd_stamp;
  logic                                           cfg_reg_cmd_done;
  result_e                                        cfg_reg_cmd_result;
  logic           [    PORTS-1:0]                 cfg_reg_commit_pending;
  logic           [    PORTS-1:0]                 cfg_reg_copy_busy;
  logic                                           cfg_evt_commit_done;
  logic           [   PORT_W-1:0]                 cfg_evt_commit_done_port;
  logic                                           cfg_evt_commit_rejected;
  logic           [   PORT_W-1:0]                 cfg_evt_commit_rejected_port;

  logic                                           share_cfg_tcont_req_valid;
  logic           [   PORT_W-1:0]                 share_cfg_tcont_req_port;
  logic           [  TCONT_W-1:0]                 share_cfg_tcont_req_index;
  logic                                           cfg_share_tcont_rsp_valid;
  tcont_cfg_t                                     cfg_share_tcont_rsp_entry;
  logic           [PROFILE_W-1:0]                 cfg_share_tcont_rsp_profile;
  logic                                           plc_cfg_tcont_req_valid;
  logic           [   PORT_W-1:0]                 plc_cfg_tcont_req_port;
  logic           [  TCONT_W-1:0]                 plc_cfg_tcont_req_index;
  logic                                           cfg_plc_tcont_rsp_valid;
  tcont_cfg_t                                     cfg_plc_tcont_rsp_entry;
  logic           [PROFILE_W-1:0]                 cfg_plc_tcont_rsp_profile;

  ccd_cfg_read_share u_cfg_read_share (
      .clk                        (clk),
      .rst_n                      (sync_rst_n),
      .sla_cfg_tcont_req_valid    (sla_cfg_tcont_req_valid),
      .sla_cfg_tcont_req_port     (sla_cfg_tcont_req_port),
      .sla_cfg_tcont_req_index    (sla_cfg_tcont_req_index),
      .cfg_sla_tcont_rsp_valid    (cfg_sla_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry    (cfg_sla_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile  (cfg_sla_tcont_rsp_profile),
      .plc_cfg_tcont_req_valid    (plc_cfg_tcont_req_valid),
      .plc_cfg_tcont_req_port     (plc_cfg_tcont_req_port),
      .plc_cfg_tcont_req_index    (plc_cfg_tcont_req_index),
      .cfg_plc_tcont_rsp_valid    (cfg_plc_tcont_rsp_valid),
      .cfg_plc_tcont_rsp_entry    (cfg_plc_tcont_rsp_entry),
      .cfg_plc_tcont_rsp_profile  (cfg_plc_tcont_rsp_profile),
      .share_cfg_tcont_req_valid  (share_cfg_tcont_req_valid),
      .share_cfg_tcont_req_port   (share_cfg_tcont_req_port),
      .share_cfg_tcont_req_index  (share_cfg_tcont_req_index),
      .cfg_share_tcont_rsp_valid  (cfg_share_tcont_rsp_valid),
      .cfg_share_tcont_rsp_entry  (cfg_share_tcont_rsp_entry),
      .cfg_share_tcont_rsp_profile(cfg_share_tcont_rsp_profile)
  );

  ccd_cfg_bank u_cfg_bank (
      .clk                         (clk),
      .rst_n                       (sync_rst_n),
      .seq_wheel_port              (seq_wheel_port),
      .seq_all_build               (seq_all_build),
      .seq_all_phase               (seq_all_phase),
      .seq_all_phase_start         (seq_all_phase_start),
      .cfg_seq_init_done           (cfg_seq_init_done),
      .cfg_seq_done                (cfg_seq_done),
      .cfg_seq_decided             (cfg_seq_decided),
      .sla_cfg_tcont_req_valid     (share_cfg_tcont_req_valid),
      .sla_cfg_tcont_req_port      (share_cfg_tcont_req_port),
      .sla_cfg_tcont_req_index     (share_cfg_tcont_req_index),
      .cfg_sla_tcont_rsp_valid     (cfg_share_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry     (cfg_share_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile   (cfg_share_tcont_rsp_profile),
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

  // ==========================================================================
  // Report ingest and the pass
  // ==========================================================================

  logic                       map_ing_hist_valid;
  hist_update_t               map_ing_hist;
  logic                       sla_ing_dem_req_valid;
  logic         [ PORT_W-1:0] sla_ing_dem_req_port;
  logic         [TCONT_W-1:0] sla_ing_dem_req_tcont;
  logic                       sla_ing_dem_req_reporting;
  logic                       sla_ing_dem_req_clear;
  logic         [FRAME_W-1:0] sla_ing_dem_req_build;
  logic                       ing_sla_dem_rsp_valid;
  logic         [  OCC_W-1:0] ing_sla_dem_rsp_demand;
  logic         [ WORD_W-1:0] ing_sla_dem_rsp_granted;
  logic         [  AGE_W-1:0] ing_sla_dem_rsp_age;
  logic                       ing_evt_dropped;
  logic         [ PORT_W-1:0] ing_evt_dropped_port;
  logic                       ing_evt_stale;
  logic         [ PORT_W-1:0] ing_evt_stale_port;

  ccd_report_ingest u_report_ingest (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .s_axis_report_tvalid     (s_axis_report_tvalid),
      .s_axis_report_tready     (s_axis_report_tready),
      .s_axis_report_tdata      (s_axis_report_tdata),
      .s_axis_report_tid        (s_axis_report_tid),
      .seq_wheel_port           (seq_wheel_port),
      .seq_all_init_done        (seq_all_init_done),
      .seq_all_frame            (seq_all_frame),
      .seq_all_phase            (seq_all_phase),
      .seq_all_phase_start      (seq_all_phase_start_late),
      .seq_all_abort            (seq_all_abort),
      .ing_seq_init_done        (ing_seq_init_done),
      .ing_seq_done             (ing_seq_done),
      .map_ing_hist_valid       (map_ing_hist_valid),
      .map_ing_hist             (map_ing_hist),
      .sla_ing_dem_req_valid    (sla_ing_dem_req_valid),
      .sla_ing_dem_req_port     (sla_ing_dem_req_port),
      .sla_ing_dem_req_tcont    (sla_ing_dem_req_tcont),
      .sla_ing_dem_req_reporting(sla_ing_dem_req_reporting),
      .sla_ing_dem_req_clear    (sla_ing_dem_req_clear),
      .sla_ing_dem_req_build    (sla_ing_dem_req_build),
      .ing_sla_dem_rsp_valid    (ing_sla_dem_rsp_valid),
      .ing_sla_dem_rsp_demand   (ing_sla_dem_rsp_demand),
      .ing_sla_dem_rsp_granted  (ing_sla_dem_rsp_granted),
      .ing_sla_dem_rsp_age      (ing_sla_dem_rsp_age),
      .ing_evt_dropped          (ing_evt_dropped),
      .ing_evt_dropped_port     (ing_evt_dropped_port),
      .ing_evt_stale            (ing_evt_stale),
      .ing_evt_stale_port       (ing_evt_stale_port)
  );

  region_t    [   PORTS-1:0][     RegionSlots-1:0] plc_all_region;
  logic       [   PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count;
  logic                                            sla_pck_alloc_valid;
  alloc_req_t                                      sla_pck_alloc;
  logic                                            sla_tns_pass_valid;
  logic       [  PORT_W-1:0]                       sla_tns_pass_port;
  logic       [TENANT_W-1:0]                       sla_tns_pass_tenant;
  logic       [  WORD_W-1:0]                       sla_tns_pass_guaranteed;
  logic       [ SURPLUS_W:0]                       sla_tns_pass_surplus;
  logic                                            sla_tcs_op_valid;
  logic                                            tcs_sla_op_ready;
  pass_op_t                                        sla_tcs_op;

  ccd_sla_engine u_sla_engine (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .seq_wheel_port           (seq_wheel_port),
      .seq_all_build            (seq_all_build),
      .seq_all_phase            (seq_all_phase),
      .seq_all_phase_start      (seq_all_phase_start),
      .seq_all_abort            (seq_all_abort),
      .sla_seq_init_done        (sla_seq_init_done),
      .sla_seq_done             (sla_seq_done),
      .sla_seq_visits           (sla_seq_visits),
      .sla_tns_pass_busy        (sla_tns_pass_busy),
      .sla_cfg_tcont_req_valid  (sla_cfg_tcont_req_valid),
      .sla_cfg_tcont_req_port   (sla_cfg_tcont_req_port),
      .sla_cfg_tcont_req_index  (sla_cfg_tcont_req_index),
      .cfg_sla_tcont_rsp_valid  (cfg_sla_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry  (cfg_sla_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile(cfg_sla_tcont_rsp_profile),
      .cfg_all_tenant           (cfg_all_tenant),
      .cfg_all_port             (cfg_all_port),
      .plc_all_region           (plc_all_region),
      .plc_all_region_count     (plc_all_region_count),
      .sla_ing_dem_req_valid    (sla_ing_dem_req_valid),
      .sla_ing_dem_req_port     (sla_ing_dem_req_port),
      .sla_ing_dem_req_tcont    (sla_ing_dem_req_tcont),
      .sla_ing_dem_req_reporting(sla_ing_dem_req_reporting),
      .sla_ing_dem_req_clear    (sla_ing_dem_req_clear),
      .sla_ing_dem_req_build    (sla_ing_dem_req_build),
      .ing_sla_dem_rsp_valid    (ing_sla_dem_rsp_valid),
      .ing_sla_dem_rsp_demand   (ing_sla_dem_rsp_demand),
      .ing_sla_dem_rsp_granted  (ing_sla_dem_rsp_granted),
      .ing_sla_dem_rsp_age      (ing_sla_dem_rsp_age),
      .sla_pck_alloc_valid      (sla_pck_alloc_valid),
      .sla_pck_alloc            (sla_pck_alloc),
      .sla_tns_pass_valid       (sla_tns_pass_valid),
      .sla_tns_pass_port        (sla_tns_pass_port),
      .sla_tns_pass_tenant      (sla_tns_pass_tenant),
      .sla_tns_pass_guaranteed  (sla_tns_pass_guaranteed),
      .sla_tns_pass_surplus     (sla_tns_pass_surplus),
      .sla_tcs_op_valid         (sla_tcs_op_valid),
      .sla_tcs_op_ready         (tcs_sla_op_ready),
      .sla_tcs_op               (sla_tcs_op)
  );

  // ==========================================================================
  // Two-level scheduler
  // ==========================================================================

  logic          [PORTS-1:0]                           tcs_cal_req_valid;
  logic          [PORTS-1:0]                           cal_tcs_req_ready;
  logic          [PORTS-1:0]                           tcs_cal_req_may_raise;
  cal_req_t      [PORTS-1:0]                           tcs_cal_req;
  logic                                                cal_tcs_resp_valid;
  cal_resp_t                                           cal_tcs_resp;
  logic          [PORTS-1:0][TENANTS-1:0]              cal_tcs_occupied;
  logic          [PORTS-1:0][ TCONTS-1:0]              pck_cal_tcont_has;
  logic                                                tns_tcs_cmd_valid;
  sched_cmd_t                                          tns_tcs_cmd;
  logic          [PORTS-1:0]                           tcs_tns_cmd_ready;
  logic          [PORTS-1:0][TENANTS-1:0]              tcs_tns_current_valid;
  current_info_t [PORTS-1:0][TENANTS-1:0]              tcs_tns_current;
  logic          [PORTS-1:0][TENANTS-1:0]              tcs_tns_next_valid;
  logic          [PORTS-1:0][TENANTS-1:0][TCONT_W-1:0] tcs_tns_next_tcont;
  logic          [PORTS-1:0][TENANTS-1:0]              tcs_tns_select_pending;
  logic          [PORTS-1:0][TENANTS-1:0]              tcs_tns_backlogged;
  logic          [PORTS-1:0][TENANTS-1:0]              tcs_tns_count_zero;
  logic          [PORTS-1:0]                           tcs_tns_idle;
  logic          [PORTS-1:0]                           tcs_tns_phase_done;

  ccd_calendar u_calendar (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .seq_wheel_port       (seq_wheel_port),
      .cal_seq_init_done    (cal_seq_init_done),
      .tcs_cal_req_valid    (tcs_cal_req_valid),
      .tcs_cal_req          (tcs_cal_req),
      .tcs_cal_req_may_raise(tcs_cal_req_may_raise),
      .cal_tcs_req_ready    (cal_tcs_req_ready),
      .cal_tcs_resp_valid   (cal_tcs_resp_valid),
      .cal_tcs_resp         (cal_tcs_resp),
      .cal_tcs_occupied     (cal_tcs_occupied),
      .pck_cal_tcont_has    (pck_cal_tcont_has)
  );

  ccd_tcont_sched u_tcont_sched (
      .clk                   (clk),
      .rst_n                 (sync_rst_n),
      .seq_wheel_port        (seq_wheel_port),
      .seq_all_phase         (seq_all_phase),
      .seq_all_phase_start   (seq_all_phase_start),
      .cfg_all_port          (cfg_all_port),
      .sla_tcs_op_valid      (sla_tcs_op_valid),
      .tcs_sla_op_ready      (tcs_sla_op_ready),
      .sla_tcs_op            (sla_tcs_op),
      .tcs_cal_req_valid     (tcs_cal_req_valid),
      .cal_tcs_req_ready     (cal_tcs_req_ready),
      .tcs_cal_req           (tcs_cal_req),
      .tcs_cal_req_may_raise (tcs_cal_req_may_raise),
      .cal_tcs_resp_valid    (cal_tcs_resp_valid),
      .cal_tcs_resp          (cal_tcs_resp),
      .cal_tcs_occupied      (cal_tcs_occupied),
      .tns_tcs_cmd_valid     (tns_tcs_cmd_valid),
      .tns_tcs_cmd           (tns_tcs_cmd),
      .tcs_tns_cmd_ready     (tcs_tns_cmd_ready),
      .tcs_tns_current_valid (tcs_tns_current_valid),
      .tcs_tns_current       (tcs_tns_current),
      .tcs_tns_next_valid    (tcs_tns_next_valid),
      .tcs_tns_next_tcont    (tcs_tns_next_tcont),
      .tcs_tns_select_pending(tcs_tns_select_pending),
      .tcs_tns_backlogged    (tcs_tns_backlogged),
      .tcs_tns_count_zero    (tcs_tns_count_zero),
      .tcs_tns_idle          (tcs_tns_idle),
      .tcs_tns_phase_done    (tcs_tns_phase_done),
      .tcs_seq_init_done     (tcs_seq_init_done)
  );

  logic         [  PORTS-1:0]                   plc_tns_cap_valid;
  logic         [  PORTS-1:0][       CAP_W-1:0] plc_tns_capacity;
  logic         [  PORTS-1:0][RECORD_CNT_W-1:0] plc_tns_budget;
  logic                                         tns_pck_alloc_valid;
  alloc_req_t                                   tns_pck_alloc;
  logic                                         tns_pck_query_valid;
  logic         [ PORT_W-1:0]                   tns_pck_query_port;
  logic         [TCONT_W-1:0]                   tns_pck_query_tcont;
  logic         [  ONU_W-1:0]                   tns_pck_query_onu;
  logic                                         pck_tns_query_tcont_has;
  logic                                         pck_tns_query_onu_has;
  logic                                         tns_sts_stat_valid;
  tenant_stat_t                                 tns_sts_stat;

  ccd_tenant_sched u_tenant_sched (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .seq_all_phase          (seq_all_phase),
      .seq_all_phase_start    (seq_all_phase_start_late),
      .seq_all_abort          (seq_all_abort),
      .cfg_all_tenant         (cfg_all_tenant),
      .cfg_all_profile        (cfg_all_profile),
      .cfg_all_port           (cfg_all_port),
      .cfg_all_hmax           (cfg_all_hmax),
      .plc_tns_cap_valid      (plc_tns_cap_valid),
      .plc_tns_capacity       (plc_tns_capacity),
      .plc_tns_budget         (plc_tns_budget),
      .sla_tns_pass_busy      (sla_tns_pass_busy),
      .sla_tns_pass_valid     (sla_tns_pass_valid),
      .sla_tns_pass_port      (sla_tns_pass_port),
      .sla_tns_pass_tenant    (sla_tns_pass_tenant),
      .sla_tns_pass_guaranteed(sla_tns_pass_guaranteed),
      .sla_tns_pass_surplus   (sla_tns_pass_surplus),
      .tns_pck_alloc_valid    (tns_pck_alloc_valid),
      .tns_pck_alloc          (tns_pck_alloc),
      .tns_pck_query_valid    (tns_pck_query_valid),
      .tns_pck_query_port     (tns_pck_query_port),
      .tns_pck_query_tcont    (tns_pck_query_tcont),
      .tns_pck_query_onu      (tns_pck_query_onu),
      .pck_tns_query_tcont_has(pck_tns_query_tcont_has),
      .pck_tns_query_onu_has  (pck_tns_query_onu_has),
      .tns_tcs_cmd_valid      (tns_tcs_cmd_valid),
      .tns_tcs_cmd            (tns_tcs_cmd),
      .tcs_tns_cmd_ready      (tcs_tns_cmd_ready),
      .tcs_tns_current_valid  (tcs_tns_current_valid),
      .tcs_tns_current        (tcs_tns_current),
      .tcs_tns_next_valid     (tcs_tns_next_valid),
      .tcs_tns_next_tcont     (tcs_tns_next_tcont),
      .tcs_tns_select_pending (tcs_tns_select_pending),
      .tcs_tns_backlogged     (tcs_tns_backlogged),
      .tcs_tns_count_zero     (tcs_tns_count_zero),
      .tcs_tns_idle           (tcs_tns_idle),
      .tcs_tns_phase_done     (tcs_tns_phase_done),
      .tns_sts_stat_valid     (tns_sts_stat_valid),
      .tns_sts_stat           (tns_sts_stat),
      .tns_seq_done           (tns_seq_done),
      .tns_seq_cut            (tns_seq_cut),
      .tns_reg_budget_short   (tns_reg_budget_short),
      .tns_seq_init_done      (tns_seq_init_done)
  );

  // ==========================================================================
  // Placer, packer and map writer
  // ==========================================================================

  logic    [     PORTS-1:0][TCONT_W:0] pck_plc_alloc_count;
  logic    [     PORTS-1:0][CAP_W-1:0] pck_plc_alloc_words;
  logic    [     PORTS-1:0][CAP_W-1:0] pck_plc_overhead_words;
  logic                                reg_plc_quiet_valid;
  logic    [    PORT_W-1:0]            reg_plc_quiet_port;
  logic    [   FRAME_W-1:0]            reg_plc_quiet_stamp;
  logic    [   FRAME_W-1:0]            reg_plc_quiet_frame;
  logic    [    WORD_W-1:0]            reg_plc_quiet_length;
  logic    [ALLOC_ID_W-1:0]            reg_plc_quiet_alloc_id;
  logic                                plc_reg_quiet_done;
  result_e                             plc_reg_quiet_result;
  logic    [     PORTS-1:0]            plc_reg_quiet_pending;
  logic    [     PORTS-1:0]            plc_reg_quiet_deferred;
  logic                                plc_evt_late;
  logic    [    PORT_W-1:0]            plc_evt_late_port;
  logic                                plc_evt_dropped;
  logic    [    PORT_W-1:0]            plc_evt_dropped_port;
  logic                                plc_evt_quiet_placed;
  logic    [    PORT_W-1:0]            plc_evt_quiet_placed_port;
  logic                                plc_evt_quiet_deferred;
  logic    [    PORT_W-1:0]            plc_evt_quiet_deferred_port;

  ccd_placer u_placer (
      .clk                        (clk),
      .rst_n                      (sync_rst_n),
      .seq_wheel_port             (seq_wheel_port),
      .seq_all_init_done          (seq_all_init_done),
      .seq_all_frame              (seq_all_frame),
      .seq_all_build              (seq_all_build),
      .seq_all_phase              (seq_all_phase),
      .seq_all_phase_start        (seq_all_phase_start_late),
      .seq_all_abort              (seq_all_abort),
      .plc_seq_done               (plc_seq_done),
      .plc_seq_init_done          (plc_seq_init_done),
      .s_axis_hint_tvalid         (s_axis_hint_tvalid),
      .s_axis_hint_tready         (s_axis_hint_tready),
      .s_axis_hint_tdata          (s_axis_hint_tdata),
      .s_axis_hint_tid            (s_axis_hint_tid),
      .cfg_all_placement          (cfg_all_placement),
      .cfg_all_profile            (cfg_all_profile),
      .cfg_all_tenant             (cfg_all_tenant),
      .cfg_all_hmax               (cfg_all_hmax),
      .plc_cfg_tcont_req_valid    (plc_cfg_tcont_req_valid),
      .plc_cfg_tcont_req_port     (plc_cfg_tcont_req_port),
      .plc_cfg_tcont_req_index    (plc_cfg_tcont_req_index),
      .cfg_plc_tcont_rsp_valid    (cfg_plc_tcont_rsp_valid),
      .cfg_plc_tcont_rsp_entry    (cfg_plc_tcont_rsp_entry),
      .cfg_plc_tcont_rsp_profile  (cfg_plc_tcont_rsp_profile),
      .pck_plc_alloc_count        (pck_plc_alloc_count),
      .pck_plc_alloc_words        (pck_plc_alloc_words),
      .pck_plc_overhead_words     (pck_plc_overhead_words),
      .reg_plc_quiet_valid        (reg_plc_quiet_valid),
      .reg_plc_quiet_port         (reg_plc_quiet_port),
      .reg_plc_quiet_stamp        (reg_plc_quiet_stamp),
      .reg_plc_quiet_frame        (reg_plc_quiet_frame),
      .reg_plc_quiet_length       (reg_plc_quiet_length),
      .reg_plc_quiet_alloc_id     (reg_plc_quiet_alloc_id),
      .plc_reg_quiet_done         (plc_reg_quiet_done),
      .plc_reg_quiet_result       (plc_reg_quiet_result),
      .plc_reg_quiet_pending      (plc_reg_quiet_pending),
      .plc_reg_quiet_deferred     (plc_reg_quiet_deferred),
      .plc_all_region             (plc_all_region),
      .plc_all_region_count       (plc_all_region_count),
      .plc_tns_cap_valid          (plc_tns_cap_valid),
      .plc_tns_capacity           (plc_tns_capacity),
      .plc_tns_budget             (plc_tns_budget),
      .plc_evt_late               (plc_evt_late),
      .plc_evt_late_port          (plc_evt_late_port),
      .plc_evt_dropped            (plc_evt_dropped),
      .plc_evt_dropped_port       (plc_evt_dropped_port),
      .plc_evt_quiet_placed       (plc_evt_quiet_placed),
      .plc_evt_quiet_placed_port  (plc_evt_quiet_placed_port),
      .plc_evt_quiet_deferred     (plc_evt_quiet_deferred),
      .plc_evt_quiet_deferred_port(plc_evt_quiet_deferred_port)
  );

  logic     pck_map_rec_valid;
  map_rec_t pck_map_rec;
  logic     pck_map_rec_ready;

  ccd_packer u_packer (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .seq_all_build          (seq_all_build),
      .seq_all_phase          (seq_all_phase),
      .seq_all_phase_start    (seq_all_phase_start),
      .seq_all_abort          (seq_all_abort),
      .pck_seq_done           (pck_seq_done),
      .pck_seq_init_done      (pck_seq_init_done),
      .cfg_all_profile        (cfg_all_profile),
      .sla_pck_alloc_valid    (sla_pck_alloc_valid),
      .sla_pck_alloc          (sla_pck_alloc),
      .tns_pck_alloc_valid    (tns_pck_alloc_valid),
      .tns_pck_alloc          (tns_pck_alloc),
      .tns_pck_query_valid    (tns_pck_query_valid),
      .tns_pck_query_port     (tns_pck_query_port),
      .tns_pck_query_tcont    (tns_pck_query_tcont),
      .tns_pck_query_onu      (tns_pck_query_onu),
      .pck_tns_query_tcont_has(pck_tns_query_tcont_has),
      .pck_tns_query_onu_has  (pck_tns_query_onu_has),
      .pck_cal_tcont_has      (pck_cal_tcont_has),
      .pck_plc_alloc_count    (pck_plc_alloc_count),
      .pck_plc_alloc_words    (pck_plc_alloc_words),
      .pck_plc_overhead_words (pck_plc_overhead_words),
      .plc_all_region         (plc_all_region),
      .plc_all_region_count   (plc_all_region_count),
      .pck_map_rec_valid      (pck_map_rec_valid),
      .pck_map_rec            (pck_map_rec),
      .pck_map_rec_ready      (pck_map_rec_ready)
  );

  logic                map_sts_grant_valid;
  logic [  PORT_W-1:0] map_sts_grant_port;
  logic [TENANT_W-1:0] map_sts_grant_tenant;
  logic [  WORD_W-1:0] map_sts_grant_words;
  logic                map_reg_build_valid;
  logic [  PORT_W-1:0] map_reg_build_port;
  logic [  STAT_W-1:0] map_reg_build_cycles;

  ccd_map_writer u_map_writer (
      .clk                 (clk),
      .rst_n               (sync_rst_n),
      .seq_all_build       (seq_all_build),
      .seq_all_phase       (seq_all_phase),
      .seq_all_phase_start (seq_all_phase_start),
      .seq_all_abort       (seq_all_abort),
      .map_seq_init_done   (map_seq_init_done),
      .pck_map_rec_valid   (pck_map_rec_valid),
      .pck_map_rec         (pck_map_rec),
      .pck_map_rec_ready   (pck_map_rec_ready),
      .m_axis_grant_tvalid (m_axis_grant_tvalid),
      .m_axis_grant_tready (m_axis_grant_tready),
      .m_axis_grant_tdata  (m_axis_grant_tdata),
      .m_axis_grant_tid    (m_axis_grant_tid),
      .m_axis_grant_tuser  (m_axis_grant_tuser),
      .m_axis_grant_tlast  (m_axis_grant_tlast),
      .map_ing_hist_valid  (map_ing_hist_valid),
      .map_ing_hist        (map_ing_hist),
      .map_sts_grant_valid (map_sts_grant_valid),
      .map_sts_grant_port  (map_sts_grant_port),
      .map_sts_grant_tenant(map_sts_grant_tenant),
      .map_sts_grant_words (map_sts_grant_words),
      .map_reg_build_valid (map_reg_build_valid),
      .map_reg_build_port  (map_reg_build_port),
      .map_reg_build_cycles(map_reg_build_cycles)
  );

  // ==========================================================================
  // Statistics and registers
  // ==========================================================================

  logic                    reg_sts_read_valid;
  logic                    reg_sts_read_snapshot;
  logic [PORT_W-1:0]       reg_sts_read_port;
  logic [       4:0]       reg_sts_read_index;
  logic                    sts_reg_read_done;
  logic [       3:0][31:0] sts_reg_read_data;

  ccd_stats u_stats (
      .clk                         (clk),
      .rst_n                       (sync_rst_n),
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

  ccd_regs u_regs (
      .clk                         (clk),
      .rst_n                       (sync_rst_n),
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
      .seq_reg_cut_write           (seq_reg_cut_write),
      .seq_reg_cut                 (seq_reg_cut),
      .tns_reg_budget_short        (tns_reg_budget_short),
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

endmodule
