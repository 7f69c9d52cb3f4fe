// ============================================================================
// ccd_tenant_sched_tb.sv  Surplus phases of both scheduler levels
// ============================================================================

module ccd_tenant_sched_tb;

  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_sched_model_pkg::*;

  localparam int WatchdogCycles = 6_000_000;
  localparam int ErrorLimit = 200;
  localparam int ActiveTconts = 48;

  // ==========================================================================
  // Clock, reset and wheel
  // ==========================================================================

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
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (verbose && cycle % 20000 == 0) begin
        $display(
            "%0d: state %0d done %0d valid %0d ready %0d port %0d wheel %0d queue %0d pend %0d pe %0d",
            cycle, u_tns.state[0], done_count[0], sla_tcs_op_valid, tcs_sla_op_ready,
            sla_tcs_op.port, seq_wheel_port, u_tcs.cal_queue_count[0], u_tcs.cmd_pending,
            u_tcs.phase_end_state[0]);
      end
      if (cycle >= WatchdogCycles) begin
        $display("ERROR: watchdog expired after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  phase_e        [   PORTS-1:0]                                seq_all_phase;
  logic          [   PORTS-1:0]                                seq_all_phase_start;
  logic          [   PORTS-1:0]                                seq_all_abort;
  tenant_cfg_t   [   PORTS-1:0][     TENANTS-1:0]              cfg_all_tenant;
  profile_cfg_t  [   PORTS-1:0][    PROFILES-1:0]              cfg_all_profile;
  port_cfg_t     [   PORTS-1:0]                                cfg_all_port;
  logic          [   PORTS-1:0][  OVERHEAD_W-1:0]              cfg_all_hmax;
  logic          [   PORTS-1:0]                                plc_tns_cap_valid;
  logic          [   PORTS-1:0][       CAP_W-1:0]              plc_tns_capacity;
  logic          [   PORTS-1:0][RECORD_CNT_W-1:0]              plc_tns_budget;
  logic                                                        sla_tns_pass_valid;
  logic          [  PORT_W-1:0]                                sla_tns_pass_port;
  logic          [TENANT_W-1:0]                                sla_tns_pass_tenant;
  logic          [  WORD_W-1:0]                                sla_tns_pass_guaranteed;
  logic          [ SURPLUS_W:0]                                sla_tns_pass_surplus;
  logic                                                        tns_pck_alloc_valid;
  alloc_req_t                                                  tns_pck_alloc;
  logic                                                        tns_pck_query_valid;
  logic          [  PORT_W-1:0]                                tns_pck_query_port;
  logic          [ TCONT_W-1:0]                                tns_pck_query_tcont;
  logic          [   ONU_W-1:0]                                tns_pck_query_onu;
  logic                                                        pck_tns_query_tcont_has;
  logic                                                        pck_tns_query_onu_has;
  logic                                                        tns_tcs_cmd_valid;
  sched_cmd_t                                                  tns_tcs_cmd;
  logic          [   PORTS-1:0]                                tcs_tns_cmd_ready;
  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_current_valid;
  current_info_t [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_current;
  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_next_valid;
  logic          [   PORTS-1:0][     TENANTS-1:0][TCONT_W-1:0] tcs_tns_next_tcont;
  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_select_pending;
  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_backlogged;
  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_count_zero;
  logic          [   PORTS-1:0]                                tcs_tns_idle;
  logic          [   PORTS-1:0]                                tcs_tns_phase_done;
  logic                                                        tns_sts_stat_valid;
  tenant_stat_t                                                tns_sts_stat;
  logic          [   PORTS-1:0]                                tns_seq_done;
  logic          [   PORTS-1:0]                                tns_reg_budget_short;
  tenant_cut_t   [   PORTS-1:0]                                tns_seq_cut;
  logic                                                        tns_seq_init_done;
  logic                                                        sla_tcs_op_valid;
  logic                                                        tcs_sla_op_ready;
  pass_op_t                                                    sla_tcs_op;
  logic          [   PORTS-1:0]                                tcs_cal_req_valid;
  logic          [   PORTS-1:0]                                cal_tcs_req_ready;
  cal_req_t      [   PORTS-1:0]                                tcs_cal_req;
  logic          [   PORTS-1:0]                                tcs_cal_req_may_raise;
  logic                                                        cal_tcs_resp_valid;
  cal_resp_t                                                   cal_tcs_resp;
  logic          [   PORTS-1:0][     TENANTS-1:0]              cal_tcs_occupied;
  logic                                                        tcs_seq_init_done;

  ccd_tcont_sched u_tcs (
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

  ccd_tenant_sched u_tns (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .seq_all_phase          (seq_all_phase),
      .seq_all_phase_start    (seq_all_phase_start),
      .seq_all_abort          (seq_all_abort),
      .cfg_all_tenant         (cfg_all_tenant),
      .cfg_all_profile        (cfg_all_profile),
      .cfg_all_port           (cfg_all_port),
      .cfg_all_hmax           (cfg_all_hmax),
      .plc_tns_cap_valid      (plc_tns_cap_valid),
      .plc_tns_capacity       (plc_tns_capacity),
      .plc_tns_budget         (plc_tns_budget),
      .sla_tns_pass_busy      ('0),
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
      .tns_reg_budget_short   (tns_reg_budget_short),
      .tns_seq_cut            (tns_seq_cut),
      .tns_seq_init_done      (tns_seq_init_done)
  );

  bit                                      packer_tcont_has[PORTS][TCONTS];
  bit                                      packer_onu_has  [PORTS][  ONUS];
  model_dispatch_t                         seen            [PORTS][     $];

  // ==========================================================================
  // Allocation counts against the calendar entries of each read
  // ==========================================================================

  logic            [PORTS-1:0][TCONTS-1:0] has_flags;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < TCONTS; i++) has_flags[p][i] = packer_tcont_has[p][i];
    end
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
      .take_read_s7      (u_tcs.take_read_s7),
      .port_s7           (u_tcs.op_s7.port),
      .tenant_s7         (u_tcs.op_s7.tenant),
      .alloc_count       (u_tcs.alloc_count)
  );

  // ==========================================================================
  // Behavioural calendar
  // ==========================================================================

  // A port takes a request while it has fewer than two unanswered, carries
  // it out when taken, and answers in the order taken after a random delay.
  // The answers of all ports share one channel. A select with the budget
  // spent answers each T-CONT without an allocation as set aside and goes
  // on, one link per wheel turn.
  model_tenant_calendar calendar          [PORTS] [TENANTS];
  int                   calendar_tenant_of[PORTS] [ TCONTS];
  int                   port_unanswered   [PORTS];
  int                   port_last_due     [PORTS];
  cal_resp_t            answers           [    $];
  int                   answer_due        [    $];
  int                   aside_answers;

  task automatic calendar_reset();
    foreach (calendar[p, t]) calendar[p][t] = new();
    foreach (port_unanswered[p]) begin
      port_unanswered[p] = 0;
      port_last_due[p]   = 0;
    end
    answers.delete();
    answer_due.delete();
  endtask

  function automatic void queue_answer(int port, cal_resp_t answer, int delay);
    int due;
    int slot;
    due = ((port_last_due[port] > cycle) ? port_last_due[port] : cycle) + delay;
    port_last_due[port] = due;
    slot = answer_due.size();
    while (slot > 0 && answer_due[slot-1] > due) slot--;
    answers.insert(slot, answer);
    answer_due.insert(slot, due);
  endfunction

  typedef struct {
    int port;
    int tenant;
    int age;
  } raise_check_t;

  raise_check_t raise_checks[$];

  always @(posedge clk) begin
    foreach (raise_checks[n]) raise_checks[n].age++;
    while (raise_checks.size() != 0 && raise_checks[0].age >= 2) begin
      if (!tcs_tns_current_valid[raise_checks[0].port][raise_checks[0].tenant]) begin
        $display("ERROR: selection without a current T-CONT may not raise v[t]");
        errors++;
      end
      void'(raise_checks.pop_front());
    end
  end

  function automatic void carry_out(int port, cal_req_t request, bit may_raise);
    cal_resp_t answer;
    mtag_t     vtime_value;
    int        chosen;
    answer = '0;
    answer.op = request.op;
    answer.port = request.port;
    answer.tenant = request.tenant;
    answer.tcont = request.tcont;
    answer.vtime = request.vtime;
    case (request.op)
      // An insert unlinks the T-CONT from whatever tenant's calendar holds it
      CAL_INSERT: begin
        foreach (calendar[port][tenant]) void'(calendar[port][tenant].remove(int'(request.tcont)));
        if (request.late) begin
          calendar[port][request.tenant].insert_late(int'(request.tcont), request.key_start,
                                                     request.key_finish);
        end else begin
          calendar[port][request.tenant].insert(int'(request.tcont), request.key_start,
                                                request.key_finish, request.vtime);
        end
      end
      CAL_REMOVE: begin
        if (!calendar[port][request.tenant].remove(int'(request.tcont))) begin
          $display("ERROR: remove of T-CONT %0d not in calendar of tenant %0d", request.tcont,
                   request.tenant);
          errors++;
        end
      end
      CAL_REINSERT: begin
        if (!calendar[port][request.tenant].holds(int'(request.tcont))) begin
          $display("ERROR: reinsert of T-CONT %0d not in calendar", request.tcont);
          errors++;
        end
        calendar[port][request.tenant].reinsert(int'(request.tcont), request.key_start,
                                                request.key_finish, request.vtime);
      end
      default: begin
        vtime_value = request.vtime;
        forever begin
          answer.found =
              calendar[port][request.tenant].select_entry(vtime_value, may_raise, chosen);
          answer.tcont = (chosen >= 0) ? TCONT_W'(chosen) : '0;
          if (chosen >= 0) begin
            answer.key_start  = calendar[port][request.tenant].start[chosen];
            answer.key_finish = calendar[port][request.tenant].finish[chosen];
          end
          answer.vtime = vtime_value;
          answer.aside = request.spent && chosen >= 0 && !packer_tcont_has[port][chosen];
          answer.has   = chosen >= 0 && packer_tcont_has[port][chosen];
          if (!answer.aside) break;
          aside_answers++;
          queue_answer(port, answer, 8);
        end
      end
    endcase
    port_unanswered[port]++;
    queue_answer(port, answer, (request.op == CAL_SELECT) ? $urandom_range(24, 2) : 1);
  endfunction

  always @(posedge clk) begin
    cal_tcs_resp_valid <= 1'b0;
    if (!rst_n) begin
      cal_tcs_req_ready <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (tcs_cal_req_valid[p] && cal_tcs_req_ready[p]) begin
          cal_req_t request;
          request = tcs_cal_req[p];
          if (int'(request.port) != p) begin
            $display("ERROR: request on channel %0d names port %0d", p, request.port);
            errors++;
          end
          if (request.spent && request.op != CAL_SELECT) begin
            $display("ERROR: spent flag on op %0d", request.op);
            errors++;
          end
          // A selection may raise v[t] only for a tenant without a current T-CONT
          if (tcs_cal_req_may_raise[p] && (request.op != CAL_SELECT ||
                                           tcs_tns_current_valid[p][request.tenant])) begin
            $display("ERROR: may-raise flag on op %0d, current %0d", request.op,
                     tcs_tns_current_valid[p][request.tenant]);
            errors++;
          end
          // The select of a promotion is queued a cycle before its T-CONT
          // becomes current, so the tenant is looked at again two cycles later
          if (request.op == CAL_SELECT && !tcs_cal_req_may_raise[p] &&
              !tcs_tns_current_valid[p][request.tenant]) begin
            raise_checks.push_back('{port: p, tenant: int'(request.tenant), age: 0});
          end
          carry_out(p, request, tcs_cal_req_may_raise[p]);
        end
      end
      if (answers.size() != 0 && cycle >= answer_due[0]) begin
        cal_tcs_resp_valid <= 1'b1;
        cal_tcs_resp <= answers[0];
        if (!answers[0].aside) port_unanswered[answers[0].port]--;
        answers.delete(0);
        answer_due.delete(0);
      end
      for (int p = 0; p < PORTS; p++) begin
        cal_tcs_req_ready[p] <= (port_unanswered[p] < 2) && ($urandom_range(3, 0) != 0);
      end
      for (int p = 0; p < PORTS; p++) begin
        for (int t = 0; t < TENANTS; t++) begin
          cal_tcs_occupied[p][t] <= calendar[p][t].occupied();
        end
      end
    end
  end

  // ==========================================================================
  // Behavioural packer: allocation flags answered one cycle later
  // ==========================================================================


  always @(posedge clk) begin
    if (tns_pck_alloc_valid) begin
      packer_tcont_has[tns_pck_alloc.port][tns_pck_alloc.tcont] = 1;
      packer_onu_has[tns_pck_alloc.port][tns_pck_alloc.onu] = 1;
      seen[tns_pck_alloc.port].push_back('{tenant: int'(tns_pck_alloc.tenant),
                                         tcont: int'(tns_pck_alloc.tcont),
                                         words: int'(tns_pck_alloc.words)});
      if (tns_pck_alloc.guaranteed || tns_pck_alloc.words < WORD_W'(MIN_GRANT)) begin
        $display("ERROR: dispatch with guaranteed set or under 16 words");
        errors++;
      end
    end
    pck_tns_query_tcont_has <= tns_pck_query_valid &&
                               packer_tcont_has[tns_pck_query_port][tns_pck_query_tcont];
    pck_tns_query_onu_has <= tns_pck_query_valid &&
                             packer_onu_has[tns_pck_query_port][tns_pck_query_onu];
  end

  // ==========================================================================
  // Phase done and statistics monitors
  // ==========================================================================

  int                                     done_count     [PORTS];
  tenant_stat_t                           stat_seen      [PORTS] [$];

  // ==========================================================================
  // Tenant charges
  // ==========================================================================

  // The start tag and remainder are read from the registers one cycle after
  // each charge write
  model_charge_t                          charge_seen    [PORTS] [$];
  logic          [PORTS-1:0][TENANTS-1:0] charge_written;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int t = 0; t < TENANTS; t++) begin
          if (charge_written[p][t]) begin
            charge_seen[p].push_back('{tenant: t, start: u_tns.tenant_start[p][t],
                                     remainder: int'(u_tns.u_tags.remainder_stored[p][t])});
          end
        end
      end
      charge_written = u_tns.u_tags.start_write_s7;
    end else begin
      charge_written = '0;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) if (tns_seq_done[p]) done_count[p]++;
    if (tns_sts_stat_valid) stat_seen[tns_sts_stat.port].push_back(tns_sts_stat);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int        errors;
  int        checks;
  model_port model     [PORTS];
  semaphore  pass_lock;

  // A run that has already failed stops, so that a broken design ends within
  // the wall-clock limit instead of finishing every scenario
  always @(posedge clk) begin
    if (errors >= ErrorLimit) begin
      $display("ERROR: %0d errors by cycle %0d, the run stops", errors, cycle);
      $fatal(1);
    end
  end

  typedef struct {
    int tenant;
    int onu;
    int profile;
    int weight_na;
    int weight_be;
    int na;
    int be;
    bit guaranteed;
    bit leave;
  } tcont_plan_t;

  tcont_plan_t plan              [PORTS][ActiveTconts];
  bit          had_allocation    [PORTS][      TCONTS];
  longint      tcont_words       [PORTS][      TCONTS];
  int          last_dispatches;
  int          reach_budget_full;

  task automatic wait_done(int port, int previous);
    while (done_count[port] == previous) @(negedge clk);
  endtask

  task automatic phase_start(int port, phase_e phase);
    @(negedge clk);
    seq_all_phase[port] = phase;
    seq_all_phase_start[port] = 1'b1;
    @(negedge clk);
    seq_all_phase_start[port] = 1'b0;
  endtask

  // Transfers are counted at the clock edge; stimulus changes at the falling edge
  int pass_taken;
  always @(posedge clk) if (sla_tcs_op_valid && tcs_sla_op_ready) pass_taken++;

  // One pass operation; the handshake is sampled at the clock edge
  task automatic send_pass(int port, int tcont);
    pass_op_t op;
    tcont_plan_t entry;
    int taken;
    entry = plan[port][tcont];
    op = '0;
    op.port = PORT_W'(port);
    op.tcont = TCONT_W'(tcont);
    op.tenant = TENANT_W'(entry.tenant);
    op.weight_na = WEIGHT_W'(entry.weight_na);
    op.weight_be = WEIGHT_W'(entry.weight_be);
    op.na = SURPLUS_W'(entry.na);
    op.be = SURPLUS_W'(entry.be);
    op.leave = entry.leave;
    op.onu = ONU_W'(entry.onu);
    op.profile = PROFILE_W'(entry.profile);
    op.alloc_id = ALLOC_ID_W'(tcont + 100);
    op.alloc = entry.guaranteed && !entry.leave;
    model[port].pass(tcont, entry.leave, entry.tenant, entry.na, entry.be, entry.weight_na,
                     entry.weight_be, entry.onu, entry.profile);
    @(negedge clk);
    taken = pass_taken;
    sla_tcs_op_valid = 1'b1;
    sla_tcs_op = op;
    sla_tns_pass_valid = !entry.leave;
    sla_tns_pass_port = PORT_W'(port);
    sla_tns_pass_tenant = TENANT_W'(entry.tenant);
    sla_tns_pass_guaranteed = entry.guaranteed ? WORD_W'(40) : '0;
    sla_tns_pass_surplus = (SURPLUS_W + 1)'(entry.na + entry.be);
    if (!entry.leave)
      model[port].pass_info(entry.tenant, entry.guaranteed ? 40 : 0, entry.na + entry.be);
    @(negedge clk);
    sla_tns_pass_valid = 1'b0;
    while (pass_taken == taken) @(negedge clk);
    sla_tcs_op_valid = 1'b0;
  endtask

  // Boundary, pass and capacity of one frame. The frame after a cut skips
  // the boundary start, because the abort that cut the frame started it, and
  // a frame whose boundary the scenario ran itself skips the boundary.
  task automatic frame_to_surplus(int port, int capacity, int budget, bit after_cut = 0,
                                  bit boundary_made = 0);
    int previous;

    // Boundary
    if (verbose) $display("%0d: port %0d boundary", cycle, port);
    if (!boundary_made) model[port].boundary();
    if (!after_cut && !boundary_made) begin
      previous = done_count[port];
      phase_start(port, PHASE_BOUNDARY);
      wait_done(port, previous);
    end

    // Pass, one port at a time on the shared channel
    if (verbose) $display("%0d: port %0d pass", cycle, port);
    pass_lock.get(1);
    if (verbose) $display("%0d: port %0d pass locked", cycle, port);
    phase_start(port, PHASE_PASS);
    for (int i = 0; i < TCONTS; i++) packer_tcont_has[port][i] = 0;
    for (int n = 0; n < ONUS; n++) packer_onu_has[port][n] = 0;
    for (int i = 0; i < ActiveTconts; i++) begin
      send_pass(port, i);
      if (plan[port][i].guaranteed && !plan[port][i].leave) begin
        packer_tcont_has[port][i] = 1;
        packer_onu_has[port][plan[port][i].onu] = 1;
        model[port].tcont_has[i] = 1;
        model[port].onu_has[plan[port][i].onu] = 1;
      end
    end
    pass_lock.put(1);
    for (int i = 0; i < TCONTS; i++) had_allocation[port][i] = packer_tcont_has[port][i];

    // Capacity
    @(negedge clk);
    seq_all_phase[port] = PHASE_CAPACITY;
    plc_tns_cap_valid[port] = 1'b1;
    plc_tns_capacity[port] = CAP_W'(capacity);
    plc_tns_budget[port] = RECORD_CNT_W'(budget);
    @(negedge clk);
    plc_tns_cap_valid[port] = 1'b0;
  endtask

  // A cut frame is aborted in its surplus phase while a reservation is open,
  // and its abort starts the boundary of the next frame. The frame after a
  // cut has no model to compare against, because the cut leaves which
  // T-CONTs were visited unspecified.
  task automatic run_frame(int port, int capacity, int budget, bit cut = 0, bit after_cut = 0,
                           bit boundary_made = 0);
    int previous;
    int expected_count;

    frame_to_surplus(port, capacity, budget, after_cut, boundary_made);

    // Surplus
    if (verbose) $display("%0d: port %0d surplus", cycle, port);
    model[port].dispatches.delete();
    model[port].charges.delete();
    if (!cut && !after_cut) model[port].surplus(capacity, budget);
    seen[port].delete();
    charge_seen[port].delete();
    stat_seen[port].delete();
    previous = done_count[port];
    phase_start(port, PHASE_SURPLUS);
    if (cut) begin
      cut_surplus(port);
      return;
    end
    wait_done(port, previous);
    seq_all_phase[port] = PHASE_IDLE;

    // New allocations never exceed the budget
    begin
      bit opened[int];
      foreach (seen[port][n]) begin
        if (!had_allocation[port][seen[port][n].tcont]) opened[seen[port][n].tcont] = 1;
      end
      checks++;
      if (opened.num() > budget) begin
        $display("ERROR: port %0d: %0d new allocations with a budget of %0d", port, opened.num(),
                 budget);
        errors++;
      end
      if (opened.num() == budget && budget > 0) reach_budget_full++;
    end
    if (after_cut) return;

    // Dispatches in order
    expected_count = model[port].dispatches.size();
    if (seen[port].size() != expected_count) begin
      $display("ERROR: port %0d: %0d dispatches, model %0d", port, seen[port].size(),
               expected_count);
      errors++;
    end
    for (int n = 0; n < expected_count && n < seen[port].size(); n++) begin
      checks++;
      if (seen[port][n] != model[port].dispatches[n]) begin
        $display("ERROR: port %0d dispatch %0d: tenant %0d tcont %0d q %0d, model %0d %0d %0d",
                 port, n, seen[port][n].tenant, seen[port][n].tcont, seen[port][n].words,
                 model[port].dispatches[n].tenant, model[port].dispatches[n].tcont,
                 model[port].dispatches[n].words);
        errors++;
        break;
      end
    end

    // Start tag and remainder after every charge
    if (charge_seen[port].size() != model[port].charges.size()) begin
      $display("ERROR: port %0d: %0d tenant charges, model %0d", port, charge_seen[port].size(),
               model[port].charges.size());
      errors++;
    end
    for (int n = 0; n < model[port].charges.size() && n < charge_seen[port].size(); n++) begin
      checks++;
      if (charge_seen[port][n] != model[port].charges[n]) begin
        $display("ERROR: port %0d charge %0d: tenant %0d S %h r %0d, model %0d %h %0d", port, n,
                 charge_seen[port][n].tenant, charge_seen[port][n].start,
                 charge_seen[port][n].remainder, model[port].charges[n].tenant,
                 model[port].charges[n].start, model[port].charges[n].remainder);
        errors++;
        break;
      end
    end

    // Words per T-CONT and surplus turns, for the share and rate scenarios
    foreach (seen[port][n]) tcont_words[port][seen[port][n].tcont] += longint'(seen[port][n].words);
    last_dispatches = seen[port].size();

    // Statistics beats
    if (stat_seen[port].size() != TENANTS) begin
      $display("ERROR: port %0d: %0d statistics beats", port, stat_seen[port].size());
      errors++;
    end
    foreach (stat_seen[port][n]) begin
      int t;
      int unmet;
      t = int'(stat_seen[port][n].tenant);
      unmet = model[port].demand_sum[t] - model[port].surplus_sum[t];
      if (unmet < 0) unmet = 0;
      checks++;
      if (stat_seen[port][n].surplus_words != STAT_W'(model[port].surplus_sum[t]) ||
          stat_seen[port][n].unmet_words != STAT_W'(unmet) ||
          stat_seen[port][n].starved != (model[port].demand_sum[t] != 0 &&
                                         model[port].surplus_sum[t] == 0)) begin
        $display("ERROR: port %0d tenant %0d statistics %0d %0d %0d, model %0d %0d", port, t,
                 stat_seen[port][n].surplus_words, stat_seen[port][n].unmet_words,
                 stat_seen[port][n].starved, model[port].surplus_sum[t], unmet);
        errors++;
      end
    end

    // Budget short flag of the phase
    checks++;
    if (tns_reg_budget_short[port] != model[port].budget_short) begin
      $display("ERROR: port %0d BUDGET_SHORT %0d, model %0d", port, tns_reg_budget_short[port],
               model[port].budget_short);
      errors++;
    end
    if (model[port].budget_short) reach_budget_short++;
    foreach (seen[port][n]) begin
      if (seen[port][n].words > largest_dispatch) largest_dispatch = seen[port][n].words;
    end

    // The close runs on after the surplus done
    if (u_tns.close_running[port]) reach_background_close++;
    while (u_tns.close_running[port]) @(negedge clk);

    // Virtual times and weights after the phase
    checks++;
    if (u_tns.vtime[port] != model[port].vtime) begin
      $display("ERROR: port %0d V %h, model %h", port, u_tns.vtime[port], model[port].vtime);
      errors++;
    end
    for (int t = 0; t < TENANTS; t++) begin
      checks++;
      if (int'(u_tns.u_tags.remainder_stored[port][t]) != model[port].remainder[t] ||
          u_tns.grain_inc[port][t] != model[port].finish_tag(
              t
          ) - model[port].start_tag[t]) begin
        $display("ERROR: port %0d tenant %0d r %0d F - S %h, model %0d %h", port, t,
                 u_tns.u_tags.remainder_stored[port][t], u_tns.grain_inc[port][t],
                 model[port].remainder[t], model[port].finish_tag(t) - model[port].start_tag[t]);
        errors++;
      end
      if (u_tns.tenant_start[port][t] != model[port].start_tag[t] ||
          u_tcs.vtime[port][t] != model[port].v[t] ||
          int'(u_tcs.weight_sum[port][t]) != model[port].total_weight[t]) begin
        $display("ERROR: port %0d tenant %0d S %h v %h W %0d, model %h %h %0d", port, t,
                 u_tns.tenant_start[port][t], u_tcs.vtime[port][t], u_tcs.weight_sum[port][t],
                 model[port].start_tag[t], model[port].v[t], model[port].total_weight[t]);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Reservations across the end of a surplus phase
  // ==========================================================================

  logic                      [PORTS-1:0][TENANTS-1:0] reserve_open;
  ccd_tcont_pkg::phase_end_e                          close_state_before[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_reserve_tap
    assign reserve_open[p] = u_tns.u_budget.g_port[p].reserve_open;
  end

  // Phase ends by cause
  localparam int EndCapacity = 0;
  localparam int EndNoCandidate = 1;
  localparam int EndAbort = 2;

  int                                            reach_end           [    3];
  int                                            reach_end_open      [    3];
  int                                            reach_capacity_held;
  int                                            reach_abort_open;
  ccd_tenant_pkg::tns_state_e                    state_before        [PORTS];
  logic                       [RECORD_CNT_W-1:0] budget_set          [PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (state_before[p]) state_before[p] = ccd_tenant_pkg::TNS_IDLE;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (state_before[p] == ccd_tenant_pkg::TNS_SURPLUS &&
            u_tns.state[p] == ccd_tenant_pkg::TNS_CLOSE) begin
          int cause;
          if (u_tns.aborted[p]) cause = EndAbort;
          else if (u_tns.capacity[p] < CAP_W'(MIN_GRANT) + CAP_W'(cfg_all_hmax[p]))
            cause = EndCapacity;
          else cause = EndNoCandidate;
          reach_end[cause]++;
          if (reserve_open[p] != '0) reach_end_open[cause]++;
        end
        state_before[p] = u_tns.state[p];

        // An abort while a take with a reservation is open, which the phase
        // must finish before it closes
        if (seq_all_abort[p] && u_tns.state[p] == ccd_tenant_pkg::TNS_SURPLUS &&
            reserve_open[p] != '0) begin
          reach_abort_open++;
        end

        // Capacity gone while a take with a reservation is still open, so
        // the phase must finish that take before it closes
        if (u_tns.state[p] == ccd_tenant_pkg::TNS_SURPLUS && !u_tns.aborted[p] &&
            u_tns.capacity[p] < CAP_W'(MIN_GRANT) + CAP_W'(cfg_all_hmax[p]) &&
            reserve_open[p] != '0) begin
          reach_capacity_held++;
        end

        // The budget of a build is exactly B until its surplus phase runs
        if (plc_tns_cap_valid[p]) begin
          budget_set[p] = plc_tns_budget[p];
          checks++;
          if (reserve_open[p] != '0) begin
            $display("ERROR: port %0d: reservations %h of the last build open at the new budget",
                     p, reserve_open[p]);
            errors++;
          end
        end
        if (u_tns.state[p] == ccd_tenant_pkg::TNS_SURPLUS_START &&
            u_tns.budget[p] != budget_set[p]) begin
          $display("ERROR: port %0d: budget %0d at the surplus start, set to %0d", p,
                   u_tns.budget[p], budget_set[p]);
          errors++;
        end
      end
      // The close is handed over at once, and starts only once the port's
      // takes, and with them its reservations, have settled
      for (int p = 0; p < PORTS; p++) begin
        if (u_tcs.phase_end_state[p] == ccd_tcont_pkg::PHASE_END_CURRENT &&
            close_state_before[p] == ccd_tcont_pkg::PHASE_END_SETTLE && reserve_open[p] != '0) begin
          $display("ERROR: port %0d: reservations %h open at the start of the close", p,
                   reserve_open[p]);
          errors++;
        end
        close_state_before[p] = u_tcs.phase_end_state[p];
      end
    end
  end

  // Abort of the surplus phase, once a reservation is open
  task automatic cut_surplus(int port);
    int wanted;
    int waited;
    int previous;
    wanted = $urandom_range(40, 1);
    waited = 0;
    while (waited < 40000 && !(seen[port].size() >= wanted && reserve_open[port] != '0)) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (waited >= 40000 || u_tns.state[port] != ccd_tenant_pkg::TNS_SURPLUS) begin
      $display("ERROR: port %0d: no reservation open in the surplus phase to cut", port);
      errors++;
    end
    previous = done_count[port];
    seq_all_abort[port] = 1'b1;
    seq_all_phase[port] = PHASE_BOUNDARY;
    seq_all_phase_start[port] = 1'b1;
    @(negedge clk);
    seq_all_abort[port] = 1'b0;
    seq_all_phase_start[port] = 1'b0;
    wait_done(port, previous);
  endtask

  // Scenario reach, summed over the ports of the model
  int     reach_aside;
  int     reach_background_close;
  int     reach_sit_out;
  int     reach_min_win;
  int     reach_clamp;
  int     reach_clamp_equal;
  int     reach_weight_clear;
  int     reach_weight_over;
  int     reach_tail_whole;
  int     reach_tail_end;
  int     reach_round_end;
  int     reach_token_stop;
  int     reach_tail_short;
  int     reach_select_wait;
  int     reach_continue;
  int     reach_lookahead_hold;
  int     reach_zero_sit_out;
  int     reach_zero_kept;
  int     reach_aside_before_zero;
  int     reach_needy;
  int     reach_reserve_refused;
  int     reach_needy_last;
  int     reach_budget_short;
  int     largest_dispatch;
  longint surplus_cycles;

  // Takes sent with a round end, by kind
  int     reach_follow            [4];

  always @(posedge clk) begin
    if (tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH && tns_tcs_cmd.end_round) begin
      reach_follow[int'(tns_tcs_cmd.take)]++;
    end
  end

  always @(posedge clk) if (u_tns.state[0] == 3'd4) surplus_cycles++;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      for (int t = 0; t < TENANTS; t++) begin
        if (u_tns.state[p] == 3'd4 && tcs_tns_select_pending[p][t] && u_tns.take_pending[p] &&
            u_tns.take_tenant[p] == TENANT_W'(t)) begin
          reach_select_wait++;
        end
      end
    end
  end

  function automatic void collect_reach();
    for (int p = 0; p < PORTS; p++) begin
      if (model[p] != null) begin
        reach_aside += model[p].count_aside;
        reach_sit_out += model[p].count_sit_out;
        reach_min_win += model[p].count_min_win;
        reach_clamp += model[p].count_clamp;
        reach_clamp_equal += model[p].count_clamp_equal;
        reach_weight_clear += model[p].count_weight_clear;
        reach_tail_whole += model[p].count_tail_whole;
        reach_tail_end += model[p].count_tail_end;
        reach_round_end += model[p].count_round_end;
        reach_token_stop += model[p].count_token_stop;
        reach_tail_short += model[p].count_tail_short;
        reach_continue += model[p].count_continue;
        reach_lookahead_hold += model[p].count_lookahead_hold;
        reach_zero_sit_out += model[p].count_zero_sit_out;
        reach_zero_kept += model[p].count_zero_kept;
        reach_aside_before_zero += model[p].count_aside_before_zero;
        reach_needy += model[p].count_needy;
        reach_reserve_refused += model[p].count_reserve_refused;
        reach_needy_last += model[p].count_needy_last;
      end
    end
  endfunction

  function automatic void require(bit condition, string what);
    checks++;
    if (!condition) begin
      $display("ERROR: scenario did not reach %s", what);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  task automatic configure_port(int port, int tenants_used, int grain, int max_alloc);
    for (int t = 0; t < TENANTS; t++) begin
      cfg_all_tenant[port][t]   = '0;
      model[port].tenant_cfg[t] = '{enable: 0, weight: 0, min_rate: 0, max_rate: 0};
      if (t < tenants_used) begin
        cfg_all_tenant[port][t].enable   = 1'b1;
        cfg_all_tenant[port][t].weight   = WEIGHT_W'($urandom_range(63, 0));
        cfg_all_tenant[port][t].max_rate = 16'hFFFF;
      end
    end
    cfg_all_port[port] = '{
        poll_budget: 4,
        poll_interval: 16,
        max_alloc: WORD_W'(max_alloc),
        grain: WORD_W'(grain)
    };
    for (int j = 0; j < PROFILES; j++) cfg_all_profile[port][j].overhead = OVERHEAD_W'(8 * j + 4);
    cfg_all_hmax[port] = OVERHEAD_W'(8 * (PROFILES - 1) + 4);
    sync_model(port);
  endtask

  function automatic void sync_model(int port);
    for (int t = 0; t < TENANTS; t++) begin
      model[port].tenant_cfg[t] = '{
          enable: cfg_all_tenant[port][t].enable,
          weight: int'(cfg_all_tenant[port][t].weight),
          min_rate: int'(cfg_all_tenant[port][t].min_rate),
          max_rate: int'(cfg_all_tenant[port][t].max_rate)
      };
    end
    model[port].grain = int'(cfg_all_port[port].grain);
    model[port].max_alloc = int'(cfg_all_port[port].max_alloc);
    for (int j = 0; j < PROFILES; j++)
    model[port].overhead[j] = int'(cfg_all_profile[port][j].overhead);
    model[port].hmax = int'(cfg_all_hmax[port]);
  endfunction

  function automatic void plan_random(int port, int tenants_used);
    for (int i = 0; i < ActiveTconts; i++) begin
      plan[port][i].tenant = $urandom_range(tenants_used - 1, 0);
      plan[port][i].onu = $urandom_range(11, 0);
      plan[port][i].profile = $urandom_range(PROFILES - 1, 0);
      plan[port][i].weight_na = $urandom_range(63, 0);
      plan[port][i].weight_be = $urandom_range(63, 0);
      plan[port][i].guaranteed = ($urandom_range(3, 0) == 0);
      plan[port][i].leave = ($urandom_range(15, 0) == 0);
      randomize_demand(port, i);
    end
  endfunction

  function automatic void randomize_demand(int port, int i);
    case ($urandom_range(
        5, 0
    ))
      0: begin
        plan[port][i].na = 0;
        plan[port][i].be = 0;
      end
      1: begin
        plan[port][i].na = $urandom_range(40, 16);
        plan[port][i].be = 0;
      end
      2: begin
        plan[port][i].na = 0;
        plan[port][i].be = $urandom_range(3000, 16);
      end
      default: begin
        plan[port][i].na = $urandom_range(2000, 0);
        plan[port][i].be = $urandom_range(2000, 16);
      end
    endcase
  endfunction

  task automatic reset_all();
    collect_reach();
    rst_n = 1'b0;
    seq_all_phase = '0;
    seq_all_phase_start = '0;
    seq_all_abort = '0;
    plc_tns_cap_valid = '0;
    plc_tns_capacity = '0;
    plc_tns_budget = '0;
    sla_tns_pass_valid = 1'b0;
    sla_tns_pass_port = '0;
    sla_tns_pass_tenant = '0;
    sla_tns_pass_guaranteed = '0;
    sla_tns_pass_surplus = '0;
    sla_tcs_op_valid = 1'b0;
    sla_tcs_op = '0;
    cfg_all_tenant = '0;
    cfg_all_profile = '0;
    cfg_all_port = '0;
    cfg_all_hmax = '0;
    calendar_reset();
    for (int p = 0; p < PORTS; p++) begin
      model[p] = new();
      done_count[p] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!(tcs_seq_init_done && tns_seq_init_done)) @(posedge clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Random service levels, several frames, one port
  task automatic scenario_random(int frames);
    reset_all();
    configure_port(0, 8, 64, 256);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 8);
      run_frame(0, $urandom_range(20000, 2000), 200);
    end
  endtask

  // Four ports at once share the dispatch pipeline
  task automatic scenario_ports(int frames);
    reset_all();
    for (int p = 0; p < 4; p++) configure_port(p, 6 + p, 32 + 32 * p, 128 * (p + 1));
    for (int frame = 0; frame < frames; frame++) begin
      for (int p = 0; p < 4; p++) plan_random(p, 6 + p);
      fork
        run_frame(0, 9000, 200);
        run_frame(1, 12000, 150);
        run_frame(2, 6000, 100);
        run_frame(3, 15000, 250);
      join
    end
  endtask

  // Minimum rate priority, max rate under 16 tokens and the clamp
  task automatic scenario_rates(int frames);
    reset_all();
    configure_port(0, 6, 64, 512);
    cfg_all_tenant[0][0].min_rate = 16'd3000;
    cfg_all_tenant[0][1].min_rate = 16'd500;
    cfg_all_tenant[0][1].weight   = 6'd0;
    cfg_all_tenant[0][2].max_rate = 16'd70;
    cfg_all_tenant[0][3].max_rate = 16'd1000;
    cfg_all_tenant[0][3].weight   = 6'd63;
    cfg_all_tenant[0][4].max_rate = 16'd66;
    sync_model(0);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 6);
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i].leave = 0;
        if (plan[0][i].na + plan[0][i].be < 16) plan[0][i].be = 600;
        if (plan[0][i].tenant == 4) begin
          plan[0][i].na = 0;
          plan[0][i].be = 70;
        end
      end
      run_frame(0, 14000, 250);
    end
  endtask

  // Budget reaching zero sets T-CONTs aside
  task automatic scenario_budget(int frames);
    reset_all();
    configure_port(0, 5, 48, 96);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 5);
      run_frame(0, 30000, $urandom_range(6, 0));
    end
  endtask

  // Residual demands just above 64k words
  task automatic scenario_large(int frames);
    reset_all();
    configure_port(0, 4, 4096, 38880);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 4);
      for (int i = 0; i < ActiveTconts; i++) begin
        if (i < 15) begin
          plan[0][i].leave = 0;
          plan[0][i].na = 65535;
          plan[0][i].be = i + 2;
        end
      end
      run_frame(0, 38880, 250);
    end
  endtask

  // A weight-one tenant alone pushes V and v[t] past the tag wrap, and a
  // second tenant wakes after it
  task automatic scenario_wrap(int frames);
    reset_all();
    configure_port(0, 2, 4096, 38880);
    cfg_all_tenant[0][0].weight = 6'd0;
    cfg_all_tenant[0][1].weight = 6'd5;
    sync_model(0);
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: i % 2,
            onu: i % 8,
            profile: i % 4,
            weight_na: 0,
            weight_be: 0,
            na: 0,
            be: 0,
            guaranteed: 0,
            leave: 0
        };
      end
      plan[0][0].be = 40000;
      if (frame >= frames - 3) begin
        plan[0][1].be = 20000;
        plan[0][3].na = 5000;
      end
      run_frame(0, 38880, 250);
    end
    checks++;
    if (!wrapped) begin
      $display("ERROR: V did not wrap");
      errors++;
    end
  endtask

  // Every tenant backlogged; the surplus words follow the weights
  task automatic scenario_fairness(int frames);
    longint total      [TENANTS];
    longint all_words;
    int     weight_all;
    reset_all();
    configure_port(0, 4, 64, 1024);
    cfg_all_tenant[0][0].weight = 6'd0;
    cfg_all_tenant[0][1].weight = 6'd1;
    cfg_all_tenant[0][2].weight = 6'd3;
    cfg_all_tenant[0][3].weight = 6'd0;
    sync_model(0);
    foreach (total[t]) total[t] = 0;
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: i % 4,
            onu: i % 8,
            profile: i % 4,
            weight_na: i % 5,
            weight_be: i % 3,
            na: 4000,
            be: 4000,
            guaranteed: 0,
            leave: 0
        };
        if (i % 4 == 3 && frame < frames - 4) begin
          plan[0][i].na = 0;
          plan[0][i].be = 0;
        end
      end
      run_frame(0, 38000, 250);
      if (frame < frames - 4) begin
        for (int t = 0; t < 3; t++) total[t] += longint'(model[0].surplus_sum[t]);
      end
    end
    all_words  = total[0] + total[1] + total[2];
    weight_all = 1 + 2 + 4;
    for (int t = 0; t < 3; t++) begin
      real share;
      real target;
      share  = real'(total[t]) / real'(all_words);
      target = real'(int'(cfg_all_tenant[0][t].weight) + 1) / real'(weight_all);
      checks++;
      if (share < target * 0.99 || share > target * 1.01) begin
        $display("ERROR: tenant %0d share %f, weight share %f", t, share, target);
        errors++;
      end else begin
        $display("tenant %0d share %f, weight share %f", t, share, target);
      end
    end

  endtask

  // A weight-64 and a weight-1 T-CONT of one tenant share about 64:1
  task automatic scenario_share(int frames);
    real ratio;
    reset_all();
    configure_port(0, 1, 64, 64);
    foreach (tcont_words[0][i]) tcont_words[0][i] = 0;
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: 0,
            onu: i % 8,
            profile: 0,
            weight_na: 0,
            weight_be: 0,
            na: 0,
            be: 0,
            guaranteed: 0,
            leave: 0
        };
      end
      plan[0][0].weight_be = 63;
      plan[0][0].be = 60000;
      plan[0][1].weight_be = 0;
      plan[0][1].be = 60000;
      if (frame == 0) foreach (tcont_words[0][i]) tcont_words[0][i] = 0;
      run_frame(0, 38880, 250);
    end
    ratio = real'(tcont_words[0][0]) / real'(tcont_words[0][1] > 0 ? tcont_words[0][1] : 1);
    $display("share: weight 64 got %0d words, weight 1 got %0d, ratio %f", tcont_words[0][0],
             tcont_words[0][1], ratio);
    checks++;
    if (ratio < 57.6 || ratio > 70.4) begin
      $display("ERROR: weight 64 to weight 1 share %f, not within 10%% of 64", ratio);
      errors++;
    end
  endtask

  // Sixteen tenants take T-CONTs while the budget runs out
  task automatic scenario_budget_cap(int frames);
    reset_all();
    configure_port(0, 16, 64, 64);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 16);
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i].leave  = 0;
        plan[0][i].tenant = i % 16;
        if (plan[0][i].na + plan[0][i].be < 200) plan[0][i].be = 2000;
      end
      run_frame(0, 38000, $urandom_range(20, 1));
    end
  endtask

  // A sync that cuts the surplus phase, from before its first turn to well
  // into its dispatches. Dispatches already decided may still come within one
  // wheel turn of the abort, and the only done pulse after it must be the one
  // of the new boundary, which starts later.
  int dispatch_count[PORTS];
  int reach_abort_before_turn;
  int reach_abort_before_dispatch;
  int reach_abort_after_dispatch;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (tns_pck_alloc_valid && tns_pck_alloc.port == PORT_W'(p)) dispatch_count[p]++;
    end
  end

  task automatic scenario_abort();
    int delays[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 13, 17, 30, 200, 2000};
    foreach (delays[n]) begin
      int abort_cycle;
      int dispatches_late;
      int dispatches_before;
      int dispatches_build;
      int previous;
      reset_all();
      configure_port(0, 8, 64, 256);
      plan_random(0, 8);
      run_frame(0, 20000, 200);
      plan_random(0, 8);
      dispatches_build = dispatch_count[0];
      frame_to_surplus(0, 30000, 200);
      phase_start(0, PHASE_SURPLUS);
      dispatches_before = dispatch_count[0];
      repeat (delays[n]) @(negedge clk);

      // Reach by the state the abort finds
      if (u_tns.state[0] != ccd_tenant_pkg::TNS_SURPLUS) reach_abort_before_turn++;
      else if (dispatch_count[0] == dispatches_before) reach_abort_before_dispatch++;
      else reach_abort_after_dispatch++;

      // Abort in the first cycle of the new boundary phase
      previous = done_count[0];
      seq_all_phase[0] = PHASE_BOUNDARY;
      seq_all_abort[0] = 1'b1;
      abort_cycle = cycle;
      @(negedge clk);
      seq_all_abort[0] = 1'b0;
      repeat (PORTS) @(negedge clk);
      dispatches_late = dispatch_count[0];

      // The cut count is every dispatch of the build, late ones included
      checks++;
      if (int'(tns_seq_cut[0].dispatches) != dispatches_late - dispatches_build) begin
        $display("ERROR: abort after %0d cycles: dispatch count %0d, %0d dispatches seen",
                 delays[n], tns_seq_cut[0].dispatches, dispatches_late - dispatches_build);
        errors++;
      end

      // Late boundary start after the flip decision
      repeat (12) @(negedge clk);
      checks++;
      if (done_count[0] != previous) begin
        $display("ERROR: abort after %0d cycles: done before the new boundary started", delays[n]);
        errors++;
      end
      phase_start(0, PHASE_BOUNDARY);
      repeat (4000) @(negedge clk);
      checks++;
      if (done_count[0] != previous + 1) begin
        $display("ERROR: abort after %0d cycles: %0d done pulses after the abort, one expected",
                 delays[n], done_count[0] - previous);
        errors++;
      end
      checks++;
      if (dispatch_count[0] != dispatches_late) begin
        $display("ERROR: abort after %0d cycles: %0d dispatches more than a wheel turn after it",
                 delays[n], dispatch_count[0] - dispatches_late);
        errors++;
      end
      if (verbose) $display("%0d: abort at %0d after %0d cycles", cycle, abort_cycle, delays[n]);
      seq_all_phase[0] = PHASE_IDLE;
    end
  endtask

  // A sync that cuts the boundary phase, from just after the late start to
  // the last tenant steps. The steps of the cut build run to their end without
  // a done, so the one done after the abort comes from the new build's own 16
  // steps, which begin after its late start. The frame then runs on and is
  // compared with the model, which makes the cut build's steps and then the
  // new build's.
  int reach_boundary_cut_steps;
  int reach_boundary_cut_waiting;

  task automatic scenario_boundary_cut();
    int delays[] = '{0, 2, 5, 9, 20, 47, 60, 77, 100, 118, 125};
    reset_all();
    configure_port(0, 8, 64, 256);
    plan_random(0, 8);
    run_frame(0, 20000, 200);
    foreach (delays[n]) begin
      int previous;
      int late_cycle;
      int done_cycle;
      int waited;
      plan_random(0, 8);
      model[0].boundary();
      previous = done_count[0];
      phase_start(0, PHASE_BOUNDARY);
      repeat (delays[n]) @(negedge clk);
      if (u_tns.state[0] == ccd_tenant_pkg::TNS_BOUNDARY) reach_boundary_cut_steps++;
      else reach_boundary_cut_waiting++;

      // Abort in the first cycle of the new boundary phase, late start after
      // the flip decision
      seq_all_phase[0] = PHASE_BOUNDARY;
      seq_all_abort[0] = 1'b1;
      @(negedge clk);
      seq_all_abort[0] = 1'b0;
      repeat (12) @(negedge clk);
      model[0].boundary();
      late_cycle = cycle;
      phase_start(0, PHASE_BOUNDARY);
      waited = 0;
      while (done_count[0] == previous && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      done_cycle = cycle;
      repeat (400) @(negedge clk);
      checks++;
      if (done_count[0] != previous + 1) begin
        $display("ERROR: boundary cut after %0d cycles: %0d done pulses after the abort, one expected",
                 delays[n], done_count[0] - previous);
        errors++;
      end
      checks++;
      if (done_cycle - late_cycle < TENANTS * PORTS) begin
        $display("ERROR: boundary cut after %0d cycles: done %0d cycles after the late start, before the 16 tenant steps of the new build",
                 delays[n], done_cycle - late_cycle);
        errors++;
      end
      if (verbose) $display("%0d: boundary cut after %0d cycles, done after %0d", cycle, delays[n],
                            done_cycle - late_cycle);
      run_frame(0, 20000, 200, 0, 0, 1);
    end
  endtask

  // Many T-CONTs without an allocation and rounds of one 16-word dispatch,
  // so that most dispatches end a round and reserve, the last one included
  function automatic void plan_reserve(int port, bit some_guaranteed);
    for (int i = 0; i < ActiveTconts; i++) begin
      plan[port][i] = '{
          tenant: i % 16,
          onu: i % 12,
          profile: i % 4,
          weight_na: $urandom_range(63, 0),
          weight_be: $urandom_range(63, 0),
          na: $urandom_range(200, 0),
          be: $urandom_range(600, 100),
          guaranteed: some_guaranteed && (i % 5 == 0),
          leave: 0
      };
    end
  endfunction

  // Surplus phases whose capacity runs out with a reservation open, and
  // aborts with one open, each followed by a build with a budget of zero to
  // four. A short frame is repeated until its last dispatch leaves a
  // reservation open.
  task automatic scenario_reserve_end(int frames);
    int tries;
    int open_before;
    reset_all();
    configure_port(0, 16, 16, 16);
    for (int frame = 0; frame < frames; frame++) begin
      tries = 0;
      open_before = reach_capacity_held;
      while (reach_capacity_held == open_before && tries < 16) begin
        plan_reserve(0, 0);
        run_frame(0, $urandom_range(600, 300), 200);
        tries++;
      end
      plan_reserve(0, 1);
      run_frame(0, 38000, $urandom_range(4, 0));
    end
    for (int frame = 0; frame < frames; frame++) begin
      plan_reserve(0, 0);
      run_frame(0, 38000, 200, .cut(1));
      plan_reserve(0, 1);
      run_frame(0, 38000, frame % 3, .after_cut(1));
    end
  endtask

  // ==========================================================================
  // Takes on a zero allocation count
  // ==========================================================================

  // Answers of the T-CONT scheduler on a zero count, with the next T-CONT
  // kept or without one, and tenants that waited for a sure budget
  int rtl_zero_kept;
  int rtl_zero_no_next;
  int reach_unsure_wait;

  always @(posedge clk) begin
    if (u_tcs.valid_s7 && (u_tcs.op_s7.empty || u_tcs.take_empty_s7)) begin
      if (u_tcs.op_s7.op == ccd_tcont_pkg::OP_SET_ASIDE || u_tcs.op_s7.take == TAKE_SET_ASIDE) begin
        rtl_zero_kept++;
      end else begin
        rtl_zero_no_next++;
      end
    end
    if (u_tns.state_s3 == ccd_tenant_pkg::TNS_SURPLUS && u_tns.take_s3 &&
        u_tns.turn_s3.turn == ccd_tenant_pkg::TURN_NONE && u_tns.budget_unsure_s3 &&
        tcs_tns_count_zero[u_tns.port_s3][u_tns.tenant_s3] &&
        !tcs_tns_current_valid[u_tns.port_s3][u_tns.tenant_s3] &&
        !tcs_tns_next_valid[u_tns.port_s3][u_tns.tenant_s3] && !u_tns.settling_s3 &&
        tcs_tns_cmd_ready[u_tns.port_s3] && tcs_tns_backlogged[u_tns.port_s3][u_tns.tenant_s3]) begin
      reach_unsure_wait++;
    end
  end

  // One T-CONT of one 32-word round each, weights of one
  function automatic void plan_one_round(int i, int tenant, bit guaranteed);
    plan[0][i] = '{
        tenant: tenant,
        onu: i % 12,
        profile: 0,
        weight_na: 0,
        weight_be: 0,
        na: 32,
        be: 0,
        guaranteed: guaranteed,
        leave: 0
    };
  endfunction

  function automatic void plan_clear();
    for (int i = 0; i < ActiveTconts; i++) begin
      plan[0][i] = '{
          tenant: 0,
          onu: i % 12,
          profile: 0,
          weight_na: 0,
          weight_be: 0,
          na: 0,
          be: 0,
          guaranteed: 0,
          leave: 0
      };
    end
  endfunction

  task automatic configure_even(int tenants_used);
    configure_port(0, tenants_used, 32, 32);
    for (int t = 0; t < tenants_used; t++) cfg_all_tenant[0][t].weight = '0;
    sync_model(0);
  endtask

  // With the budget spent, tenant 0 sets T-CONTs 0 to 2 aside on its way to
  // 3, the first that holds an allocation, and 4 to 6 on its way to 7. Its
  // count is then zero, and its take of 8 sits out keeping 8. Tenant 1 holds
  // no allocation and sits out on its first select. The next frames compare
  // the filing order of the close.
  task automatic scenario_zero_count(int frames);
    int kept_before;
    int no_next_before;
    reset_all();
    configure_even(2);
    kept_before = rtl_zero_kept;
    no_next_before = rtl_zero_no_next;
    for (int frame = 0; frame < frames; frame++) begin
      plan_clear();
      for (int i = 0; i < 10; i++) plan_one_round(i, 0, i == 3 || i == 7);
      for (int i = 20; i < 24; i++) plan_one_round(i, 1, 1'b0);
      run_frame(0, 38000, 0);
    end
    require(rtl_zero_kept > kept_before, "a set-aside take answered on a zero count");
    require(rtl_zero_no_next > no_next_before, "a select take answered on a zero count");
  endtask

  // With a budget of one, tenant 0's round end could reserve the allocation
  // of its next T-CONT, and tenant 1, whose count is zero, had to wait for
  // that reservation before it selected. Tenant 1 is now needy, so the
  // reserve refuses tenant 0 and the budget is never unsure for tenant 1.
  // No scenario of this bench was found that still makes a zero-count select
  // wait, so the count is printed and not required, and the checker's
  // zero_count_select_sure_a still holds every zero-count select to a sure
  // budget.
  task automatic scenario_unsure_select(int frames);
    int waits_before;
    reset_all();
    configure_even(2);
    waits_before = reach_unsure_wait;
    for (int frame = 0; frame < frames; frame++) begin
      plan_clear();
      plan_one_round(0, 0, 1'b1);
      plan_one_round(1, 0, 1'b0);
      plan_one_round(20, 1, 1'b0);
      plan_one_round(21, 1, 1'b0);
      run_frame(0, 38000, 1);
    end
    $display("unsure_select: %0d zero-count selects held for a sure budget",
             reach_unsure_wait - waits_before);
  endtask

  // Aborts against the clear of the counts: a surplus phase cut with a round
  // end and its take in flight, then a pass cut with a visit in flight, then
  // a whole build whose reads are checked against the calendar entries.
  task automatic cut_pass(int port);
    int previous;
    pass_lock.get(1);
    phase_start(port, PHASE_PASS);
    for (int i = 0; i < TCONTS; i++) packer_tcont_has[port][i] = 0;
    for (int i = 0; i < ActiveTconts / 2; i++) begin
      send_pass(port, i);
      if (plan[port][i].guaranteed && !plan[port][i].leave) packer_tcont_has[port][i] = 1;
    end
    pass_lock.put(1);

    // The sync lands while the last visit is in the pipeline
    checks++;
    if (!u_tcs.in_flight[port]) begin
      $display("ERROR: port %0d: no visit in flight at the cut of the pass", port);
      errors++;
    end
    previous = done_count[port];
    seq_all_abort[port] = 1'b1;
    seq_all_phase[port] = PHASE_BOUNDARY;
    seq_all_phase_start[port] = 1'b1;
    @(negedge clk);
    seq_all_abort[port] = 1'b0;
    seq_all_phase_start[port] = 1'b0;
    wait_done(port, previous);
  endtask

  // An abort in the middle of a set-aside chain. Tenant 0 holds T-CONTs 0
  // to 29 with equal tags, filed in that order, and only 29 holds an
  // allocation. With a budget of zero its take sets aside 0 to 28 on the
  // way to 29, and the sync cuts the phase after five set-aside answers.
  // The chain must still end at 29 without raising v[t], and the close puts
  // 0 to 29 back at the head of the ready late list in that order.
  // The behavioural calendar decides the whole chain when it takes the
  // select, so the flags that the grant table keeps until the pass are
  // checked in the packer testbench, not here.
  int aside_answered[PORTS];
  int reach_chain_abort;

  always @(posedge clk) begin
    if (cal_tcs_resp_valid && cal_tcs_resp.aside) aside_answered[cal_tcs_resp.port]++;
  end

  task automatic scenario_chain_abort(int repeats);
    int    previous;
    int    answered_before;
    mtag_t vtime_before;
    for (int run = 0; run < repeats; run++) begin
      reset_all();
      configure_even(1);
      plan_clear();
      for (int i = 0; i < 30; i++) plan_one_round(i, 0, i == 29);
      frame_to_surplus(0, 38000, 0);
      vtime_before = u_tcs.vtime[0][0];
      answered_before = aside_answered[0];
      phase_start(0, PHASE_SURPLUS);
      while (aside_answered[0] < answered_before + 5 + run) @(negedge clk);

      // The final answer is still to come when the sync lands
      if (u_tcs.select_pending[0][0]) reach_chain_abort++;
      previous = done_count[0];
      seq_all_abort[0] = 1'b1;
      seq_all_phase[0] = PHASE_BOUNDARY;
      seq_all_phase_start[0] = 1'b1;
      @(negedge clk);
      seq_all_abort[0] = 1'b0;
      seq_all_phase_start[0] = 1'b0;
      wait_done(0, previous);
      seq_all_phase[0] = PHASE_IDLE;

      checks++;
      if (calendar[0][0].ready.late.size() != 30 || aside_answered[0] - answered_before != 29) begin
        $display("ERROR: chain cut after %0d answers: %0d set-aside answers, late list of %0d",
                 5 + run, aside_answered[0] - answered_before, calendar[0][0].ready.late.size());
        errors++;
      end else begin
        foreach (calendar[0][0].ready.late[n]) begin
          if (calendar[0][0].ready.late[n] != n) begin
            $display("ERROR: chain cut: late entry %0d is T-CONT %0d", n,
                     calendar[0][0].ready.late[n]);
            errors++;
          end
        end
      end
      checks++;
      if (u_tcs.vtime[0][0] != vtime_before || int'(u_tcs.weight_sum[0][0]) != 30 ||
          u_tcs.current_valid[0][0] || u_tcs.next_valid[0][0]) begin
        $display("ERROR: chain cut: v %h before %h, W %0d, current %0d next %0d",
                 u_tcs.vtime[0][0], vtime_before, u_tcs.weight_sum[0][0],
                 u_tcs.current_valid[0][0], u_tcs.next_valid[0][0]);
        errors++;
      end
    end
  endtask

  task automatic scenario_count_abort(int frames);
    int reads_before;
    reset_all();
    configure_port(0, 16, 16, 16);
    plan_reserve(0, 1);
    run_frame(0, 38000, 4);

    // The model cannot follow a cut build, so every build after the first
    // is a cut one or the one after a cut
    for (int frame = 0; frame < frames; frame++) begin
      plan_reserve(0, 1);
      run_frame(0, 38000, 200, .cut(1));
      plan_reserve(0, 1);
      model[0].boundary();
      cut_pass(0);
      reads_before = u_alloc_count_sva.reads;
      plan_reserve(0, 1);
      run_frame(0, 38000, frame % 3, .after_cut(1));
      require(u_alloc_count_sva.reads > reads_before, "count reads in the build after a cut pass");
    end
  endtask

  // Turns per dispatch on a full frame
  task automatic scenario_rate(int max_alloc);
    longint cycles_before;
    real turns;
    reset_all();
    configure_port(0, 8, 64, max_alloc);
    for (int i = 0; i < ActiveTconts; i++) begin
      plan[0][i] = '{
          tenant: i % 8,
          onu: i % 12,
          profile: i % 4,
          weight_na: i % 7,
          weight_be: i % 5,
          na: 3000,
          be: 3000,
          guaranteed: 0,
          leave: 0
      };
    end
    cycles_before = surplus_cycles;
    run_frame(0, 38880, 250);
    turns = real'(surplus_cycles - cycles_before) / real'(PORTS) /
            real'(last_dispatches > 0 ? last_dispatches : 1);
    $display("rate: max_alloc %0d, %0d dispatches in %0d surplus cycles, %f turns per dispatch",
             max_alloc, last_dispatches, surplus_cycles - cycles_before, turns);
  endtask

  // ==========================================================================
  // Exact tenant charge
  // ==========================================================================

  // Weights 63, 48 and 3 divide 4,096 unevenly. Every tenant stays
  // backlogged with full tokens, so nothing but the charges moves S[t], which
  // must equal floor(4,096 * words / w) with the rest left in r[t].
  task automatic scenario_exact_charge(int frames);
    localparam longint Weights[3] = '{63, 48, 3};
    longint words   [3];
    longint rounded [3];
    bit     differs;
    reset_all();
    configure_port(0, 3, 64, 1024);
    for (int t = 0; t < 3; t++) cfg_all_tenant[0][t].weight = WEIGHT_W'(Weights[t] - 1);
    sync_model(0);
    words   = '{default: 0};
    rounded = '{default: 0};
    differs = 0;
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: i % 3,
            onu: i % 12,
            profile: i % 4,
            weight_na: i % 5,
            weight_be: i % 7,
            na: 500,
            be: 4000,
            guaranteed: 0,
            leave: 0
        };
      end
      run_frame(0, 20000, 250);
      foreach (seen[0][n]) begin
        words[seen[0][n].tenant] += longint'(seen[0][n].words);
        rounded[seen[0][n].tenant] += longint'(model_inc(
            seen[0][n].words, int'(Weights[seen[0][n].tenant])
        ));
      end
      for (int t = 0; t < 3; t++) begin
        longint exact;
        exact = 4096 * words[t] / Weights[t];
        checks++;
        if (u_tns.tenant_start[0][t] != mtag_t'(exact) ||
            int'(u_tns.u_tags.remainder_stored[0][t]) != int'(4096 * words[t] % Weights[t])) begin
          $display("ERROR: weight %0d after %0d words: S %h r %0d, exact %h %0d", Weights[t],
                   words[t], u_tns.tenant_start[0][t], u_tns.u_tags.remainder_stored[0][t],
                   mtag_t'(exact), 4096 * words[t] % Weights[t]);
          errors++;
        end
        if (rounded[t] != exact) differs = 1;
      end
    end
    require(differs, "a sum of rounded charges that differs from the exact charge");
  endtask

  // A commit changes a weight-63 tenant to weight 16 while its remainder is
  // 16 or more. The boundary clears the remainder, and the charges after it
  // must match the model.
  task automatic scenario_weight_change(int frames);
    bit changed;
    reset_all();
    configure_port(0, 3, 64, 1024);
    cfg_all_tenant[0][0].weight = 6'd62;
    sync_model(0);
    changed = 0;
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 3);
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i].leave = 0;
        if (plan[0][i].na + plan[0][i].be < 16) plan[0][i].be = 900;
      end
      if (!changed && int'(u_tns.u_tags.remainder_stored[0][0]) >= 16) begin
        cfg_all_tenant[0][0].weight = 6'd15;
        sync_model(0);
        changed = 1;
        reach_weight_over++;
      end
      run_frame(0, 12000, 250);
    end
    require(changed, "a weight change with the remainder at or above the new weight");
  endtask

  // A lone minimum-rate tenant of weight 3 with a 32-word max_alloc. The
  // first charge lands exactly on V + INC(max_alloc, w), which keeps r[t] at
  // 2, and the next one passes it, so the clamp takes over.
  task automatic scenario_clamp_equal(int frames);
    reset_all();
    configure_port(0, 1, 64, 32);
    cfg_all_tenant[0][0].weight   = 6'd2;
    cfg_all_tenant[0][0].min_rate = 16'd30000;
    sync_model(0);
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: 0,
            onu: i % 12,
            profile: i % 4,
            weight_na: 0,
            weight_be: 0,
            na: 0,
            be: (i < 4) ? 3000 : 0,
            guaranteed: 0,
            leave: 0
        };
      end
      run_frame(0, 6000, 250);
    end
    require(reach_clamp_equal_now() > 0, "a charge equal to the minimum-rate clamp");
    require(model[0].count_clamp > 0, "the minimum-rate clamp after an equal charge");
  endtask

  function automatic int reach_clamp_equal_now();
    return model[0].count_clamp_equal;
  endfunction

  // A lone weight-63 tenant whose demand is served whole each frame. Its
  // start tag ends the phase after V, so the boundary keeps S[t] and r[t]
  // although the tenant has no backlogged T-CONT.
  task automatic scenario_held_back(int frames);
    reset_all();
    configure_port(0, 1, 64, 1024);
    cfg_all_tenant[0][0].weight = 6'd62;
    sync_model(0);
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < ActiveTconts; i++) begin
        plan[0][i] = '{
            tenant: 0,
            onu: i % 12,
            profile: i % 4,
            weight_na: 0,
            weight_be: 0,
            na: 0,
            be: (i < 2) ? 100 + 37 * frame : 0,
            guaranteed: 0,
            leave: 0
        };
      end
      run_frame(0, 20000, 250);
    end
    require(model[0].count_held_kept > 0, "a tenant without backlog keeping S[t] and r[t]");
  endtask

  // The finish tag over a grain above and below max_alloc
  task automatic scenario_finish(int frames);
    reset_all();
    configure_port(0, 6, 512, 64);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 6);
      run_frame(0, 15000, 250);
    end
    reset_all();
    configure_port(0, 6, 32, 512);
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 6);
      run_frame(0, 15000, 250);
    end
  endtask

  // ==========================================================================
  // Dispatch limit and budget reserve
  // ==========================================================================

  // Tenant 0 holds a guaranteed allocation and has T-CONTs without one.
  // Tenants 1 to needy_tenants hold none. With a budget equal to the needy
  // tenants, tenant 0 is refused by the reserve and the needy tenants take
  // the last allocations. A budget below them leaves some sitting out.
  task automatic scenario_reserve(int frames, int needy_tenants, int budget);
    reset_all();
    configure_even(needy_tenants + 1);
    for (int frame = 0; frame < frames; frame++) begin
      plan_clear();
      for (int i = 0; i < 8; i++) plan_one_round(i, 0, i == 5);
      for (int t = 1; t <= needy_tenants; t++) begin
        for (int i = 0; i < 4; i++) plan_one_round(16 * t + i, t, 1'b0);
      end
      run_frame(0, 38000, budget);
    end
  endtask

  // D = min(grain, max(32, floor((max_alloc + HMAX) / 2) - 15)) at a large
  // grain, checked against the dispatches, then a flip that lowers
  // max_alloc and raises the overheads, which changes D and l for the next
  // boundary.
  task automatic scenario_limit(int frames);
    int limit;
    reset_all();
    configure_port(0, 6, 4096, 1024);
    limit = (1024 + int'(cfg_all_hmax[0])) / 2 - 15;
    largest_dispatch = 0;
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 6);
      run_frame(0, 30000, 250);
    end
    checks++;
    if (largest_dispatch < limit || largest_dispatch > limit + 15) begin
      $display("ERROR: largest dispatch %0d at a limit of %0d", largest_dispatch, limit);
      errors++;
    end
    cfg_all_port[0].max_alloc = WORD_W'(200);
    for (int j = 0; j < PROFILES; j++) cfg_all_profile[0][j].overhead = OVERHEAD_W'(20 * j + 40);
    cfg_all_hmax[0] = OVERHEAD_W'(20 * (PROFILES - 1) + 40);
    sync_model(0);
    limit = (200 + int'(cfg_all_hmax[0])) / 2 - 15;
    largest_dispatch = 0;
    for (int frame = 0; frame < frames; frame++) begin
      plan_random(0, 6);
      run_frame(0, 30000, 250);
    end
    checks++;
    if (largest_dispatch < limit || largest_dispatch > limit + 15) begin
      $display("ERROR: largest dispatch %0d after the flip, limit %0d", largest_dispatch, limit);
      errors++;
    end
  endtask

  bit    wrapped;
  mtag_t last_vtime;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_tns.vtime[0] < last_vtime && last_vtime - u_tns.vtime[0] > 32'h8000_0000) wrapped = 1;
      last_vtime = u_tns.vtime[0];
    end else begin
      last_vtime = '0;
    end
  end

  bit verbose;

  initial begin
    string scenario;
    verbose = $test$plusargs("verbose");
    errors = 0;
    checks = 0;
    wrapped = 0;
    aside_answers = 0;
    reach_background_close = 0;
    pass_lock = new(1);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    $display("seed %0d scenario %s", $urandom(32'd20260), scenario);
    if (scenario == "all" || scenario == "random") scenario_random(6);
    if (scenario == "all" || scenario == "ports") scenario_ports(3);
    if (scenario == "all" || scenario == "rates") scenario_rates(4);
    if (scenario == "all" || scenario == "budget") scenario_budget(6);
    if (scenario == "all" || scenario == "large") scenario_large(3);
    if (scenario == "all" || scenario == "wrap") scenario_wrap(32);
    if (scenario == "all" || scenario == "fairness") scenario_fairness(24);
    if (scenario == "all" || scenario == "share") scenario_share(6);
    if (scenario == "all" || scenario == "budget_cap") scenario_budget_cap(6);
    if (scenario == "all" || scenario == "rate") begin
      scenario_rate(1024);
      scenario_rate(64);
    end
    if (scenario == "all" || scenario == "abort") scenario_abort();
    if (scenario == "all" || scenario == "boundary_cut") scenario_boundary_cut();
    if (scenario == "all" || scenario == "reserve_end") scenario_reserve_end(10);
    if (scenario == "all" || scenario == "zero_count") scenario_zero_count(3);
    if (scenario == "all" || scenario == "unsure_select") scenario_unsure_select(3);
    if (scenario == "all" || scenario == "count_abort") scenario_count_abort(4);
    if (scenario == "all" || scenario == "chain_abort") scenario_chain_abort(3);
    if (scenario == "all" || scenario == "exact_charge") scenario_exact_charge(8);
    if (scenario == "all" || scenario == "weight_change") scenario_weight_change(8);
    if (scenario == "all" || scenario == "clamp_equal") scenario_clamp_equal(2);
    if (scenario == "all" || scenario == "finish") scenario_finish(3);
    if (scenario == "all" || scenario == "held_back") scenario_held_back(6);
    if (scenario == "all" || scenario == "reserve") begin
      scenario_reserve(3, 3, 3);
      scenario_reserve(3, 3, 1);
    end
    if (scenario == "all" || scenario == "limit") scenario_limit(3);
    collect_reach();
    $display("reach: aside %0d sit-out %0d min-rate %0d clamp %0d tail-whole %0d tail-end %0d",
             reach_aside, reach_sit_out, reach_min_win, reach_clamp, reach_tail_whole,
             reach_tail_end);
    $display("reach: round-end %0d token-stop %0d select-wait %0d", reach_round_end,
             reach_token_stop, reach_select_wait);
    $display("reach: continued %0d look-ahead hold %0d budget full %0d", reach_continue,
             reach_lookahead_hold, reach_budget_full);
    $display("reach: take with round end none %0d promote %0d set-aside %0d select %0d",
             reach_follow[TAKE_NONE], reach_follow[TAKE_PROMOTE], reach_follow[TAKE_SET_ASIDE],
             reach_follow[TAKE_SELECT]);
    $display("reach: abort before the first turn %0d, before a dispatch %0d, after dispatches %0d",
             reach_abort_before_turn, reach_abort_before_dispatch, reach_abort_after_dispatch);
    $display("reach: phase end by capacity %0d, %0d with a reservation open",
             reach_end[EndCapacity], reach_end_open[EndCapacity]);
    $display("reach: phase end without candidates %0d, %0d with a reservation open",
             reach_end[EndNoCandidate], reach_end_open[EndNoCandidate]);
    $display("reach: phase end by abort %0d, %0d with a reservation open", reach_end[EndAbort],
             reach_end_open[EndAbort]);
    $display("reach: capacity gone with a reservation open, %0d cycles", reach_capacity_held);
    $display("reach: abort with a reservation open %0d", reach_abort_open);
    $display("reach: boundary cuts in the tenant steps %0d, before them %0d",
             reach_boundary_cut_steps, reach_boundary_cut_waiting);
    $display("reach: set-aside answers of spent selects %0d", aside_answers);
    $display("reach: surplus done with the close still running %0d", reach_background_close);
    $display("reach: zero-count sit-outs %0d, next kept %0d, after set-asides %0d",
             reach_zero_sit_out, reach_zero_kept, reach_aside_before_zero);
    $display("reach: zero-count answers with the next kept %0d, without a next %0d", rtl_zero_kept,
             rtl_zero_no_next);
    $display("reach: zero-count selects held for a sure budget %0d", reach_unsure_wait);
    $display("reach: aborts in the middle of a set-aside chain %0d", reach_chain_abort);
    $display("reach: equal clamps %0d, remainders cleared by a weight change %0d",
             reach_clamp_equal, reach_weight_clear);
    $display("reach: needy marks %0d, reserve refusals %0d, last allocation to a needy %0d",
             reach_needy, reach_reserve_refused, reach_needy_last);
    $display("reach: builds with BUDGET_SHORT %0d", reach_budget_short);
    if (scenario == "all" || scenario == "zero_count") begin
      require(reach_zero_kept > 0, "a zero-count sit-out keeping the next T-CONT");
      require(reach_aside_before_zero > 0, "set-asides before the count reached zero");
    end
    if (scenario == "all" || scenario == "random") begin
      require(reach_background_close > 0, "a surplus done given while the close ran");
    end
    if (scenario == "all" || scenario == "budget") begin
      require(reach_aside > 0, "a set-aside");
      require(aside_answers > 0, "a set-aside answered on the way of a spent select");
    end
    if (scenario == "all" || scenario == "abort") begin
      require(reach_abort_before_turn > 0, "an abort before the first surplus turn");
      require(reach_abort_after_dispatch > 0, "an abort after surplus dispatches");
    end
    if (scenario == "all" || scenario == "boundary_cut") begin
      require(reach_boundary_cut_steps > 0, "a boundary cut in the tenant steps");
    end
    if (scenario == "all" || scenario == "reserve_end") begin
      require(reach_capacity_held > 0, "capacity gone with a reservation open");
      require(reach_abort_open > 0, "an abort with a reservation open");
    end
    if (scenario == "all" || scenario == "chain_abort") begin
      require(reach_chain_abort > 0, "an abort in the middle of a set-aside chain");
    end
    if (scenario == "all" || scenario == "reserve") begin
      require(reach_reserve_refused > 0, "a holder refused by the reserve");
      require(reach_needy_last > 0, "a needy tenant taking the last allocation");
      require(reach_budget_short > 0, "a build with BUDGET_SHORT");
    end
    if (scenario == "all" || scenario == "weight_change") begin
      require(reach_weight_clear > 0, "a remainder cleared by a weight change");
    end
    if (scenario == "all" || scenario == "share") begin
      require(reach_continue > 0, "a round continued as current");
      require(reach_lookahead_hold > 0, "a look-ahead selection held off the wait calendar");
    end
    if (scenario == "all" || scenario == "budget_cap") begin
      require(reach_budget_full > 0, "a frame that used its whole budget");
    end
    if (scenario == "all" || scenario == "rates") begin
      require(reach_min_win > 0, "a minimum-rate win");
      require(reach_clamp > 0, "the minimum-rate clamp");
      require(reach_token_stop > 0, "a max rate under 16 tokens");
      require(reach_tail_short > 0, "a tail cut short by the tokens");
    end
    if (scenario == "all") begin
      require(reach_tail_whole > 0, "a tail taken whole");
      require(reach_tail_end > 0, "a tail ending the round");
      require(reach_select_wait > 0, "a take waiting for a selection");
      require(reach_follow[TAKE_PROMOTE] > 0, "a promotion sent with a round end");
      require(reach_follow[TAKE_SET_ASIDE] > 0, "a set-aside sent with a round end");
      require(reach_follow[TAKE_NONE] > 0, "a round end whose take waits for later turns");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
