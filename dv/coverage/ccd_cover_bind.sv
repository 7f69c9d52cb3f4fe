// ============================================================================
// ccd_cover_bind.sv  Binds of the cover modules into the block
// ============================================================================

bind ccd_top ccd_cover_top u_ccd_cover_top (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sync_rst_n             (sync_rst_n),
    .frame_sync             (frame_sync),
    .seq_all_init_done      (seq_all_init_done),
    .seq_all_frame          (seq_all_frame),
    .seq_all_phase          (seq_all_phase),
    .seq_evt_overrun        (seq_evt_overrun),
    .s_axis_report_tvalid   (s_axis_report_tvalid),
    .s_axis_report_tready   (s_axis_report_tready),
    .s_axis_report_tdata    (s_axis_report_tdata),
    .s_axis_report_tid      (s_axis_report_tid),
    .s_axis_hint_tvalid     (s_axis_hint_tvalid),
    .s_axis_hint_tready     (s_axis_hint_tready),
    .s_axis_hint_tdata      (s_axis_hint_tdata),
    .s_axis_hint_tid        (s_axis_hint_tid),
    .m_axis_grant_tvalid    (m_axis_grant_tvalid),
    .m_axis_grant_tready    (m_axis_grant_tready),
    .m_axis_grant_tid       (m_axis_grant_tid),
    .m_axis_grant_tlast     (m_axis_grant_tlast),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rresp           (s_axil_rresp),
    .cfg_evt_commit_done    (cfg_evt_commit_done),
    .cfg_evt_commit_rejected(cfg_evt_commit_rejected),
    .cfg_reg_commit_pending (cfg_reg_commit_pending),
    .cfg_reg_copy_busy      (cfg_reg_copy_busy),
    .plc_evt_late           (plc_evt_late),
    .plc_evt_quiet_placed   (plc_evt_quiet_placed),
    .plc_evt_quiet_deferred (plc_evt_quiet_deferred),
    .plc_reg_quiet_pending  (plc_reg_quiet_pending),
    .sla_ing_dem_req_valid  (sla_ing_dem_req_valid),
    .sla_ing_dem_req_port   (sla_ing_dem_req_port),
    .sla_ing_dem_req_tcont  (sla_ing_dem_req_tcont),
    .regs_ind_port          (u_regs.ind_addr_q.port),
    .regs_ind_status        (u_regs.ind_status_q),
    .regs_cmd_result        (u_regs.cmd_result_q)
);

bind ccd_top ccd_cover_tcont u_ccd_cover_tcont (
    .clk           (clk),
    .rst_n         (sync_rst_n),
    .tenant_state  (u_tenant_sched.state),
    .tenant_aborted(u_tenant_sched.aborted),
    .cmd_pending   (u_tcont_sched.cmd_pending),
    .cmd_held      (u_tcont_sched.cmd_held),
    .select_pending(tcs_tns_select_pending),
    .op_valid_s0   (u_tcont_sched.valid_s0),
    .op_s0         (u_tcont_sched.op_s0),
    .phase_step_s0 (u_tcont_sched.take_phase_end_s0),
    .op_valid_s7   (u_tcont_sched.valid_s7),
    .op_s7         (u_tcont_sched.op_s7),
    .take_empty_s7 (u_tcont_sched.take_empty_s7)
);

bind ccd_tcont_bank ccd_cover_aside u_ccd_cover_aside (
    .clk       (clk),
    .rst_n     (rst_n),
    .aside_push(pipe_bank_aside_push)
);

bind ccd_tenant_sched ccd_cover_tenant u_ccd_cover_tenant (
    .clk         (clk),
    .rst_n       (rst_n),
    .tenant_cfg  (cfg_all_tenant),
    .tenant_start(tenant_start)
);

bind ccd_packer ccd_cover_packer u_ccd_cover_packer (
    .clk            (clk),
    .rst_n          (rst_n),
    .place_split    (commit_s1 && mode_s1 == PACK_PLACE && !fits_s1 && region_valid_s1 && split_s1),
    .place_last_word(commit_s1 && mode_s1 == PACK_PLACE && fits_s1 && end_whole_s1 == FrameEnd)
);

bind ccd_hint_store ccd_cover_hint u_ccd_cover_hint (
    .clk           (clk),
    .rst_n         (rst_n),
    .hint_timely   (hint_timely_s2),
    .hint_far_ahead(hint_valid_s2 && !hint_bad_s2 && !hint_late_s2 && hint_ahead_s2)
);

bind ccd_sla_engine ccd_cover_poll u_ccd_cover_poll (
    .clk       (clk),
    .rst_n     (rst_n),
    .poll_grant(poll_grant_s14)
);

bind ccd_report_ingest ccd_cover_ingest u_ccd_cover_ingest (
    .clk(clk),
    .rst_n(rst_n),
    .demand_visit(lane_a_op_s2 == LANE_OP_DEMAND),
    .demand_stale(lane_a_stale_s2),
    .demand_moved(lane_a_ctx_s2.reporting ? u_lane_a_demand.report_stale_move :
                                             u_lane_a_demand.count_stale_move)
);

bind ccd_stats ccd_cover_stats u_ccd_cover_stats (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_valid    (reg_sts_read_valid),
    .read_port     (reg_sts_read_port),
    .copy_armed    (tenant_copy_armed_q),
    .tenant_pending(tenant_copy_pending_q),
    .port_pending  (port_copy_pending_q)
);
