// ============================================================================
// ccd_tenant_sched.sv  Tenant tags, virtual time and the dispatch loop
// ============================================================================

module ccd_tenant_sched
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic          [  PORT_W-1:0]                                seq_wheel_port,
    input  phase_e        [   PORTS-1:0]                                seq_all_phase,
    input  logic          [   PORTS-1:0]                                seq_all_phase_start,
    input  logic          [   PORTS-1:0]                                seq_all_abort,
    input  tenant_cfg_t   [   PORTS-1:0][     TENANTS-1:0]              cfg_all_tenant,
    input  profile_cfg_t  [   PORTS-1:0][    PROFILES-1:0]              cfg_all_profile,
    input  port_cfg_t     [   PORTS-1:0]                                cfg_all_port,
    input  logic          [   PORTS-1:0][  OVERHEAD_W-1:0]              cfg_all_hmax,
    input  logic          [   PORTS-1:0]                                plc_tns_cap_valid,
    input  logic          [   PORTS-1:0][       CAP_W-1:0]              plc_tns_capacity,
    input  logic          [   PORTS-1:0][RECORD_CNT_W-1:0]              plc_tns_budget,
    input  logic          [   PORTS-1:0]                                sla_tns_pass_busy,
    input  logic                                                        sla_tns_pass_valid,
    input  logic          [  PORT_W-1:0]                                sla_tns_pass_port,
    input  logic          [TENANT_W-1:0]                                sla_tns_pass_tenant,
    input  logic          [  WORD_W-1:0]                                sla_tns_pass_guaranteed,
    input  logic          [ SURPLUS_W:0]                                sla_tns_pass_surplus,
    output logic                                                        tns_pck_alloc_valid,
    output alloc_req_t                                                  tns_pck_alloc,
    output logic                                                        tns_pck_query_valid,
    output logic          [  PORT_W-1:0]                                tns_pck_query_port,
    output logic          [ TCONT_W-1:0]                                tns_pck_query_tcont,
    output logic          [   ONU_W-1:0]                                tns_pck_query_onu,
    input  logic                                                        pck_tns_query_tcont_has,
    input  logic                                                        pck_tns_query_onu_has,
    output logic                                                        tns_tcs_cmd_valid,
    output sched_cmd_t                                                  tns_tcs_cmd,
    input  logic          [   PORTS-1:0]                                tcs_tns_cmd_ready,
    input  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_current_valid,
    input  current_info_t [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_current,
    input  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_next_valid,
    input  logic          [   PORTS-1:0][     TENANTS-1:0][TCONT_W-1:0] tcs_tns_next_tcont,
    input  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_select_pending,
    input  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_backlogged,
    input  logic          [   PORTS-1:0][     TENANTS-1:0]              tcs_tns_count_zero,
    input  logic          [   PORTS-1:0]                                tcs_tns_idle,
    input  logic          [   PORTS-1:0]                                tcs_tns_phase_done,
    output logic                                                        tns_sts_stat_valid,
    output tenant_stat_t                                                tns_sts_stat,
    output logic          [   PORTS-1:0]                                tns_seq_done,
    output logic          [   PORTS-1:0]                                tns_reg_budget_short,
    output tenant_cut_t   [   PORTS-1:0]                                tns_seq_cut,
    output logic                                                        tns_seq_init_done
);

  // ==========================================================================
  // Per port state
  // ==========================================================================

  logic       [   PORTS-1:0][     TENANTS-1:0][WORD_W-1:0] tokens;
  logic       [   PORTS-1:0][     TENANTS-1:0][WORD_W-1:0] min_left;
  logic       [   PORTS-1:0][     TENANTS-1:0]             sit_out;
  logic       [   PORTS-1:0][     TENANTS-1:0]             low_tokens;
  tag_t       [   PORTS-1:0][     TENANTS-1:0]             tenant_start;
  tag_t       [   PORTS-1:0][     TENANTS-1:0]             grain_inc;
  tag_t       [   PORTS-1:0]                               vtime;
  logic       [   PORTS-1:0][       CAP_W-1:0]             capacity;
  logic       [   PORTS-1:0][RECORD_CNT_W-1:0]             budget;
  logic       [   PORTS-1:0][RECORD_CNT_W-1:0]             budget_spent;
  logic       [   PORTS-1:0][     TENANTS-1:0]             budget_free;
  logic       [   PORTS-1:0][     TENANTS-1:0]             budget_empty;
  logic       [   PORTS-1:0][     TENANTS-1:0]             needy;
  logic       [   PORTS-1:0][     TENANTS-1:0]             needy_start;
  logic       [   PORTS-1:0]                               budget_short_seen;
  logic       [   PORTS-1:0][     TENANTS-1:0]             settling;
  tns_state_e                                              state             [PORTS];
  logic       [TENANT_W-1:0]                               step_index        [PORTS];
  logic       [   PORTS-1:0]                               take_pending;
  logic       [   PORTS-1:0]                               held_by_round_end;
  logic       [   PORTS-1:0]                               take_asked;
  logic       [   PORTS-1:0]                               take_empty;
  logic       [   PORTS-1:0]                               close_running;
  logic       [TENANT_W-1:0]                               take_tenant       [PORTS];
  logic       [   PORTS-1:0]                               boundary_request;
  logic       [   PORTS-1:0]                               boundary_request_own;
  logic       [   PORTS-1:0]                               boundary_steps_own;
  logic       [   PORTS-1:0]                               surplus_request;
  logic       [   PORTS-1:0]                               abort_request;
  logic       [   PORTS-1:0]                               aborted;
  logic       [   PORTS-1:0]                               boundary_first;
  logic       [   PORTS-1:0]                               surplus_first;
  logic       [   PORTS-1:0][     TENANTS-1:0]             first_take_done;

  assign tns_seq_init_done = 1'b1;

  // ==========================================================================
  // Stage 0: candidates and finish tags of the wheel port
  // ==========================================================================

  logic [ PORT_W-1:0]                   port_s0;
  logic [ PORT_W-1:0]                   port_s1;
  logic [ PORT_W-1:0]                   port_s2;
  logic [ PORT_W-1:0]                   port_s3;
  logic                                 valid_s0;
  tag_t [TENANTS-1:0]                   start_s0;
  tag_t [TENANTS-1:0]                   increment_s0;
  logic [TENANTS-1:0]                   candidate_s0;
  logic [TENANTS-1:0]                   eligible_s0;
  logic [TENANTS-1:0]                   min_rate_s0;
  logic [TENANTS-1:0][WEIGHT_VAL_W-1:0] weight_s0;

  // The wheel steps by one every cycle, so a local copy is registered one
  // cycle ahead and then carried down the pipeline with the turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s0 <= '0;
      port_s1 <= PORT_W'(PORTS - 1);
      port_s2 <= PORT_W'(PORTS - 2);
      port_s3 <= PORT_W'(PORTS - 3);
    end else begin
      port_s0 <= seq_wheel_port + 1'b1;
      port_s1 <= port_s0;
      port_s2 <= port_s1;
      port_s3 <= port_s2;
    end
  end

  assign valid_s0 = (state[port_s0] == TNS_SURPLUS) && !take_pending[port_s0];

  // A tenant whose round end is still settling stays a candidate, because
  // the take sent with it cannot fail
  always_comb begin
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      candidate_s0[tenant] = cfg_all_tenant[port_s0][tenant].enable &&
                             (tcs_tns_backlogged[port_s0][tenant] ||
                              settling[port_s0][tenant]) &&
                             (tokens[port_s0][tenant] >= WORD_W'(MIN_GRANT)) &&
                             !sit_out[port_s0][tenant];
      eligible_s0[tenant] = tag_le(tenant_start[port_s0][tenant], vtime[port_s0]);
      min_rate_s0[tenant] = (min_left[port_s0][tenant] != '0);
      start_s0[tenant] = tenant_start[port_s0][tenant];
      increment_s0[tenant] = grain_inc[port_s0][tenant];
      weight_s0[tenant] = WEIGHT_VAL_W'(cfg_all_tenant[port_s0][tenant].weight) + 1'b1;
    end
  end

  // ==========================================================================
  // Stages 1 and 2: comparator trees
  // ==========================================================================

  logic                      selected_s3;
  logic                      winner_valid_s3;
  logic [      TENANT_W-1:0] winner_index_s3;
  logic                      from_min_s3;
  tag_t                      vtime_step_s3;
  logic [WEIGHT_TOTAL_W-1:0] weight_total_s3;

  ccd_tenant_select #(
      .WEIGHT_TOTAL_W(WEIGHT_TOTAL_W)
  ) u_select (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tns_select_valid_s0       (valid_s0),
      .tns_select_candidate_s0   (candidate_s0),
      .tns_select_eligible_s0    (eligible_s0),
      .tns_select_min_rate_s0    (min_rate_s0),
      .tns_select_start_s0       (start_s0),
      .tns_select_increment_s0   (increment_s0),
      .tns_select_vtime_s0       (vtime[port_s0]),
      .tns_select_weight_s0      (weight_s0),
      .select_tns_valid_s3       (selected_s3),
      .select_tns_winner_valid_s3(winner_valid_s3),
      .select_tns_winner_index_s3(winner_index_s3),
      .select_tns_from_min_s3    (from_min_s3),
      .select_tns_vtime_step_s3  (vtime_step_s3),
      .select_tns_weight_total_s3(weight_total_s3)
  );

  // ==========================================================================
  // Stage 3 operands of the port, registered at stage 2
  // ==========================================================================

  // None of these changes for a port between its stage 2 and stage 3: the
  // port's own turns write them at stages 3 and 5, and capacity and
  // configuration change only outside the surplus phase.
  logic [PROFILES-1:0][ CAP_W-1:0] overhead_by_profile_s3;
  logic [PROFILES-1:0][ CAP_W-1:0] capacity_less_by_profile_s3;
  logic [   CAP_W-1:0]             capacity_s3;
  logic                            capacity_low_s3;
  logic                            take_pending_s3;
  logic                            held_by_round_end_s3;
  logic                            take_asked_s3;
  logic                            take_empty_s3;
  logic [TENANT_W-1:0]             take_tenant_s3;
  logic [ TENANTS-1:0][WORD_W-1:0] port_tokens_s3;
  logic                            take_owed_s2;
  logic [TENANT_W-1:0]             take_owed_tenant_s2;
  logic                            take_owed_s3;
  logic [TENANT_W-1:0]             take_owed_tenant_s3;
  logic [  WORD_W-1:0]             limit_s3;

  // Unfinished takes of round ends. A take sent with a round end, or one
  // whose set-aside chain was left to the tenant's later wins, has no
  // current T-CONT yet. The phase must not close on it, because the take
  // belongs to the round end and may still set T-CONTs aside.
  always_comb begin
    take_owed_s2        = 1'b0;
    take_owed_tenant_s2 = '0;
    for (int tenant = TENANTS - 1; tenant >= 0; tenant--) begin
      if (!tcs_tns_current_valid[port_s2][tenant] && !sit_out[port_s2][tenant] &&
          (settling[port_s2][tenant] || tcs_tns_select_pending[port_s2][tenant] ||
           tcs_tns_next_valid[port_s2][tenant])) begin
        take_owed_s2        = 1'b1;
        take_owed_tenant_s2 = TENANT_W'(tenant);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overhead_by_profile_s3      <= '0;
      capacity_less_by_profile_s3 <= '0;
      capacity_s3                 <= '0;
      capacity_low_s3             <= 1'b1;
      take_pending_s3             <= 1'b0;
      held_by_round_end_s3        <= 1'b0;
      take_asked_s3               <= 1'b0;
      take_empty_s3               <= 1'b0;
      take_tenant_s3              <= '0;
      port_tokens_s3              <= '0;
      take_owed_s3                <= 1'b0;
      take_owed_tenant_s3         <= '0;
      limit_s3                    <= WORD_W'(MIN_GRANT);
    end else begin
      for (int profile = 0; profile < PROFILES; profile++) begin
        overhead_by_profile_s3[profile] <= CAP_W'(cfg_all_profile[port_s2][profile].overhead);
        capacity_less_by_profile_s3[profile] <=
            capacity[port_s2] - CAP_W'(cfg_all_profile[port_s2][profile].overhead);
      end
      capacity_s3          <= capacity[port_s2];
      capacity_low_s3      <= capacity[port_s2] < CAP_W'(MIN_GRANT) + CAP_W'(cfg_all_hmax[port_s2]);
      take_pending_s3      <= take_pending[port_s2];
      held_by_round_end_s3 <= held_by_round_end[port_s2];
      take_asked_s3        <= take_asked[port_s2];
      take_empty_s3        <= take_empty[port_s2];
      take_tenant_s3       <= take_tenant[port_s2];
      port_tokens_s3       <= tokens[port_s2];
      take_owed_s3         <= take_owed_s2;
      take_owed_tenant_s3  <= take_owed_tenant_s2;
      limit_s3             <= dispatch_limit(cfg_all_port[port_s2].grain,
                                             cfg_all_port[port_s2].max_alloc, cfg_all_hmax[port_s2]);
    end
  end

  // ==========================================================================
  // Stage 3: port turn decision
  // ==========================================================================

  tns_state_e                   state_s3;
  logic          [TENANT_W-1:0] tenant_s3;
  current_info_t                current_s3;
  logic          [   CAP_W-1:0] overhead_s3;
  logic          [   CAP_W-1:0] capacity_less_s3;
  logic          [  WORD_W-1:0] tokens_s3;
  logic          [ ROUND_W-1:0] round_s3;
  logic                         phase_over_s3;
  turn_t                        turn_s3;
  logic                         sit_out_s3;
  logic                         continued_s3;
  logic                         take_s3;
  logic                         settling_s3;
  logic                         budget_unsure_s3;
  logic                         round_end_open_s3;
  logic                         take_queued_s3;
  logic                         take_start_s3;

  assign state_s3 = state[port_s3];
  assign take_s3 = take_pending_s3 || (selected_s3 && !phase_over_s3 &&
                                             !tcs_tns_current_valid[port_s3][winner_index_s3]);
  assign tenant_s3 = take_pending_s3 ? take_tenant_s3 : winner_index_s3;
  assign settling_s3 = settling[port_s3][tenant_s3] || tcs_tns_select_pending[port_s3][tenant_s3];
  assign budget_unsure_s3 = !budget_free[port_s3][tenant_s3] && !budget_empty[port_s3][tenant_s3];
  assign current_s3 = tcs_tns_current[port_s3][tenant_s3];
  assign overhead_s3 = overhead_by_profile_s3[current_s3.profile];
  assign capacity_less_s3 = capacity_less_by_profile_s3[current_s3.profile];
  assign tokens_s3 = port_tokens_s3[tenant_s3];
  assign round_s3 = current_s3.round_left;
  assign phase_over_s3 = !winner_valid_s3 || capacity_low_s3 || abort_request[port_s3];

  // A port held by a round end that may still continue waits until the
  // whole port is idle, because nothing else shows when that round end has
  // been decided
  assign round_end_open_s3 = take_pending_s3 && held_by_round_end_s3 && !tcs_tns_idle[port_s3];

  // A take already sent may still sit in the command slot, before its
  // select shows as pending
  assign take_queued_s3 = take_pending_s3 && take_asked_s3 && !tcs_tns_cmd_ready[port_s3];

  // A winner without a current T-CONT starts its first take of the phase.
  // A later take of the tenant belongs to one of its round ends, even when
  // it runs in a turn of its own, so it neither counts nor moves V.
  assign take_start_s3 = (state_s3 == TNS_SURPLUS) && take_s3 && !take_pending_s3 &&
                         !settling_s3 && !first_take_done[port_s3][tenant_s3];

  always_comb begin
    turn_s3 = '0;
    turn_s3.port = port_s3;
    turn_s3.tenant = tenant_s3;
    turn_s3.current = current_s3;
    turn_s3.vtime_step = vtime_step_s3;
    turn_s3.from_min = from_min_s3;
    turn_s3.weight = WEIGHT_VAL_W'(cfg_all_tenant[port_s3][tenant_s3].weight) + 1'b1;
    turn_s3.weight_total = weight_total_s3;
    turn_s3.grain_or_round = (ROUND_W'(limit_s3) < round_s3) ? ROUND_W'(limit_s3) : round_s3;
    turn_s3.dispatch_limit = limit_s3;

    turn_s3.overhead = overhead_s3;
    turn_s3.tokens_full = (CAP_W'(tokens_s3) < capacity_s3) ? tokens_s3 : WORD_W'(capacity_s3);
    turn_s3.tokens_less = (CAP_W'(tokens_s3) < capacity_less_s3) ? tokens_s3 :
                          WORD_W'(capacity_less_s3);
    turn_s3.tokens_cover = (tokens_s3 >= round_s3);
    turn_s3.capacity_cover_full = (capacity_s3 >= CAP_W'(round_s3));
    turn_s3.capacity_cover_less = (capacity_less_s3 >= CAP_W'(round_s3));
    turn_s3.select_pending = tcs_tns_select_pending[port_s3][tenant_s3];
    turn_s3.next_valid = tcs_tns_next_valid[port_s3][tenant_s3];
    turn_s3.budget_free = budget_free[port_s3][tenant_s3];
    turn_s3.budget_empty = budget_empty[port_s3][tenant_s3];
    sit_out_s3 = 1'b0;
    continued_s3 = 1'b0;

    unique case (state_s3)
      TNS_BOUNDARY: begin
        turn_s3.turn   = TURN_BOUNDARY;
        turn_s3.tenant = step_index[port_s3];
        turn_s3.weight = WEIGHT_VAL_W'(cfg_all_tenant[port_s3][step_index[port_s3]].weight) + 1'b1;
      end
      TNS_CLOSE: turn_s3.turn = TURN_END_PHASE;
      TNS_STATS: begin
        turn_s3.turn   = TURN_STATS;
        turn_s3.tenant = step_index[port_s3];
      end
      TNS_SURPLUS: begin
        if (take_s3) begin
          if (!take_pending_s3 && settling_s3) begin
            turn_s3.turn = TURN_NONE;
          end else if (tcs_tns_current_valid[port_s3][tenant_s3]) begin
            continued_s3 = 1'b1;
          end else if (round_end_open_s3 || take_queued_s3 || settling_s3) begin
            turn_s3.turn = TURN_NONE;
          end else if (take_pending_s3 && take_asked_s3 && take_empty_s3) begin
            // Answered at once on a zero allocation count. The next T-CONT,
            // if any, was kept and is filed at the close.
            sit_out_s3 = 1'b1;
          end else if (tcs_tns_next_valid[port_s3][tenant_s3]) begin
            if (tcs_tns_cmd_ready[port_s3] && !budget_unsure_s3) turn_s3.turn = TURN_TAKE_NEXT;
          end else if ((take_pending_s3 && take_asked_s3) ||
                       !tcs_tns_backlogged[port_s3][tenant_s3]) begin
            // The take's select is answered in order behind every earlier
            // request of the port, so finding nothing is final
            sit_out_s3 = 1'b1;
          end else if (tcs_tns_cmd_ready[port_s3] &&
                       (!budget_unsure_s3 || !tcs_tns_count_zero[port_s3][tenant_s3])) begin
            // With a zero count the take sits out when the budget is spent
            // and selects when it is left, so it waits until one is sure
            turn_s3.turn = TURN_SELECT;
          end
          turn_s3.write_vtime = take_start_s3;
        end else if (selected_s3 && !phase_over_s3) begin
          if (tcs_tns_cmd_ready[port_s3]) begin
            turn_s3.turn        = TURN_DISPATCH;
            turn_s3.write_vtime = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // Allocation queries
  always_comb begin
    tns_pck_query_valid = 1'b0;
    tns_pck_query_port  = port_s3;
    tns_pck_query_tcont = tcs_tns_next_tcont[port_s3][tenant_s3];
    tns_pck_query_onu   = current_s3.onu;
    if (turn_s3.turn == TURN_DISPATCH) begin
      tns_pck_query_valid = 1'b1;
    end else if (turn_s3.turn == TURN_TAKE_NEXT) begin
      tns_pck_query_valid = 1'b1;
    end
  end

  turn_t turn_s4;
  logic  valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= (turn_s3.turn != TURN_NONE) || turn_s3.write_vtime;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_s4 <= '0;
    end else if ((turn_s3.turn != TURN_NONE) || turn_s3.write_vtime) begin
      turn_s4 <= turn_s3;
    end
  end

  // ==========================================================================
  // Stage 4: grant size and take after a round end
  // ==========================================================================

  charge_t charge_s5;
  logic    valid_s5;
  logic    reserve_s5;

  ccd_tenant_grant u_grant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_all_port           (cfg_all_port),
      .tns_grant_valid_s4     (valid_s4),
      .tns_grant_turn_s4      (turn_s4),
      .pck_tns_query_tcont_has(pck_tns_query_tcont_has),
      .pck_tns_query_onu_has  (pck_tns_query_onu_has),
      .grant_tns_valid_s5     (valid_s5),
      .grant_tns_charge_s5    (charge_s5)
  );

  // A T-CONT without an allocation reserves one when it becomes current
  assign reserve_s5 = valid_s5 && charge_s5.turn == TURN_TAKE_NEXT &&
                      charge_s5.take_op == SCHED_PROMOTE && charge_s5.new_alloc;

  // ==========================================================================
  // Capacity, budget and round ends in flight
  // ==========================================================================

  ccd_tenant_budget u_budget (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .plc_tns_cap_valid       (plc_tns_cap_valid),
      .plc_tns_capacity        (plc_tns_capacity),
      .plc_tns_budget          (plc_tns_budget),
      .tcs_tns_current_valid   (tcs_tns_current_valid),
      .tcs_tns_current         (tcs_tns_current),
      .tcs_tns_select_pending  (tcs_tns_select_pending),
      .tns_budget_surplus_start(surplus_first),
      .tns_budget_needy_start  (needy_start),
      .tns_budget_valid_s5     (valid_s5),
      .tns_budget_charge_s5    (charge_s5),
      .tns_budget_reserve_s5   (reserve_s5),
      .budget_tns_capacity     (capacity),
      .budget_tns_budget       (budget),
      .budget_tns_spent        (budget_spent),
      .budget_tns_free         (budget_free),
      .budget_tns_empty        (budget_empty),
      .budget_tns_needy        (needy),
      .budget_tns_settling     (settling)
  );

  // ==========================================================================
  // Tags, tokens and statistics
  // ==========================================================================

  logic [PORTS-1:0]              boundary_done_s7;
  logic [PORTS-1:0][TENANTS-1:0] start_write_s7;
  tag_t                          start_read_s7;

  ccd_tenant_tags u_tags (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_all_tenant           (cfg_all_tenant),
      .tcs_tns_backlogged       (tcs_tns_backlogged),
      .tns_tags_boundary_first  (boundary_first),
      .tns_tags_low_tokens      (low_tokens),
      .tns_tags_valid_s4        (valid_s4),
      .tns_tags_turn_s4         (turn_s4),
      .tns_tags_valid_s5        (valid_s5),
      .tns_tags_charge_s5       (charge_s5),
      .tags_tns_start           (tenant_start),
      .tags_tns_grain_inc       (grain_inc),
      .tags_tns_vtime           (vtime),
      .tags_tns_boundary_done_s7(boundary_done_s7),
      .tags_tns_start_write_s7  (start_write_s7),
      .tags_tns_start_read_s7   (start_read_s7)
  );

  ccd_tenant_accounts u_accounts (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_all_tenant             (cfg_all_tenant),
      .sla_tns_pass_valid         (sla_tns_pass_valid),
      .sla_tns_pass_port          (sla_tns_pass_port),
      .sla_tns_pass_tenant        (sla_tns_pass_tenant),
      .sla_tns_pass_guaranteed    (sla_tns_pass_guaranteed),
      .sla_tns_pass_surplus       (sla_tns_pass_surplus),
      .tns_accounts_boundary_first(boundary_first),
      .tns_accounts_surplus_first (surplus_first),
      .tns_accounts_sit_out       (state_s3 == TNS_SURPLUS && sit_out_s3),
      .tns_accounts_sit_out_port  (port_s3),
      .tns_accounts_sit_out_tenant(tenant_s3),
      .tns_accounts_valid_s5      (valid_s5),
      .tns_accounts_charge_s5     (charge_s5),
      .accounts_tns_tokens        (tokens),
      .accounts_tns_min_left      (min_left),
      .accounts_tns_sit_out       (sit_out),
      .tns_sts_stat_valid         (tns_sts_stat_valid),
      .tns_sts_stat               (tns_sts_stat)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_low_tokens
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      assign low_tokens[port][tenant] = tokens[port][tenant] < WORD_W'(MIN_GRANT);
    end
  end

  // Needy marks of the first surplus turn: candidates whose calendar
  // entries hold no allocation
  for (genvar port = 0; port < PORTS; port++) begin : g_needy_start
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      assign needy_start[port][tenant] = cfg_all_tenant[port][tenant].enable &&
                                         tcs_tns_backlogged[port][tenant] &&
                                         !low_tokens[port][tenant] && !sit_out[port][tenant] &&
                                         tcs_tns_count_zero[port][tenant];
    end
  end

  // ==========================================================================
  // Stage 5: commands, allocation and charges
  // ==========================================================================

  logic charge_dispatch_s5;
  assign charge_dispatch_s5 = valid_s5 && charge_s5.dispatch;

  always_comb begin
    tns_tcs_cmd_valid = 1'b0;
    tns_tcs_cmd = '{
        op: SCHED_DISPATCH,
        port: charge_s5.port,
        tenant: charge_s5.tenant,
        words: charge_s5.words,
        end_round: charge_s5.end_round,
        take: charge_s5.end_round ? charge_s5.follow : TAKE_NONE,
        spent: budget_empty[charge_s5.port][charge_s5.tenant]
    };
    if (valid_s5) begin
      unique case (charge_s5.turn)
        TURN_DISPATCH: tns_tcs_cmd_valid = charge_s5.dispatch;
        TURN_TAKE_NEXT: begin
          tns_tcs_cmd_valid = 1'b1;
          tns_tcs_cmd.op    = charge_s5.take_op;
        end
        TURN_SELECT: begin
          tns_tcs_cmd_valid = 1'b1;
          tns_tcs_cmd.op    = SCHED_SELECT;
        end
        TURN_END_PHASE: begin
          tns_tcs_cmd_valid = 1'b1;
          tns_tcs_cmd.op    = SCHED_END_PHASE;
        end
        default: ;
      endcase
    end
  end

  assign tns_pck_alloc_valid = charge_dispatch_s5;
  assign tns_pck_alloc = '{
          port: charge_s5.port,
          tcont: charge_s5.current.tcont,
          onu: charge_s5.current.onu,
          tenant: charge_s5.tenant,
          profile: charge_s5.current.profile,
          alloc_id: charge_s5.current.alloc_id,
          words: charge_s5.words,
          guaranteed: 1'b0
      };

  // ==========================================================================
  // State updates
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic own_s3;
    logic own_s5;

    assign own_s3 = (port_s3 == PORT_W'(port));
    assign own_s5 = valid_s5 && charge_s5.port == PORT_W'(port);
    assign boundary_first[port] = own_s3 && state[port] == TNS_BOUNDARY && step_index[port] == '0;
    assign surplus_first[port] = own_s3 && state[port] == TNS_SURPLUS_START;

    // Phase requests
    // A late start in the abort cycle belongs to the new build
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_request[port]     <= 1'b0;
        boundary_request_own[port] <= 1'b0;
        surplus_request[port]      <= 1'b0;
        abort_request[port]        <= 1'b0;
      end else begin
        if (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_BOUNDARY) begin
          boundary_request_own[port] <= 1'b1;
        end else if (seq_all_abort[port]) begin
          boundary_request_own[port] <= 1'b0;
        end
        if (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_BOUNDARY) begin
          boundary_request[port] <= 1'b1;
        end else if (own_s3 && (state[port] == TNS_IDLE || state[port] == TNS_WAIT) &&
                     !close_running[port] && !sla_tns_pass_busy[port] && tcs_tns_idle[port]) begin
          boundary_request[port] <= 1'b0;
        end
        // A surplus phase cut before its first turn is never started
        if (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_SURPLUS) begin
          surplus_request[port] <= 1'b1;
        end else if (seq_all_abort[port] ||
                     (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_BOUNDARY) ||
                     (own_s3 && state[port] == TNS_WAIT && !boundary_request[port] &&
                      tcs_tns_idle[port])) begin
          surplus_request[port] <= 1'b0;
        end
        if (seq_all_abort[port]) begin
          abort_request[port] <= 1'b1;
        end else if (own_s3 && state[port] != TNS_SURPLUS && state[port] != TNS_SURPLUS_START) begin
          abort_request[port] <= 1'b0;
        end
      end
    end

    // Port sequence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state[port]              <= TNS_IDLE;
        step_index[port]         <= '0;
        boundary_steps_own[port] <= 1'b0;
        aborted[port]            <= 1'b0;
        close_running[port]     <= 1'b0;
        take_pending[port]      <= 1'b0;
        held_by_round_end[port] <= 1'b0;
        take_asked[port]        <= 1'b0;
        take_empty[port]        <= 1'b0;
        take_tenant[port]       <= '0;
      end else begin
        if (tcs_tns_phase_done[port]) close_running[port] <= 1'b0;
        if (own_s3) begin
          unique case (state[port])
            TNS_IDLE, TNS_WAIT: begin
              // The pass of the next build must not meet a close still
              // filing T-CONTs in the calendar. After a cut pass the
              // boundary also waits for the pass updates of its visits.
              if (boundary_request[port] && !close_running[port] &&
                  !sla_tns_pass_busy[port] && tcs_tns_idle[port]) begin
                state[port]              <= TNS_BOUNDARY;
                step_index[port]         <= '0;
                boundary_steps_own[port] <= boundary_request_own[port];
              end else if (state[port] == TNS_WAIT && surplus_request[port] &&
                           tcs_tns_idle[port]) begin
                // The first take must read allocation counts to which every
                // pass update of the port has been added
                state[port] <= TNS_SURPLUS_START;
              end
            end
            TNS_BOUNDARY: begin
              step_index[port] <= step_index[port] + 1'b1;
              if (step_index[port] == TENANT_W'(TENANTS - 1)) state[port] <= TNS_WAIT;
            end
            TNS_SURPLUS_START: begin
              state[port]   <= TNS_SURPLUS;
              aborted[port] <= 1'b0;
            end
            TNS_SURPLUS: begin
              if (take_s3) begin
                if (turn_s3.turn == TURN_NONE && (take_pending[port] || !settling_s3)) begin
                  take_pending[port] <= !sit_out_s3 && !continued_s3;
                  take_tenant[port]  <= tenant_s3;
                  if (!take_pending[port] || continued_s3) held_by_round_end[port] <= 1'b0;
                  if (!take_pending[port] || continued_s3 || sit_out_s3) take_asked[port] <= 1'b0;
                end
              end else if ((selected_s3 && phase_over_s3 || abort_request[port]) && take_owed_s3) begin
                take_pending[port]      <= 1'b1;
                held_by_round_end[port] <= 1'b0;
                take_asked[port]        <= 1'b0;
                take_tenant[port]       <= take_owed_tenant_s3;
              end else if (selected_s3 && phase_over_s3 || abort_request[port]) begin
                state[port]        <= TNS_CLOSE;
                aborted[port]      <= abort_request[port];
                take_pending[port] <= 1'b0;
                take_asked[port]   <= 1'b0;
              end
            end
            // The close runs in the T-CONT scheduler and the calendar while
            // the statistics beats go out and the packer works
            // A phase cut before its first take makes no counts
            TNS_CLOSE: begin
              state[port]         <= (aborted[port] && tns_seq_cut[port].takes == '0) ?
                  TNS_IDLE : TNS_STATS;
              step_index[port]    <= '0;
              close_running[port] <= 1'b1;
            end
            TNS_STATS: begin
              step_index[port] <= step_index[port] + 1'b1;
              if (step_index[port] == TENANT_W'(TENANTS - 1)) state[port] <= TNS_IDLE;
            end
            default: state[port] <= TNS_IDLE;
          endcase
        end

        // An abort in the boundary steps, the close or the statistics step
        // keeps their done pulse from counting for the new boundary phase.
        // Boundary steps are the build's own only when its late start came
        // before they began and no abort came since. Steps of a cut build run
        // to their end without a done, and the new build runs its own after
        // them.
        if (seq_all_abort[port]) begin
          aborted[port]            <= 1'b1;
          boundary_steps_own[port] <= 1'b0;
        end

        // Take outcome, known two cycles after the decision
        if (own_s5) begin
          if (charge_s5.turn == TURN_TAKE_NEXT || charge_s5.turn == TURN_SELECT) begin
            take_pending[port] <= !(charge_s5.turn == TURN_TAKE_NEXT &&
                                    charge_s5.take_op == SCHED_PROMOTE);
            held_by_round_end[port] <= 1'b0;
            take_asked[port] <= 1'b1;
            take_tenant[port] <= charge_s5.tenant;
            // The T-CONT scheduler reads the same count flag in this cycle
            take_empty[port] <= ((charge_s5.turn == TURN_TAKE_NEXT &&
                                  charge_s5.take_op == SCHED_SET_ASIDE) ||
                                 (charge_s5.turn == TURN_SELECT &&
                                  budget_empty[port][charge_s5.tenant])) &&
                                tcs_tns_count_zero[port][charge_s5.tenant];
          end else if (charge_s5.dispatch && charge_s5.end_round &&
                       charge_s5.follow == TAKE_NONE) begin
            take_pending[port] <= 1'b1;
            held_by_round_end[port] <= 1'b1;
            take_asked[port] <= 1'b0;
            take_tenant[port] <= charge_s5.tenant;
          end
        end
      end
    end

    // Budget short: a tenant with T-CONTs left sat out for want of budget
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        budget_short_seen[port] <= 1'b0;
      end else if (surplus_first[port]) begin
        budget_short_seen[port] <= 1'b0;
      end else if (own_s3 && state[port] == TNS_SURPLUS && sit_out_s3 &&
                   tcs_tns_backlogged[port][tenant_s3]) begin
        budget_short_seen[port] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tns_reg_budget_short[port] <= 1'b0;
      end else if (own_s3 && state[port] == TNS_CLOSE) begin
        tns_reg_budget_short[port] <= budget_short_seen[port];
      end
    end

    // Cut counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_take_done[port] <= '0;
      end else if (surplus_first[port]) begin
        first_take_done[port] <= '0;
      end else if (own_s3 && take_start_s3) begin
        first_take_done[port][tenant_s3] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tns_seq_cut[port] <= '0;
      end else if (boundary_first[port] || surplus_first[port]) begin
        tns_seq_cut[port] <= '0;
      end else begin
        if (own_s3 && take_start_s3) begin
          tns_seq_cut[port].takes <= tns_seq_cut[port].takes + 1'b1;
        end
        if (own_s5 && charge_s5.dispatch && !(&tns_seq_cut[port].dispatches)) begin
          tns_seq_cut[port].dispatches <= tns_seq_cut[port].dispatches + 1'b1;
        end
      end
    end

    // Phase done pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tns_seq_done[port] <= 1'b0;
      end else begin
        tns_seq_done[port] <= (boundary_done_s7[port] && boundary_steps_own[port] &&
                               !seq_all_abort[port]) ||
                              (own_s5 && charge_s5.turn == TURN_STATS &&
                               charge_s5.tenant == TENANT_W'(TENANTS - 1) && !aborted[port] &&
                               !seq_all_abort[port]);
      end
    end

  end

  // Read only by the bound checker
  logic unused_checked;
  assign unused_checked = ^{budget, budget_spent, needy, start_write_s7, start_read_s7};

endmodule
