// ============================================================================
// ccd_alloc_count_bind.sv  Allocation count checker at the top level
// ============================================================================

bind ccd_top ccd_alloc_count_sva u_ccd_alloc_count_sva (
    .clk               (clk),
    .rst_n             (sync_rst_n),
    .seq_all_phase     (seq_all_phase),
    .tcont_has         (pck_cal_tcont_has),
    .tcs_cal_req_valid (tcs_cal_req_valid),
    .cal_tcs_req_ready (cal_tcs_req_ready),
    .tcs_cal_req       (tcs_cal_req),
    .cal_tcs_resp_valid(cal_tcs_resp_valid),
    .cal_tcs_resp      (cal_tcs_resp),
    .tns_tcs_cmd_valid (tns_tcs_cmd_valid),
    .tns_tcs_cmd       (tns_tcs_cmd),
    .take_read_s7      (u_tcont_sched.take_read_s7),
    .port_s7           (u_tcont_sched.op_s7.port),
    .tenant_s7         (u_tcont_sched.op_s7.tenant),
    .alloc_count       (u_tcont_sched.alloc_count)
);
