// ============================================================================
// ccd_tcont_sched.sv  T-CONT tags, rounds and pass updates
// ============================================================================

module ccd_tcont_sched
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic          [PORT_W-1:0]                           seq_wheel_port,
    input  phase_e        [ PORTS-1:0]                           seq_all_phase,
    input  logic          [ PORTS-1:0]                           seq_all_phase_start,
    input  port_cfg_t     [ PORTS-1:0]                           cfg_all_port,
    input  logic                                                 sla_tcs_op_valid,
    output logic                                                 tcs_sla_op_ready,
    input  pass_op_t                                             sla_tcs_op,
    output logic          [ PORTS-1:0]                           tcs_cal_req_valid,
    input  logic          [ PORTS-1:0]                           cal_tcs_req_ready,
    output cal_req_t      [ PORTS-1:0]                           tcs_cal_req,
    output logic          [ PORTS-1:0]                           tcs_cal_req_may_raise,
    input  logic                                                 cal_tcs_resp_valid,
    input  cal_resp_t                                            cal_tcs_resp,
    input  logic          [ PORTS-1:0][TENANTS-1:0]              cal_tcs_occupied,
    input  logic                                                 tns_tcs_cmd_valid,
    input  sched_cmd_t                                           tns_tcs_cmd,
    output logic          [ PORTS-1:0]                           tcs_tns_cmd_ready,
    output logic          [ PORTS-1:0][TENANTS-1:0]              tcs_tns_current_valid,
    output current_info_t [ PORTS-1:0][TENANTS-1:0]              tcs_tns_current,
    output logic          [ PORTS-1:0][TENANTS-1:0]              tcs_tns_next_valid,
    output logic          [ PORTS-1:0][TENANTS-1:0][TCONT_W-1:0] tcs_tns_next_tcont,
    output logic          [ PORTS-1:0][TENANTS-1:0]              tcs_tns_select_pending,
    output logic          [ PORTS-1:0][TENANTS-1:0]              tcs_tns_backlogged,
    output logic          [ PORTS-1:0][TENANTS-1:0]              tcs_tns_count_zero,
    output logic          [ PORTS-1:0]                           tcs_tns_idle,
    output logic          [ PORTS-1:0]                           tcs_tns_phase_done,
    output logic                                                 tcs_seq_init_done
);

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic               init_busy;
  logic [TCONT_W-1:0] init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (init_index == TCONT_W'(TCONTS - 1)) init_busy <= 1'b0;
    end
  end

  assign tcs_seq_init_done = !init_busy;

  // ==========================================================================
  // Wheel slot
  // ==========================================================================

  logic [PORT_W-1:0] port_s0;

  // The wheel steps by one every cycle, so a local copy is registered one
  // cycle ahead to keep the input delay off the stage-0 decode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s0 <= '0;
    end else begin
      port_s0 <= seq_wheel_port + 1'b1;
    end
  end

  // ==========================================================================
  // Calendar answers, registered before use
  // ==========================================================================

  logic      resp_valid_r;
  cal_resp_t resp_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= cal_tcs_resp_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_r <= '0;
    end else if (cal_tcs_resp_valid) begin
      resp_r <= cal_tcs_resp;
    end
  end

  // ==========================================================================
  // Set-aside answers, one queue per port
  // ==========================================================================

  // A select made with the budget spent answers each T-CONT that the
  // calendar sets aside on its way, at most one per port turn. Each is
  // carried out by an operation of its own in a later slot of the port.
  answer_count_t [PORTS-1:0]        answer_count;
  logic [PORTS-1:0]                answer_valid;
  logic [PORTS-1:0][TENANT_W-1:0]  answer_tenant;
  logic [PORTS-1:0][ TCONT_W-1:0]  answer_tcont;
  logic                            take_answer_s0;

  for (genvar port = 0; port < PORTS; port++) begin : g_answer
    logic [TENANT_W-1:0]     tenant_slot[TCS_ANSWER_DEPTH];
    logic [ TCONT_W-1:0]     tcont_slot [TCS_ANSWER_DEPTH];
    logic [$clog2(TCS_ANSWER_DEPTH)-1:0] write_slot;
    logic                                push;
    logic                                pop;

    assign push = resp_valid_r && resp_r.port == PORT_W'(port) && resp_r.op == CAL_SELECT &&
                  resp_r.aside;
    assign pop  = take_answer_s0 && port_s0 == PORT_W'(port);
    assign write_slot = ($clog2(TCS_ANSWER_DEPTH))'(pop ? answer_count[port] - 1'b1 :
                                                         answer_count[port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answer_count[port] <= '0;
      end else if (push != pop) begin
        answer_count[port] <= push ? answer_count[port] + 1'b1 : answer_count[port] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tenant_slot <= '{default: '0};
        tcont_slot  <= '{default: '0};
      end else begin
        if (pop) begin
          for (int slot = 0; slot < TCS_ANSWER_DEPTH - 1; slot++) begin
            tenant_slot[slot] <= tenant_slot[slot+1];
            tcont_slot[slot]  <= tcont_slot[slot+1];
          end
        end
        if (push) begin
          tenant_slot[write_slot] <= resp_r.tenant;
          tcont_slot[write_slot]  <= resp_r.tcont;
        end
      end
    end

    assign answer_valid[port]  = answer_count[port] != '0;
    assign answer_tenant[port] = tenant_slot[0];
    assign answer_tcont[port]  = tcont_slot[0];
  end

  // ==========================================================================
  // Connections
  // ==========================================================================

  // Per port and tenant state
  tag_t         [       PORTS-1:0][ TENANTS-1:0]              vtime;
  logic         [       PORTS-1:0][ TENANTS-1:0][ WSUM_W-1:0] weight_sum;
  logic         [       PORTS-1:0][ TENANTS-1:0]              select_raise;
  round_t       [       PORTS-1:0][ TENANTS-1:0]              round_state;
  logic         [       PORTS-1:0][ TENANTS-1:0]              current_valid;
  logic         [       PORTS-1:0][ TENANTS-1:0]              current_served;
  logic         [       PORTS-1:0][ TENANTS-1:0]              next_valid;
  logic         [       PORTS-1:0][ TENANTS-1:0][TCONT_W-1:0] next_tcont;
  tag_t         [       PORTS-1:0][ TENANTS-1:0]              next_finish;
  logic         [       PORTS-1:0][ TENANTS-1:0]              select_pending;

  // Per port control
  logic         [       PORTS-1:0]                            cmd_pending;
  sched_cmd_t   [       PORTS-1:0]                            cmd_held;
  round_t       [       PORTS-1:0]                            cmd_round;
  outstanding_t [       PORTS-1:0]                            outstanding;
  aside_count_t [       PORTS-1:0]                            aside_count;
  phase_end_e   [       PORTS-1:0]                            phase_end_state;
  logic         [       PORTS-1:0][TENANT_W-1:0]              phase_end_tenant;
  logic         [       PORTS-1:0]                            port_idle;
  logic         [       PORTS-1:0]                            port_held;
  logic         [       PORTS-1:0]                            port_quiet;
  logic         [       PORTS-1:0]                            in_flight;
  logic         [       PORTS-1:0]                            pass_start;
  logic         [       PORTS-1:0]                            cmd_empty;
  alloc_count_t [       PORTS-1:0][ TENANTS-1:0]              alloc_count;
  logic         [       PORTS-1:0][ TENANTS-1:0]              count_zero;
  logic         [       PORTS-1:0][ TENANTS-1:0]              count_add;
  logic         [       PORTS-1:0][ TENANTS-1:0]              count_sub;

  // Stage 0
  logic                                                       valid_s0;
  op_t                                                        op_s0;
  logic                                                       take_cmd_s0;
  logic                                                       take_phase_end_s0;
  logic                                                       phase_end_ready_s0;
  round_t                                                     round_after_s0;

  // Pipeline
  cal_count_t   [       PORTS-1:0]                            cal_queue_count;
  tag_entry_t   [       PORTS-1:0]                            entry_s2;
  logic                                                       valid_s2;
  op_t                                                        op_s2;
  logic                                                       valid_s6;
  op_t                                                        op_s6;
  logic                                                       charge_valid_s6;
  tag_t                                                       vtime_new_s6;
  logic                                                       valid_s7;
  op_t                                                        op_s7;
  decision_t                                                  decision_s7;
  cal_push_t                                                  push_s7;
  logic                                                       select_push_s7;
  logic         [       PORTS-1:0][         1:0]              cal_pushes;
  logic                                                       select_raise_s7;
  logic                                                       follow_s7;
  logic                                                       take_read_s7;
  logic                                                       take_empty_s7;
  round_t                                                     take_round_s7;
  logic                                                       round_end_s7;
  logic                                                       continue_s7;
  logic                                                       lookahead_s7;
  logic         [     ROUND_W-1:0]                            length_s7;
  logic         [WEIGHT_VAL_W-1:0]                            weight_s7;

  // ==========================================================================
  // Pass phase start, which clears the allocation counts of the port
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_pass_start
    assign pass_start[port] = seq_all_phase_start[port] && seq_all_phase[port] == PHASE_PASS;
  end

  // ==========================================================================
  // Stage 0
  // ==========================================================================

  ccd_tcont_inject u_inject (
      .tcs_inject_init_busy        (init_busy),
      .tcs_inject_port_s0          (port_s0),
      .tcs_inject_queue_count      (cal_queue_count),
      .tcs_inject_pass_valid_s0    (sla_tcs_op_valid),
      .tcs_inject_pass_s0          (sla_tcs_op),
      .tcs_inject_cmd_pending      (cmd_pending),
      .tcs_inject_cmd_empty        (cmd_empty),
      .tcs_inject_cmd_held         (cmd_held),
      .tcs_inject_cmd_round        (cmd_round),
      .tcs_inject_phase_state      (phase_end_state),
      .tcs_inject_phase_tenant     (phase_end_tenant),
      .tcs_inject_phase_ready_s0   (phase_end_ready_s0),
      .tcs_inject_round            (round_state),
      .tcs_inject_next_tcont       (next_tcont),
      .tcs_inject_answer_valid     (answer_valid),
      .tcs_inject_answer_tenant    (answer_tenant),
      .tcs_inject_answer_tcont     (answer_tcont),
      .inject_tcs_take_answer_s0   (take_answer_s0),
      .inject_tcs_valid_s0         (valid_s0),
      .inject_tcs_op_s0            (op_s0),
      .inject_tcs_take_cmd_s0      (take_cmd_s0),
      .inject_tcs_take_phase_end_s0(take_phase_end_s0),
      .inject_tcs_pass_ready_s0    (tcs_sla_op_ready),
      .inject_tcs_round_after_s0   (round_after_s0)
  );

  // ==========================================================================
  // Phase end
  // ==========================================================================

  ccd_tcont_phase_end u_phase_end (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcs_phase_cmd_valid     (tns_tcs_cmd_valid),
      .tcs_phase_cmd           (tns_tcs_cmd),
      .tcs_phase_port_s0       (port_s0),
      .tcs_phase_take_s0       (take_phase_end_s0),
      .tcs_phase_current_valid (current_valid),
      .tcs_phase_current_served(current_served),
      .tcs_phase_next_valid    (next_valid),
      .tcs_phase_select_pending(select_pending),
      .tcs_phase_aside_count   (aside_count),
      .tcs_phase_port_idle     (port_quiet),
      .phase_tcs_state         (phase_end_state),
      .phase_tcs_tenant        (phase_end_tenant),
      .phase_tcs_ready_s0      (phase_end_ready_s0),
      .phase_tcs_done          (tcs_tns_phase_done)
  );

  // ==========================================================================
  // Operation pipeline
  // ==========================================================================

  ccd_tcont_pipe u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tcs_pipe_cfg            (cfg_all_port),
      .tcs_pipe_init_busy      (init_busy),
      .tcs_pipe_init_index     (init_index),
      .tcs_pipe_valid_s0       (valid_s0),
      .tcs_pipe_op_s0          (op_s0),
      .tcs_pipe_vtime          (vtime),
      .tcs_pipe_weight_sum     (weight_sum),
      .tcs_pipe_next_valid     (next_valid),
      .tcs_pipe_next_finish    (next_finish),
      .tcs_pipe_select_pending (select_pending),
      .tcs_pipe_count_zero     (count_zero),
      .tcs_pipe_cal_ready      (cal_tcs_req_ready),
      .pipe_tcs_cal_valid      (tcs_cal_req_valid),
      .pipe_tcs_cal_req        (tcs_cal_req),
      .pipe_tcs_cal_may_raise  (tcs_cal_req_may_raise),
      .pipe_tcs_queue_count    (cal_queue_count),
      .pipe_tcs_aside_count    (aside_count),
      .pipe_tcs_in_flight      (in_flight),
      .pipe_tcs_entry_s2       (entry_s2),
      .pipe_tcs_valid_s2       (valid_s2),
      .pipe_tcs_op_s2          (op_s2),
      .pipe_tcs_valid_s6       (valid_s6),
      .pipe_tcs_op_s6          (op_s6),
      .pipe_tcs_charge_valid_s6(charge_valid_s6),
      .pipe_tcs_vtime_new_s6   (vtime_new_s6),
      .pipe_tcs_valid_s7       (valid_s7),
      .pipe_tcs_op_s7          (op_s7),
      .pipe_tcs_decision_s7    (decision_s7),
      .pipe_tcs_push_s7        (push_s7),
      .pipe_tcs_pushes         (cal_pushes),
      .pipe_tcs_select_push_s7 (select_push_s7),
      .pipe_tcs_select_raise_s7(select_raise_s7),
      .pipe_tcs_follow_s7      (follow_s7),
      .pipe_tcs_take_read_s7   (take_read_s7),
      .pipe_tcs_take_empty_s7  (take_empty_s7),
      .pipe_tcs_take_round_s7  (take_round_s7),
      .pipe_tcs_round_end_s7   (round_end_s7),
      .pipe_tcs_continue_s7    (continue_s7),
      .pipe_tcs_lookahead_s7   (lookahead_s7),
      .pipe_tcs_length_s7      (length_s7),
      .pipe_tcs_weight_s7      (weight_s7)
  );

  // ==========================================================================
  // Per port state
  // ==========================================================================

  ccd_tcont_state u_state (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tcs_state_cfg            (cfg_all_port),
      .tcs_state_occupied       (cal_tcs_occupied),
      .tcs_state_cmd_valid      (tns_tcs_cmd_valid),
      .tcs_state_cmd            (tns_tcs_cmd),
      .tcs_state_valid_s0       (valid_s0),
      .tcs_state_op_s0          (op_s0),
      .tcs_state_take_cmd_s0    (take_cmd_s0),
      .tcs_state_round_after_s0 (round_after_s0),
      .tcs_state_valid_s2       (valid_s2),
      .tcs_state_op_s2          (op_s2),
      .tcs_state_entry_s2       (entry_s2),
      .tcs_state_valid_s6       (valid_s6),
      .tcs_state_op_s6          (op_s6),
      .tcs_state_charge_valid_s6(charge_valid_s6),
      .tcs_state_vtime_new_s6   (vtime_new_s6),
      .tcs_state_valid_s7       (valid_s7),
      .tcs_state_op_s7          (op_s7),
      .tcs_state_decision_s7    (decision_s7),
      .tcs_state_pushes         (cal_pushes),
      .tcs_state_select_push_s7 (select_push_s7),
      .tcs_state_select_raise_s7(select_raise_s7),
      .tcs_state_follow_s7      (follow_s7),
      .tcs_state_take_round_s7  (take_round_s7),
      .tcs_state_round_end_s7   (round_end_s7),
      .tcs_state_continue_s7    (continue_s7),
      .tcs_state_lookahead_s7   (lookahead_s7),
      .tcs_state_length_s7      (length_s7),
      .tcs_state_weight_s7      (weight_s7),
      .tcs_state_resp_valid     (resp_valid_r),
      .tcs_state_resp           (resp_r),
      .tcs_state_in_flight      (in_flight),
      .tcs_state_pass_start     (pass_start),
      .tcs_state_take_empty_s7  (take_empty_s7),
      .state_tcs_vtime          (vtime),
      .state_tcs_weight_sum     (weight_sum),
      .state_tcs_select_raise   (select_raise),
      .state_tcs_round          (round_state),
      .state_tcs_current_valid  (current_valid),
      .state_tcs_current_served (current_served),
      .state_tcs_current        (tcs_tns_current),
      .state_tcs_next_valid     (next_valid),
      .state_tcs_next_tcont     (next_tcont),
      .state_tcs_next_finish    (next_finish),
      .state_tcs_select_pending (select_pending),
      .state_tcs_backlogged     (tcs_tns_backlogged),
      .state_tcs_cmd_pending    (cmd_pending),
      .state_tcs_cmd_held       (cmd_held),
      .state_tcs_cmd_round      (cmd_round),
      .state_tcs_outstanding    (outstanding),
      .state_tcs_port_idle      (port_idle),
      .state_tcs_port_held      (port_held),
      .state_tcs_alloc_count    (alloc_count),
      .state_tcs_count_zero     (count_zero),
      .state_tcs_count_add      (count_add),
      .state_tcs_count_sub      (count_sub),
      .state_tcs_cmd_empty      (cmd_empty)
  );

  // ==========================================================================
  // Exports
  // ==========================================================================

  // With nothing held, no answer and no phase end, stage 0 can take only a
  // pass update for the port, so the idle export reads the pass handshake
  // instead of the whole stage-0 choice. It equals port_quiet with the phase
  // end idle, and keeps the tenant scheduler's port budget off stage 0.
  for (genvar port = 0; port < PORTS; port++) begin : g_export
    assign port_quiet[port]   = port_idle[port] && !answer_valid[port];
    assign tcs_tns_idle[port] = !port_held[port] && !answer_valid[port] &&
                                phase_end_state[port] == PHASE_END_IDLE &&
                                !(tcs_sla_op_ready && port_s0 == PORT_W'(port));
  end

  assign tcs_tns_cmd_ready      = ~cmd_pending;
  assign tcs_tns_current_valid  = current_valid;
  assign tcs_tns_next_valid     = next_valid;
  assign tcs_tns_next_tcont     = next_tcont;
  assign tcs_tns_select_pending = select_pending;
  assign tcs_tns_count_zero     = count_zero;

  // Read only by the bound checker
  logic unused_checked;
  assign unused_checked = ^{cal_queue_count, select_raise, outstanding, push_s7, alloc_count,
                           count_add, count_sub, take_read_s7};

endmodule
