// ============================================================================
// ccd_tcont_sched_sva.sv  Checker for the T-CONT scheduler
// ============================================================================

module ccd_tcont_sched_sva
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic         [  PORT_W-1:0]              seq_wheel_port,
    input logic                                     sla_tcs_op_valid,
    input logic                                     tcs_sla_op_ready,
    input pass_op_t                                 sla_tcs_op,
    input logic         [   PORTS-1:0]              tcs_cal_req_valid,
    input logic         [   PORTS-1:0]              cal_tcs_req_ready,
    input cal_req_t     [   PORTS-1:0]              tcs_cal_req,
    input logic         [   PORTS-1:0]              tcs_cal_req_may_raise,
    input logic                                     cal_tcs_resp_valid,
    input cal_resp_t                                cal_tcs_resp,
    input logic                                     tns_tcs_cmd_valid,
    input sched_cmd_t                               tns_tcs_cmd,
    input logic         [   PORTS-1:0]              tcs_tns_cmd_ready,
    input logic         [   PORTS-1:0][TENANTS-1:0] tcs_tns_select_pending,
    input logic         [   PORTS-1:0][TENANTS-1:0] tcs_tns_current_valid,
    input logic                                     tcs_seq_init_done,
    input cal_push_t                                push_s7,
    input logic                                     follow_s7,
    input logic         [TENANT_W-1:0]              tenant_s7,
    input logic         [   PORTS-1:0][TENANTS-1:0] select_pending,
    input cal_count_t   [   PORTS-1:0]              cal_queue_count,
    input logic         [   PORTS-1:0][        1:0] cal_pushes,
    input logic         [  PORT_W-1:0]              port_s7,
    input outstanding_t [   PORTS-1:0]              outstanding,
    input logic         [  PORT_W-1:0]              port_s0,
    input logic         [   PORTS-1:0][TENANTS-1:0] select_raise,
    input logic                                     valid_s7,
    input tcs_op_e                                  op_kind_s7,
    input decision_t                                decision_s7,
    input tag_t         [   PORTS-1:0][TENANTS-1:0] vtime,
    input logic         [   PORTS-1:0]              tcs_tns_idle,
    input logic         [   PORTS-1:0]              port_quiet,
    input answer_count_t [  PORTS-1:0]              answer_count,
    input alloc_count_t [   PORTS-1:0][TENANTS-1:0] alloc_count,
    input logic         [   PORTS-1:0][TENANTS-1:0] count_zero,
    input logic         [   PORTS-1:0][TENANTS-1:0] count_add,
    input logic         [   PORTS-1:0][TENANTS-1:0] count_sub,
    input logic                                     take_empty_s7,
    input logic                                     closing_s7,
    input logic                                     served_s7,
    input logic                                     late_s7,
    input phase_end_e   [   PORTS-1:0]              phase_end_state
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  pass_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tcs_op_valid && !tcs_sla_op_ready |=> sla_tcs_op_valid && $stable(
      sla_tcs_op
  ));

  pass_on_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tcs_op_valid && tcs_sla_op_ready |-> sla_tcs_op.port == seq_wheel_port);

  request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tcs_cal_req_valid, tcs_sla_op_ready}
  ));

  // ==========================================================================
  // Calendar request queues
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    request_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] && !cal_tcs_req_ready[port] |=> tcs_cal_req_valid[port] && $stable(
        tcs_cal_req[port]
    ));

    request_own_port_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] |-> tcs_cal_req[port].port == PORT_W'(port));

    raise_on_select_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] && tcs_cal_req_may_raise[port] |->
        tcs_cal_req[port].op == CAL_SELECT);

    queue_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      cal_queue_count[port] <= cal_count_t'(TCS_CAL_QUEUE_DEPTH));

    // The stage-0 room check leaves space for every push that follows it
    queue_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      cal_pushes[port] != '0 |->
        cal_queue_count[port] <= cal_count_t'(TCS_CAL_QUEUE_DEPTH - TCS_CAL_PUSHES));
  end

  // ==========================================================================
  // Commands and responses
  // ==========================================================================

  command_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op != SCHED_END_PHASE |->
      tcs_tns_cmd_ready[tns_tcs_cmd.port]);

  dispatch_has_round_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH |->
      tcs_tns_current_valid[tns_tcs_cmd.port][tns_tcs_cmd.tenant]);

  select_answer_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_tcs_resp_valid && cal_tcs_resp.op == CAL_SELECT |->
      tcs_tns_select_pending[cal_tcs_resp.port][cal_tcs_resp.tenant]);

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_tcs_resp_valid |-> outstanding[cal_tcs_resp.port] != '0);

  // The select of a take after a round end is queued at once, which is
  // sound only when no other select of the tenant is in flight
  follow_without_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    follow_s7 |-> !select_pending[port_s7][tenant_s7]);

  // Only the second push of an operation may be left without the first
  pushes_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_s7[1] && !push_s7[0] |-> follow_s7);

  // A raising answer replaces v[t], which is safe only with no round running
  raise_without_current_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_tcs_resp_valid && cal_tcs_resp.op == CAL_SELECT &&
      select_raise[cal_tcs_resp.port][cal_tcs_resp.tenant] |->
      !tcs_tns_current_valid[cal_tcs_resp.port][cal_tcs_resp.tenant]);

  // ==========================================================================
  // Tags of a pass update
  // ==========================================================================

  function automatic tag_t frame_window(logic [WEIGHT_VAL_W-1:0] weight);
    return TAG_W'((longint'(FRAME_WORDS) * longint'(recip_value(int'(weight)))) >> 8);
  endfunction

  tag_entry_t pass_entry_s7;
  tag_t       pass_vtime_s7;
  tag_t       pass_window_s7;

  assign pass_entry_s7 = decision_s7.entry;
  assign pass_vtime_s7 = vtime[port_s7][pass_entry_s7.tenant];
  assign pass_window_s7 = frame_window(
      round_weight(pass_entry_s7.na, pass_entry_s7.weight_na, pass_entry_s7.weight_be)
  );

  logic pass_above_low_s7;
  logic pass_below_high_s7;

  assign pass_above_low_s7  = tag_le(pass_vtime_s7 - pass_window_s7, pass_entry_s7.start);
  assign pass_below_high_s7 = tag_le(pass_entry_s7.start, pass_vtime_s7 + pass_window_s7);

  // Every T-CONT left in a calendar starts within a frame of words of v[t]
  pass_start_in_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s7 && op_kind_s7 == OP_PASS && pass_entry_s7.scheduled |->
      pass_above_low_s7 && pass_below_high_s7);

  // ==========================================================================
  // Selects with the budget spent
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_spent
    spent_only_on_select_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] && tcs_cal_req[port].spent |-> tcs_cal_req[port].op == CAL_SELECT);

    idle_export_exact_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_tns_idle[port] == (port_quiet[port] && phase_end_state[port] == PHASE_END_IDLE));

    idle_port_quiet_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_tns_idle[port] |-> tcs_tns_cmd_ready[port] && select_pending[port] == '0 &&
        answer_count[port] == '0);

    answer_queue_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_count[port] <= answer_count_t'(TCS_ANSWER_DEPTH));
  end

  // A set-aside answer belongs to a select of a tenant without a current T-CONT
  aside_answer_in_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_tcs_resp_valid && cal_tcs_resp.aside |-> cal_tcs_resp.op == CAL_SELECT &&
      cal_tcs_resp.found && !tcs_tns_current_valid[cal_tcs_resp.port][cal_tcs_resp.tenant]);

  // ==========================================================================
  // Allocation counts
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_count
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      count_no_underflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        count_sub[port][tenant] && !count_add[port][tenant] |-> alloc_count[port][tenant] != '0);

      count_no_overflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        count_add[port][tenant] && !count_sub[port][tenant] |->
          alloc_count[port][tenant] < alloc_count_t'(TCONTS));

      count_zero_flag_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        count_zero[port][tenant] == (alloc_count[port][tenant] == '0));
    end
  end

  // A round-end take answered on a zero count belongs to a T-CONT that left
  take_empty_after_leave_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_empty_s7 |-> follow_s7 && !decision_s7.keep);

  // ==========================================================================
  // Close of a surplus phase
  // ==========================================================================

  // Pass of the close that pushes a request of the operation
  function automatic logic [1:0] close_pass(tcs_op_e op);
    unique case (op)
      OP_RETURN:  return 2'd1;
      OP_RESTORE: return 2'd2;
      OP_DRAIN:   return 2'd3;
      default:    return 2'd0;
    endcase
  endfunction

  logic       close_op_s7;
  logic       put_back_s7;
  logic       close_push_s7;
  logic [1:0] close_pass_s7;

  assign put_back_s7 = op_kind_s7 == OP_RETURN || op_kind_s7 == OP_RESTORE ||
                       op_kind_s7 == OP_DRAIN;
  assign close_op_s7 = put_back_s7 || (op_kind_s7 == OP_ROUND_END && closing_s7);
  assign close_push_s7 = valid_s7 && push_s7[0] && close_op_s7;
  assign close_pass_s7 = close_pass(op_kind_s7);

  // Highest pass of the port's close that has pushed a request
  logic [PORTS-1:0][1:0] close_pass_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pass_seen <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (phase_end_state[port] == PHASE_END_IDLE) close_pass_seen[port] <= '0;
      end
      if (close_push_s7) close_pass_seen[port_s7] <= close_pass_s7;
    end
  end

  // Only the three put-back passes file late, and each of their requests does
  late_pushed_by_put_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s7 && push_s7[0] |-> late_s7 == put_back_s7);

  put_back_is_insert_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s7 && put_back_s7 |-> push_s7 == cal_push_t'(1) && decision_s7.first_op == CAL_INSERT);

  // Rounds that received words end first, then the next, the unserved current
  // and the set-aside T-CONTs are put back, never an earlier pass after a
  // later one
  close_passes_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_push_s7 |-> close_pass_s7 >= close_pass_seen[port_s7]);

  close_round_served_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s7 && op_kind_s7 == OP_ROUND_END && closing_s7 |-> served_s7);

  restore_unserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s7 && op_kind_s7 == OP_RESTORE |-> !served_s7);

  for (genvar port = 0; port < PORTS; port++) begin : g_late
    late_request_from_close_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] && tcs_cal_req[port].late |->
        tcs_cal_req[port].op == CAL_INSERT && phase_end_state[port] != PHASE_END_IDLE &&
        phase_end_state[port] != PHASE_END_SETTLE && phase_end_state[port] != PHASE_END_CURRENT);
  end

  local_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_s0 == seq_wheel_port);

  init_done_stays_a :
  assert property (@(posedge clk) disable iff (!rst_n) tcs_seq_init_done |=> tcs_seq_init_done);

  // Unused
  logic unused_fields;
  assign unused_fields = ^{cal_tcs_resp, tns_tcs_cmd, decision_s7, pass_entry_s7};


endmodule

bind ccd_tcont_sched ccd_tcont_sched_sva u_ccd_tcont_sched_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_wheel_port        (seq_wheel_port),
    .sla_tcs_op_valid      (sla_tcs_op_valid),
    .tcs_sla_op_ready      (tcs_sla_op_ready),
    .sla_tcs_op            (sla_tcs_op),
    .tcs_cal_req_valid     (tcs_cal_req_valid),
    .cal_tcs_req_ready     (cal_tcs_req_ready),
    .tcs_cal_req           (tcs_cal_req),
    .tcs_cal_req_may_raise (tcs_cal_req_may_raise),
    .cal_tcs_resp_valid    (cal_tcs_resp_valid),
    .cal_tcs_resp          (cal_tcs_resp),
    .tns_tcs_cmd_valid     (tns_tcs_cmd_valid),
    .tns_tcs_cmd           (tns_tcs_cmd),
    .tcs_tns_cmd_ready     (tcs_tns_cmd_ready),
    .tcs_tns_select_pending(tcs_tns_select_pending),
    .tcs_tns_current_valid (tcs_tns_current_valid),
    .tcs_seq_init_done     (tcs_seq_init_done),
    .push_s7               (push_s7),
    .follow_s7             (follow_s7),
    .tenant_s7             (op_s7.tenant),
    .select_pending        (select_pending),
    .cal_queue_count       (cal_queue_count),
    .cal_pushes            (cal_pushes),
    .port_s7               (op_s7.port),
    .outstanding           (outstanding),
    .port_s0               (port_s0),
    .select_raise          (select_raise),
    .valid_s7              (valid_s7),
    .op_kind_s7            (op_s7.op),
    .decision_s7           (decision_s7),
    .vtime                 (vtime),
    .tcs_tns_idle          (tcs_tns_idle),
    .port_quiet            (port_quiet),
    .answer_count          (answer_count),
    .alloc_count           (alloc_count),
    .count_zero            (count_zero),
    .count_add             (count_add),
    .count_sub             (count_sub),
    .take_empty_s7         (take_empty_s7),
    .closing_s7            (op_s7.closing),
    .served_s7             (op_s7.round.served != '0),
    .late_s7               (u_pipe.first_req_s7.late),
    .phase_end_state       (phase_end_state)
);

// ============================================================================
// Room of a pass update
// ============================================================================

// Pass updates of every port share one queue, so a pass update held for want
// of room in its port's request queue would stall the pass of every port.
module ccd_tcont_pass_room_sva
  import ccd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              pass_valid,
    input logic [PORT_W-1:0] pass_port,
    input logic [PORT_W-1:0] port_s0,
    input logic              room_s0
);

  pass_finds_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid && pass_port == port_s0 |-> room_s0);

endmodule

bind ccd_tcont_sched ccd_tcont_pass_room_sva u_ccd_tcont_pass_room_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .pass_valid(sla_tcs_op_valid),
    .pass_port (sla_tcs_op.port),
    .port_s0   (port_s0),
    .room_s0   (u_inject.queue_room_s0)
);
