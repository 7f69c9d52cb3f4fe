// ============================================================================
// ccd_tcont_sched_tb.sv  Pass updates and rounds of the T-CONT scheduler
// ============================================================================

module ccd_tcont_sched_tb;

  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_sched_model_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int Port = 5;
  localparam int Tconts = 64;
  localparam int Passes = 12;

  logic clk;
  logic rst_n;
  logic [PORT_W-1:0] seq_wheel_port;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_wheel_port <= '0;
    else seq_wheel_port <= seq_wheel_port + 1'b1;
  end

  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  phase_e        [PORTS-1:0]                           seq_all_phase;
  logic          [PORTS-1:0]                           seq_all_phase_start;
  port_cfg_t     [PORTS-1:0]                           cfg_all_port;
  logic                                                sla_tcs_op_valid;
  logic                                                tcs_sla_op_ready;
  pass_op_t                                            sla_tcs_op;
  logic          [PORTS-1:0]                           tcs_cal_req_valid;
  logic          [PORTS-1:0]                           cal_tcs_req_ready;
  cal_req_t      [PORTS-1:0]                           tcs_cal_req;
  logic          [PORTS-1:0]                           tcs_cal_req_may_raise;
  logic                                                cal_tcs_resp_valid;
  cal_resp_t                                           cal_tcs_resp;
  logic          [PORTS-1:0][TENANTS-1:0]              cal_tcs_occupied;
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
  logic                                                tcs_seq_init_done;

  ccd_tcont_sched u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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

  // ==========================================================================
  // Allocation counts against the calendar entries of each read
  // ==========================================================================

  logic [PORTS-1:0][TCONTS-1:0] has_flags;

  always_comb begin
    has_flags = '0;
    for (int i = 0; i < TCONTS; i++) has_flags[Port][i] = tcont_has[i];
  end

  ccd_alloc_count_sva u_alloc_count_sva (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_all_phase     (seq_all_phase),
      .tcont_has         (has_flags),
      .tcs_cal_req_valid (tcs_cal_req_valid),
      .cal_tcs_req_ready (cal_tcs_req_ready),
      .tcs_cal_req       (tcs_cal_req),
      .cal_tcs_resp_valid(cal_tcs_resp_valid),
      .cal_tcs_resp      (cal_tcs_resp),
      .tns_tcs_cmd_valid (tns_tcs_cmd_valid),
      .tns_tcs_cmd       (tns_tcs_cmd),
      .take_read_s7      (u_dut.take_read_s7),
      .port_s7           (u_dut.op_s7.port),
      .tenant_s7         (u_dut.op_s7.tenant),
      .alloc_count       (u_dut.alloc_count)
  );

  // ==========================================================================
  // Behavioural calendar, every request compared with the model's
  // ==========================================================================

  model_port            model;
  model_tenant_calendar calendar      [TENANTS];
  int                   errors;
  int                   checks;
  int                   request_index;

  // Marks the model's requests made since the last call, a select among
  // them being the spent one of a take
  function automatic void sync_spent(bit spent_select);
    for (int n = spent_expected.size(); n < model.requests.size(); n++) begin
      spent_expected.push_back(spent_select && model.requests[n].op == MODEL_SELECT);
    end
  endfunction

  function automatic void compare_request(cal_req_t request, bit may_raise);
    model_cal_req_t expected;
    bit keyed;
    sync_spent(1'b0);
    if (model.requests.size() == 0) begin
      $display("ERROR: calendar request %0d op %0d tenant %0d tcont %0d not in the model",
               request_index, request.op, request.tenant, request.tcont);
      errors++;
      return;
    end
    expected = model.requests.pop_front();
    keyed = (expected.op == MODEL_INSERT || expected.op == MODEL_REINSERT);
    checks++;
    if (request.spent != spent_expected.pop_front()) begin
      $display("ERROR: request %0d op %0d tenant %0d: spent %0d, expected the other", request_index,
               request.op, request.tenant, request.spent);
      errors++;
    end
    checks++;
    if (int'(request.op) != int'(expected.op) || int'(request.tenant) != expected.tenant ||
        int'(request.port) != Port ||
        (expected.op != MODEL_SELECT && int'(request.tcont) != expected.tcont) ||
        (keyed && (request.key_start != expected.start || request.key_finish != expected.finish)) ||
        ((keyed || expected.op == MODEL_SELECT) && request.vtime != expected.vtime) ||
        may_raise != expected.may_raise || request.late != expected.late) begin
      $display(
          "ERROR: request %0d: op %0d t %0d i %0d s %h f %h v %h r %0d l %0d, model op %0d t %0d i %0d s %h f %h v %h r %0d l %0d",
          request_index, request.op, request.tenant, request.tcont, request.key_start,
          request.key_finish, request.vtime, may_raise, request.late, expected.op, expected.tenant,
          expected.tcont, expected.start, expected.finish, expected.vtime, expected.may_raise,
          expected.late);
      errors++;
    end
    if (request.late) late_requests++;
    request_index++;
  endfunction

  // Requests are carried out when taken, in the order of their port, and
  // answered later in that order, one answer per cycle. A select with the
  // budget spent answers each T-CONT without an allocation as set aside and
  // goes on, one answer per link.
  cal_resp_t answers     [$];
  int        answer_due  [$];
  int        ready_stall;
  bit        tcont_has   [2**TCONT_W];
  int        aside_answers;
  int        late_requests;
  bit        spent_expected[$];
  bit        passes_sent;

  function automatic void carry_out(cal_req_t request, bit may_raise);
    cal_resp_t answer;
    mtag_t     vtime_value;
    int        chosen;
    int        due;
    due = cycle;
    answer        = '0;
    answer.op     = request.op;
    answer.port   = request.port;
    answer.tenant = request.tenant;
    answer.tcont  = request.tcont;
    answer.vtime  = request.vtime;
    case (request.op)
      // An insert unlinks the T-CONT from whatever tenant's calendar holds it
      CAL_INSERT: begin
        foreach (calendar[tenant]) void'(calendar[tenant].remove(int'(request.tcont)));
        if (request.late) begin
          calendar[request.tenant].insert_late(int'(request.tcont), request.key_start,
                                               request.key_finish);
        end else begin
          calendar[request.tenant].insert(int'(request.tcont), request.key_start,
                                          request.key_finish, request.vtime);
        end
      end
      CAL_REMOVE: void'(calendar[request.tenant].remove(int'(request.tcont)));
      CAL_REINSERT: begin
        calendar[request.tenant].reinsert(int'(request.tcont), request.key_start,
                                          request.key_finish, request.vtime);
      end
      default: begin
        vtime_value = request.vtime;
        forever begin
          answer.found = calendar[request.tenant].select_entry(vtime_value, may_raise, chosen);
          answer.tcont = (chosen >= 0) ? TCONT_W'(chosen) : '0;
          if (chosen >= 0) begin
            answer.key_start  = calendar[request.tenant].start[chosen];
            answer.key_finish = calendar[request.tenant].finish[chosen];
          end
          answer.vtime = vtime_value;
          answer.aside = request.spent && chosen >= 0 && !tcont_has[chosen];
          answer.has   = chosen >= 0 && tcont_has[chosen];
          if (!answer.aside) break;
          aside_answers++;
          due += $urandom_range(12, 8);
          answers.push_back(answer);
          answer_due.push_back(due);
        end
      end
    endcase
    due += (request.op == CAL_SELECT) ? $urandom_range(30, 2) : $urandom_range(4, 1);
    answers.push_back(answer);
    answer_due.push_back(due);
  endfunction

  always @(posedge clk) begin
    cal_tcs_resp_valid <= 1'b0;
    if (!rst_n) begin
      cal_tcs_req_ready <= '0;
      answers.delete();
      answer_due.delete();
      ready_stall = 0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (tcs_cal_req_valid[port] && cal_tcs_req_ready[port]) begin
          if (port != Port) begin
            $display("ERROR: request on port %0d, only port %0d is used", port, Port);
            errors++;
          end
          compare_request(tcs_cal_req[port], tcs_cal_req_may_raise[port]);
          carry_out(tcs_cal_req[port], tcs_cal_req_may_raise[port]);
        end
      end
      if (answers.size() != 0 && cycle >= answer_due[0]) begin
        cal_tcs_resp_valid <= 1'b1;
        cal_tcs_resp <= answers.pop_front();
        void'(answer_due.pop_front());
      end

      // Ready is drawn per port and never looks at valid. Stalls of up to
      // 60 cycles fill the port's queue, so that its operations must wait.
      // While pass updates are sent, ready stays high, because the calendar
      // runs no select of the port then and takes its requests as they come.
      if (ready_stall > 0) ready_stall--;
      else if ($urandom_range(199, 0) == 0) ready_stall = $urandom_range(60, 10);
      for (int port = 0; port < PORTS; port++) begin
        cal_tcs_req_ready[port] <= passes_sent || (ready_stall == 0 && $urandom_range(2, 0) != 0);
      end
      cal_tcs_occupied <= '0;
      for (int t = 0; t < TENANTS; t++) cal_tcs_occupied[Port][t] <= calendar[t].occupied();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int pass_taken;
  int phase_done_count;
  int queue_full_slots;
  always @(posedge clk) begin
    if (sla_tcs_op_valid && tcs_sla_op_ready) pass_taken++;
    if (tcs_tns_phase_done[Port]) phase_done_count++;
    if (seq_wheel_port == PORT_W'(Port) && sla_tcs_op_valid && !tcs_sla_op_ready &&
        !u_dut.cmd_pending[Port])
      queue_full_slots++;
  end

  typedef struct {
    int tenant;
    int weight_na;
    int weight_be;
    int na;
    int be;
    bit leave;
  } pass_plan_t;

  // A visit with alloc set gave its T-CONT a guaranteed allocation
  task automatic send_pass(int i, pass_plan_t entry, bit alloc = 1'b0);
    pass_op_t op;
    int taken;
    op = '0;
    op.port = PORT_W'(Port);
    op.tcont = TCONT_W'(i);
    op.tenant = TENANT_W'(entry.tenant);
    op.weight_na = WEIGHT_W'(entry.weight_na);
    op.weight_be = WEIGHT_W'(entry.weight_be);
    op.na = SURPLUS_W'(entry.na);
    op.be = SURPLUS_W'(entry.be);
    op.leave = entry.leave;
    op.onu = ONU_W'(i % 7);
    op.profile = PROFILE_W'(i % 4);
    op.alloc_id = ALLOC_ID_W'(i);
    op.alloc = alloc;
    if (alloc) tcont_has[i] = 1'b1;
    model.pass(i, entry.leave, entry.tenant, entry.na, entry.be, entry.weight_na, entry.weight_be,
               i % 7, i % 4);
    @(negedge clk);
    passes_sent = 1'b1;
    taken = pass_taken;
    sla_tcs_op_valid = 1'b1;
    sla_tcs_op = op;
    while (pass_taken == taken) @(negedge clk);
    sla_tcs_op_valid = 1'b0;
  endtask

  // A command is sent when the T-CONT scheduler has finished the last one
  task automatic send_command(sched_op_e op, int tenant, int words, bit end_round,
                              sched_take_e take = TAKE_NONE, bit spent = 1'b0,
                              bit wait_idle = 1'b1);
    @(negedge clk);
    while (wait_idle && !tcs_tns_idle[Port]) @(negedge clk);
    tns_tcs_cmd_valid = 1'b1;
    tns_tcs_cmd = '{
        op: op,
        port: PORT_W'(Port),
        tenant: TENANT_W'(tenant),
        words: WORD_W'(words),
        end_round: end_round,
        take: take,
        spent: spent
    };
    @(negedge clk);
    tns_tcs_cmd_valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Start of a pass phase: the allocation flags and counts of the port clear
  task automatic pass_start();
    @(negedge clk);
    foreach (tcont_has[i]) tcont_has[i] = 1'b0;
    seq_all_phase[Port] = PHASE_PASS;
    seq_all_phase_start[Port] = 1'b1;
    @(negedge clk);
    seq_all_phase_start[Port] = 1'b0;
  endtask

  task automatic wait_quiet();
    repeat (4) @(negedge clk);
    while (!tcs_tns_idle[Port]) @(negedge clk);
    passes_sent = 1'b0;
  endtask

  task automatic check_state(string where);
    for (int t = 0; t < TENANTS; t++) begin
      checks++;
      if (u_dut.vtime[Port][t] != model.v[t] || int'(u_dut.weight_sum[Port][t]) != model.total_weight[t]) begin
        $display("ERROR: %s tenant %0d v %h W %0d, model %h %0d", where, t, u_dut.vtime[Port][t],
                 u_dut.weight_sum[Port][t], model.v[t], model.total_weight[t]);
        errors++;
      end
      checks++;
      if (tcs_tns_current_valid[Port][t] != (model.current[t] >= 0) ||
          (model.current[t] >= 0 &&
           (int'(tcs_tns_current[Port][t].tcont) != model.current[t] ||
            int'(tcs_tns_current[Port][t].round_left) != model.round_left[t]))) begin
        $display("ERROR: %s tenant %0d current %0d %0d R %0d, model %0d R %0d", where, t,
                 tcs_tns_current_valid[Port][t], tcs_tns_current[Port][t].tcont,
                 tcs_tns_current[Port][t].round_left, model.current[t], model.round_left[t]);
        errors++;
      end
    end
    if (model.requests.size() != 0) begin
      $display("ERROR: %s: %0d model requests not issued", where, model.requests.size());
      errors++;
      model.requests.delete();
    end
  endtask

  // Model side of the commands
  function automatic void model_promote(int t);
    int i;
    i = model.next[t];
    model.next[t] = -1;
    model.current[t] = i;
    model.start_round(t);
  endfunction

  function automatic void model_dispatch(int t, int q, bit end_round);
    int i;
    int cut;
    i   = model.current[t];
    cut = (q < model.na[i]) ? q : model.na[i];
    model.na[i] -= cut;
    model.be[i] -= q - cut;
    model.served[t] += q;
    model.round_left[t] -= q;
    model.v[t] = model.v[t] + model_inc(q, model.total_weight[t]);
    tcont_has[i] = 1'b1;
    if (end_round) model.end_round(t, 0);
  endfunction

  // Set-asides of the port in the order in which they were made
  int aside_order[$];

  function automatic void model_aside(int t, int i);
    model.aside[t].push_back(i);
    aside_order.push_back(i);
    model.total_weight[t] -= model.wc(i);
  endfunction

  // The close in the order of its passes over the port: rounds that
  // received words, next T-CONTs, unserved current T-CONTs, then the port's
  // set-asides from the last to the first
  int closed_unserved;
  int closed_next;
  int closed_aside;

  function automatic void model_end_phase();
    for (int t = 0; t < TENANTS; t++) begin
      if (model.current[t] >= 0 && model.served[t] > 0) model.end_round(t, 1);
    end
    for (int t = 0; t < TENANTS; t++) begin
      if (model.next[t] >= 0) begin
        model.insert_late(model.next[t], t);
        model.next[t] = -1;
        closed_next++;
      end
    end
    for (int t = 0; t < TENANTS; t++) begin
      if (model.current[t] >= 0) begin
        model.insert_late(model.current[t], t);
        model.current[t] = -1;
        closed_unserved++;
      end
    end
    while (aside_order.size() != 0) begin
      int i;
      int t;
      i = aside_order.pop_back();
      t = model.tenant_of[i];
      model.insert_late(i, t);
      model.total_weight[t] += model.wc(i);
      closed_aside++;
    end
    for (int t = 0; t < TENANTS; t++) model.aside[t].delete();
  endfunction

  pass_plan_t plan      [Tconts];
  bit         plan_alloc[Tconts];

  function automatic void plan_pass(int pass_index);
    for (int i = 0; i < Tconts; i++) begin
      plan_alloc[i] = $urandom_range(2, 0) == 0;
      if (pass_index == 0) begin
        plan[i] = '{
            tenant: $urandom_range(3, 0),
            weight_na: $urandom_range(63, 0),
            weight_be: $urandom_range(63, 0),
            na: 0,
            be: 0,
            leave: 0
        };
      end
      case ($urandom_range(
          9, 0
      ))
        0: plan[i].leave = 1;
        1: plan[i].tenant = $urandom_range(3, 0);
        2: plan[i].weight_na = $urandom_range(63, 0);
        3: plan[i].weight_be = $urandom_range(63, 0);
        default: plan[i].leave = 0;
      endcase
      case ($urandom_range(
          3, 0
      ))
        0: begin
          plan[i].na = 0;
          plan[i].be = 0;
        end
        1: begin
          plan[i].na = $urandom_range(300, 16);
          plan[i].be = 0;
        end
        default: begin
          plan[i].na = $urandom_range(600, 0);
          plan[i].be = $urandom_range(600, 16);
        end
      endcase
    end
  endfunction

  // Take that follows a round end: the model does it when the round does not
  // continue, as the T-CONT scheduler must
  function automatic sched_take_e pick_take(int t);
    if (model.next[t] < 0) return ($urandom_range(1, 0) == 0) ? TAKE_SELECT : TAKE_NONE;
    case ($urandom_range(
        3, 0
    ))
      0: return TAKE_NONE;
      1: return TAKE_SET_ASIDE;
      default: return TAKE_PROMOTE;
    endcase
  endfunction

  // Calendar entries of tenant t that hold an allocation, as the allocation
  // count of the T-CONT scheduler should give them
  function automatic int model_count(int t);
    int entries;
    entries = 0;
    foreach (model.cal[t].ready.key[i]) if (tcont_has[i]) entries++;
    foreach (model.cal[t].waiting.key[i]) if (tcont_has[i]) entries++;
    return entries;
  endfunction

  int zero_answers;
  int zero_kept;
  int zero_after_aside;

  // A set-aside or spent select on a zero count is answered at once: nothing
  // is set aside, nothing is asked of the calendar and the next T-CONT stays
  function automatic bit model_zero(int t);
    if (model_count(t) != 0) return 1'b0;
    zero_answers++;
    if (model.next[t] >= 0) zero_kept++;
    if (model.aside[t].size() != 0) zero_after_aside++;
    return 1'b1;
  endfunction

  // Set-aside of the next T-CONT and the spent select after it
  function automatic void model_set_aside(int t);
    if (model_zero(t)) return;
    model_aside(t, model.next[t]);
    model.next[t] = -1;
    model.next[t] = model_spent_select(t);
  endfunction

  // One select with the budget spent: each T-CONT without an allocation on
  // its way is set aside, and the first with one is the answer
  function automatic int model_spent_select(int t);
    int i;
    if (model_zero(t)) return -1;
    i = model.select_next(t);
    while (i >= 0 && !tcont_has[i]) begin
      model_aside(t, i);
      if (!model.cal[t].select_entry(model.v[t], 1'b1, i)) i = -1;
    end
    return i;
  endfunction

  function automatic void model_follow(int t, sched_take_e take);
    if (model.current[t] >= 0) return;
    unique case (take)
      TAKE_PROMOTE: model_promote(t);
      TAKE_SET_ASIDE: model_set_aside(t);
      TAKE_SELECT: model.next[t] = model_spent_select(t);
      default: ;
    endcase
  endfunction

  // Rounds of tenant t: promote, dispatch to the end of each round with a
  // random take after it, and occasionally set the next T-CONT aside
  task automatic run_rounds(int t, int rounds);
    int q;
    bit finish;
    bit spent;
    sched_take_e take;
    for (int r = 0; r < rounds; r++) begin
      if (model.current[t] < 0) begin
        if (model.next[t] < 0) begin
          if (!model.cal[t].occupied()) return;
          spent = 1'($urandom_range(1, 0));
          model.next[t] = spent ? model_spent_select(t) : model.select_next(t);
          sync_spent(spent);
          send_command(SCHED_SELECT, t, 0, 0, TAKE_NONE, spent);
          wait_quiet();
          if (model.next[t] < 0) return;
        end
        if ($urandom_range(5, 0) == 0) begin
          model_set_aside(t);
          sync_spent(1'b1);
          send_command(SCHED_SET_ASIDE, t, 0, 0);
          wait_quiet();
          continue;
        end
        model_promote(t);
        send_command(SCHED_PROMOTE, t, 0, 0);
        wait_quiet();
        check_state("promote");
      end
      while (model.current[t] >= 0) begin
        q = (model.round_left[t] < 48) ? model.round_left[t] : $urandom_range(48, 16);
        if (model.round_left[t] - q > 0 && model.round_left[t] - q < 16) q = model.round_left[t];
        finish = (model.round_left[t] == q) || ($urandom_range(7, 0) == 0);
        take   = finish ? pick_take(t) : TAKE_NONE;
        model_dispatch(t, q, finish);
        sync_spent(1'b0);
        model_follow(t, take);
        sync_spent(take == TAKE_SET_ASIDE || take == TAKE_SELECT);
        send_command(SCHED_DISPATCH, t, q, finish, take);
        if (finish) wait_quiet();
      end
      check_state("round end");
    end
  endtask

  // One whole round of the current T-CONT of tenant t in chunks of 40 words,
  // then the given take
  task automatic serve_round(int t, sched_take_e take);
    int q;
    bit finish;
    finish = 1'b0;
    while (!finish) begin
      q = (model.round_left[t] < 40) ? model.round_left[t] : 40;
      if (model.round_left[t] - q > 0 && model.round_left[t] - q < 16) q = model.round_left[t];
      finish = model.round_left[t] == q;
      model_dispatch(t, q, finish);
      if (finish) model_follow(t, take);
      send_command(SCHED_DISPATCH, t, q, finish, finish ? take : TAKE_NONE);
    end
    wait_quiet();
    check_state("window round");
  endtask

  // Start tags moved both ways by the window of the next pass update. In
  // tenant 5, T-CONT 100 (weight 64) is set aside while T-CONT 101 (weight
  // 1) runs two rounds of 1,000 words, so 100 comes back owed more than a
  // frame at weight 64. In tenant 6, T-CONT 110 runs a round at its
  // non-assured weight 1 against a total weight of 65 and then has only
  // best-effort words at weight 64, so it is ahead by more than a frame.
  task automatic window_case();
    pass_plan_t entry;
    mtag_t      window;
    int         previous;
    int         low_before;
    int         high_before;

    cfg_all_port[Port].max_alloc = 16'd1000;
    model.max_alloc = 1000;
    // The set-aside's select is made with the budget spent, so 101 must hold
    // an allocation to be found rather than set aside
    pass_start();
    entry = '{tenant: 5, weight_na: 63, weight_be: 63, na: 600, be: 0, leave: 0};
    send_pass(100, entry);
    entry = '{tenant: 5, weight_na: 0, weight_be: 0, na: 5000, be: 0, leave: 0};
    send_pass(101, entry, 1'b1);
    entry = '{tenant: 6, weight_na: 0, weight_be: 63, na: 1000, be: 400, leave: 0};
    send_pass(110, entry);
    entry = '{tenant: 6, weight_na: 63, weight_be: 63, na: 5000, be: 0, leave: 0};
    send_pass(111, entry);
    wait_quiet();
    check_state("window setup");

    // Tenant 5: select 100, set it aside, run 101
    seq_all_phase[Port] = PHASE_SURPLUS;
    model.next[5] = model.select_next(5);
    send_command(SCHED_SELECT, 5, 0, 0);
    wait_quiet();
    model_set_aside(5);
    sync_spent(1'b1);
    send_command(SCHED_SET_ASIDE, 5, 0, 0);
    wait_quiet();
    model_promote(5);
    send_command(SCHED_PROMOTE, 5, 0, 0);
    wait_quiet();
    serve_round(5, TAKE_NONE);
    if (model.current[5] >= 0) serve_round(5, TAKE_NONE);

    // Tenant 6: 111 first by finish tag, then 110
    model.next[6] = model.select_next(6);
    send_command(SCHED_SELECT, 6, 0, 0);
    wait_quiet();
    model_promote(6);
    send_command(SCHED_PROMOTE, 6, 0, 0);
    wait_quiet();
    serve_round(6, (model.next[6] >= 0) ? TAKE_PROMOTE : TAKE_NONE);
    if (model.current[6] >= 0) serve_round(6, TAKE_NONE);

    previous = phase_done_count;
    model_end_phase();
    send_command(SCHED_END_PHASE, 0, 0, 0);
    while (phase_done_count == previous) @(negedge clk);
    wait_quiet();
    check_state("window phase end");

    // Both are outside the window before the pass update
    window = model_inc(ModelFrameWords, 64);
    checks++;
    if (!mlt(model.s[100], model.v[5] - window) || !mlt(model.v[6] + window, model.s[110])) begin
      $display("ERROR: window case not reached: s[100] %h v[5] %h, s[110] %h v[6] %h, d %h",
               model.s[100], model.v[5], model.s[110], model.v[6], window);
      errors++;
    end

    low_before = model.count_window_low;
    high_before = model.count_window_high;
    pass_start();
    entry = '{tenant: 5, weight_na: 63, weight_be: 63, na: 600, be: 0, leave: 0};
    send_pass(100, entry);
    entry = '{tenant: 6, weight_na: 0, weight_be: 63, na: 0, be: 400, leave: 0};
    send_pass(110, entry);
    wait_quiet();
    check_state("window pass");

    // The keys of both inserts were compared with the model's
    checks++;
    if (model.count_window_low != low_before + 1 || model.count_window_high != high_before + 1 ||
        model.s[100] != model.v[5] - window || model.s[110] != model.v[6] + window) begin
      $display("ERROR: window moves low %0d high %0d, s[100] %h v[5] %h, s[110] %h v[6] %h",
               model.count_window_low - low_before, model.count_window_high - high_before,
               model.s[100], model.v[5], model.s[110], model.v[6]);
      errors++;
    end
  endtask

  // A close that puts back T-CONTs of every kind. Tenant 8 selects 200,
  // sets it aside, and its spent select sets aside 201 and 202 before it
  // finds 203, which is promoted unserved with 204 as its next T-CONT.
  // Tenant 9's spent select sets 210 aside and takes 211 unserved. Tenant
  // 10 ends the phase in the middle of a round of 220. Weights fall from
  // 220 to 204 and 211, so the finish tags rise in that order.
  task automatic close_case();
    pass_plan_t entry;
    int         previous;
    int         tconts   [8] = '{200, 201, 202, 203, 204, 210, 211, 220};
    int         tenants  [8] = '{8, 8, 8, 8, 8, 9, 9, 10};
    int         weights  [8] = '{63, 47, 31, 15, 7, 63, 31, 63};
    bit         alloc    [8] = '{0, 0, 0, 1, 1, 0, 1, 1};
    int         order_8  [5] = '{200, 201, 202, 203, 204};
    int         order_9  [2] = '{210, 211};

    cfg_all_port[Port].max_alloc = 16'd200;
    model.max_alloc = 200;
    pass_start();
    foreach (tconts[n]) begin
      entry = '{
          tenant: tenants[n],
          weight_na: weights[n],
          weight_be: weights[n],
          na: 400,
          be: 0,
          leave: 0
      };
      send_pass(tconts[n], entry, alloc[n]);
    end
    wait_quiet();
    check_state("close setup");

    seq_all_phase[Port] = PHASE_SURPLUS;
    model.next[8] = model.select_next(8);
    send_command(SCHED_SELECT, 8, 0, 0);
    wait_quiet();
    model_set_aside(8);
    sync_spent(1'b1);
    send_command(SCHED_SET_ASIDE, 8, 0, 0);
    wait_quiet();
    model_promote(8);
    send_command(SCHED_PROMOTE, 8, 0, 0);
    wait_quiet();
    check_state("close tenant 8");

    model.next[9] = model_spent_select(9);
    sync_spent(1'b1);
    send_command(SCHED_SELECT, 9, 0, 0, TAKE_NONE, 1'b1);
    wait_quiet();
    model_promote(9);
    send_command(SCHED_PROMOTE, 9, 0, 0);
    wait_quiet();
    check_state("close tenant 9");

    model.next[10] = model.select_next(10);
    send_command(SCHED_SELECT, 10, 0, 0);
    wait_quiet();
    model_promote(10);
    send_command(SCHED_PROMOTE, 10, 0, 0);
    wait_quiet();
    model_dispatch(10, 40, 1'b0);
    send_command(SCHED_DISPATCH, 10, 40, 0);
    wait_quiet();
    check_state("close tenant 10");

    checks++;
    if (model.current[8] != 203 || model.next[8] != 204 || model.current[9] != 211 ||
        model.next[9] >= 0 || aside_order.size() != 4 || model.current[10] != 220) begin
      $display("ERROR: close case not reached: current %0d %0d %0d next %0d %0d, %0d set aside",
               model.current[8], model.current[9], model.current[10], model.next[8], model.next[9],
               aside_order.size());
      errors++;
    end

    previous = phase_done_count;
    model_end_phase();
    send_command(SCHED_END_PHASE, 0, 0, 0);
    while (phase_done_count == previous) @(negedge clk);
    wait_quiet();
    check_state("close");

    // Both late lists begin in the order in which the phase took the
    // T-CONTs out, as the calendar filed the requests of the close
    checks++;
    if (calendar[8].ready.late.size() != 5 || calendar[9].ready.late.size() != 2) begin
      $display("ERROR: close late lists hold %0d and %0d entries", calendar[8].ready.late.size(),
               calendar[9].ready.late.size());
      errors++;
    end else begin
      foreach (order_8[n]) begin
        if (calendar[8].ready.late[n] != order_8[n]) begin
          $display("ERROR: tenant 8 late entry %0d is %0d, expected %0d", n,
                   calendar[8].ready.late[n], order_8[n]);
          errors++;
        end
      end
      foreach (order_9[n]) begin
        if (calendar[9].ready.late[n] != order_9[n]) begin
          $display("ERROR: tenant 9 late entry %0d is %0d, expected %0d", n,
                   calendar[9].ready.late[n], order_9[n]);
          errors++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int previous;
    errors = 0;
    checks = 0;
    request_index = 0;
    aside_answers = 0;
    void'($urandom(32'd5150));
    rst_n = 1'b0;
    sla_tcs_op_valid = 1'b0;
    sla_tcs_op = '0;
    tns_tcs_cmd_valid = 1'b0;
    tns_tcs_cmd = '0;
    seq_all_phase = '{default: PHASE_IDLE};
    seq_all_phase_start = '0;
    cfg_all_port = '0;
    cfg_all_port[Port] = '{
        poll_budget: 4,
        poll_interval: 16,
        max_alloc: 16'd200,
        grain: 16'd64
    };
    model = new();
    model.max_alloc = 200;
    foreach (calendar[t]) calendar[t] = new();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!tcs_seq_init_done) @(negedge clk);

    for (int pass_index = 0; pass_index < Passes; pass_index++) begin
      plan_pass(pass_index);
      pass_start();
      for (int i = 0; i < Tconts; i++) send_pass(i, plan[i], plan_alloc[i]);
      wait_quiet();
      check_state("pass");

      // Weight of the head T-CONT of tenant 0 raised from 1 to 64
      if (pass_index == 4) begin
        int head;
        head = -1;
        if (model.cal[0].ready.find_first()) head = model.cal[0].ready.head();
        if (head >= 0) begin
          pass_plan_t entry;
          entry = '{tenant: 0, weight_na: 0, weight_be: 0, na: 400, be: 100, leave: 0};
          send_pass(head, entry);
          entry.weight_na = 63;
          send_pass(head, entry);
          wait_quiet();
          check_state("weight raise");
          plan[head] = entry;
        end else begin
          $display("ERROR: tenant 0 had no head entry for the weight raise");
          errors++;
        end
      end

      seq_all_phase[Port] = PHASE_SURPLUS;
      for (int t = 0; t < 4; t++) run_rounds(t, $urandom_range(6, 1));
      previous = phase_done_count;
      model_end_phase();
      send_command(SCHED_END_PHASE, 0, 0, 0);
      while (phase_done_count == previous) @(negedge clk);
      wait_quiet();
      check_state("end of phase");
    end

    $display("window moves in the random passes: %0d down, %0d up", model.count_window_low,
             model.count_window_high);
    window_case();
    close_case();

    // Every kind of T-CONT that the close puts back
    checks++;
    if (closed_next == 0 || closed_unserved == 0 || closed_aside == 0 || late_requests == 0) begin
      $display("ERROR: close put back %0d next, %0d unserved and %0d set-aside T-CONTs, %0d late",
               closed_next, closed_unserved, closed_aside, late_requests);
      errors++;
    end
    $display("close: %0d next, %0d unserved current and %0d set-aside T-CONTs, %0d late requests",
             closed_next, closed_unserved, closed_aside, late_requests);

    // Round-end rule and the look-ahead selection
    checks++;
    if (model.count_continue == 0 || model.count_lookahead_hold == 0) begin
      $display("ERROR: no continued round (%0d) or held look-ahead selection (%0d)",
               model.count_continue, model.count_lookahead_hold);
      errors++;
    end
    $display("continued rounds %0d, look-ahead selections that could not raise v %0d",
             model.count_continue, model.count_lookahead_hold);

    // A pass update pushes at most one request, so none waits for room
    checks++;
    if (queue_full_slots != 0) begin
      $display("ERROR: pass updates waited for room in the calendar request queue");
      errors++;
    end
    $display("pass slots refused for queue room %0d", queue_full_slots);

    // Selects with the budget spent that set T-CONTs aside on their way
    checks++;
    if (aside_answers == 0) begin
      $display("ERROR: no select answered a T-CONT as set aside");
      errors++;
    end
    $display("set-aside answers %0d", aside_answers);

    // Takes answered at once on a zero allocation count
    checks++;
    if (zero_answers == 0 || zero_kept == 0 || zero_answers == zero_kept || zero_after_aside == 0) begin
      $display("ERROR: zero-count answers %0d, with a next T-CONT kept %0d, after set-asides %0d",
               zero_answers, zero_kept, zero_after_aside);
      errors++;
    end
    $display("zero-count answers %0d, next T-CONT kept %0d, after set-asides of the phase %0d",
             zero_answers, zero_kept, zero_after_aside);

    $display("%0d checks, %0d errors, %0d calendar requests", checks, errors, request_index);
    if (errors == 0 && checks > 0 && request_index > 100) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
