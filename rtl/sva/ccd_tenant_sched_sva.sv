// ============================================================================
// ccd_tenant_sched_sva.sv  Checker for the tenant scheduler
// ============================================================================

module ccd_tenant_sched_sva
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [PORT_W-1:0]                   seq_wheel_port,
    input logic                                        tns_pck_alloc_valid,
    input alloc_req_t                                  tns_pck_alloc,
    input logic                                        tns_pck_query_valid,
    input logic         [PORT_W-1:0]                   tns_pck_query_port,
    input logic                                        tns_tcs_cmd_valid,
    input sched_cmd_t                                  tns_tcs_cmd,
    input logic         [ PORTS-1:0]                   tns_seq_done,
    input tenant_cut_t  [ PORTS-1:0]                   tns_seq_cut,
    input logic         [ PORTS-1:0]                   seq_all_abort,
    input phase_e       [ PORTS-1:0]                   seq_all_phase,
    input logic         [ PORTS-1:0]                   seq_all_phase_start,
    input logic         [ PORTS-1:0]                   boundary_first,
    input turn_t                                       turn_s3,
    input logic                                        take_start_s3,
    input logic                                        charge_valid_s5,
    input charge_t                                     charge_s5,
    input logic                                        tns_sts_stat_valid,
    input tenant_stat_t                                tns_sts_stat,
    input logic         [ PORTS-1:0]                   plc_tns_cap_valid,
    input logic         [ PORTS-1:0]                   tcs_tns_idle,
    input logic         [ PORTS-1:0][       CAP_W-1:0] capacity,
    input logic         [ PORTS-1:0][RECORD_CNT_W-1:0] budget,
    input logic         [ PORTS-1:0][RECORD_CNT_W-1:0] budget_spent,
    input logic         [ PORTS-1:0][     TENANTS-1:0] budget_free,
    input logic         [ PORTS-1:0][     TENANTS-1:0] budget_empty,
    input logic         [ PORTS-1:0][     TENANTS-1:0] needy,
    input logic         [ PORTS-1:0]                   surplus_first,
    input logic                                        reserve_s5,
    input logic         [PORT_W-1:0]                   charge_port_s5,
    input logic         [TENANT_W-1:0]                 charge_tenant_s5,
    input logic         [ PORTS-1:0][     TENANTS-1:0] tcs_tns_count_zero,
    input logic         [ CAP_W-1:0]                   charge_overhead_s5,
    input logic         [PORT_W-1:0]                   port_s0,
    input logic         [PORT_W-1:0]                   port_s3,
    input tns_state_e                                  state_s3,
    input tns_state_e                                  state                 [PORTS],
    input logic         [ PORTS-1:0]                   take_pending,
    input logic         [ PORTS-1:0]                   aborted,
    input logic         [ PORTS-1:0][     TENANTS-1:0] tcs_tns_current_valid,
    input logic         [ PORTS-1:0][     TENANTS-1:0] tcs_tns_next_valid,
    input logic         [ PORTS-1:0][     TENANTS-1:0] tcs_tns_select_pending,
    input logic         [ PORTS-1:0][     TENANTS-1:0] settling,
    input logic         [ PORTS-1:0][     TENANTS-1:0] sit_out,
    input logic         [ PORTS-1:0]                   close_running,
    input tag_t         [ PORTS-1:0][     TENANTS-1:0] tenant_start,
    input logic         [ PORTS-1:0][     TENANTS-1:0] start_write_s7,
    input tag_t                                        start_read_s7
);

  localparam logic [PORT_W-1:0] QueryOffset = PORT_W'(3);
  localparam logic [PORT_W-1:0] CommandOffset = PORT_W'(5);

`ifndef FORMAL
  // Set by the first edge after reset release
  logic released;

  ccd_release_count_sva #(
      .LIMIT(1)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released)
  );
`endif

  // Surplus turns in a row without a dispatch while the T-CONT scheduler
  // holds no work of the port: each tenant sitting out once, and one take
  // or the turn that closes the phase
  localparam int unsigned IdleTurnBound = TENANTS + 1;
  localparam int unsigned IdleTurnW = $clog2(IdleTurnBound + 2);

  // Turns of one surplus phase that send nothing while the T-CONT scheduler
  // is idle for the port: each tenant sitting out once, the turn that closes
  // the phase, and one turn for each round end sent without a take, whose
  // tenant is found to continue
  localparam int unsigned PhaseCountW = 12;

  // ==========================================================================
  // Dispatches
  // ==========================================================================

`ifndef FORMAL
  // Every dispatch grants at least 16 words or ends a round
  grant_or_round_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH |->
      tns_tcs_cmd.words >= WORD_W'(MIN_GRANT) || tns_tcs_cmd.end_round);

  dispatch_pairs_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid <-> (tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH));

  dispatch_matches_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |-> tns_pck_alloc.port == tns_tcs_cmd.port &&
      tns_pck_alloc.tenant == tns_tcs_cmd.tenant && tns_pck_alloc.words == tns_tcs_cmd.words);

`endif

  // ==========================================================================
  // Surplus turns without a dispatch
  // ==========================================================================

  // A turn is judged at stage 5 from what its stage 3 saw. A turn waiting on
  // the T-CONT scheduler or the calendar ends the run, because a selection
  // can take any number of calendar steps.
  logic [   PORT_W-1:0] turn_port_s4;
  logic [   PORT_W-1:0] turn_port_s5;
  logic                 turn_surplus_s4;
  logic                 turn_surplus_s5;
  logic                 turn_idle_s4;
  logic                 turn_idle_s5;
  logic [IdleTurnW-1:0] idle_turns      [PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_port_s4    <= '0;
      turn_port_s5    <= '0;
      turn_surplus_s4 <= 1'b0;
      turn_surplus_s5 <= 1'b0;
      turn_idle_s4    <= 1'b0;
      turn_idle_s5    <= 1'b0;
    end else begin
      turn_port_s4    <= port_s3;
      turn_port_s5    <= turn_port_s4;
      turn_surplus_s4 <= state_s3 == TNS_SURPLUS;
      turn_surplus_s5 <= turn_surplus_s4;
      turn_idle_s4    <= tcs_tns_idle[port_s3];
      turn_idle_s5    <= turn_idle_s4;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_idle_turns
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_turns[port] <= '0;
      end else if (turn_port_s5 == PORT_W'(port)) begin
        if (!turn_surplus_s5 || !turn_idle_s5 || tns_pck_alloc_valid) begin
          idle_turns[port] <= '0;
        end else if (idle_turns[port] != '1) begin
          idle_turns[port] <= idle_turns[port] + 1'b1;
        end
      end
    end

    idle_turns_bounded_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      idle_turns[port] <= IdleTurnW'(IdleTurnBound));

    // ========================================================================
    // Idle turns of a surplus phase
    // ========================================================================

    logic [PhaseCountW-1:0] phase_idle_turns;
    logic [PhaseCountW-1:0] phase_open_ends;
    logic                   idle_turn_s5;
    logic                   open_end_s5;

    assign idle_turn_s5 = turn_port_s5 == PORT_W'(port) && turn_surplus_s5 && turn_idle_s5 &&
                          !tns_pck_alloc_valid && !tns_tcs_cmd_valid;
    assign open_end_s5 = tns_tcs_cmd_valid && tns_tcs_cmd.port == PORT_W'(port) &&
                         tns_tcs_cmd.op == SCHED_DISPATCH && tns_tcs_cmd.end_round &&
                         tns_tcs_cmd.take == TAKE_NONE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_idle_turns <= '0;
        phase_open_ends  <= '0;
      end else if (state[port] == TNS_SURPLUS_START) begin
        phase_idle_turns <= '0;
        phase_open_ends  <= '0;
      end else begin
        if (idle_turn_s5 && phase_idle_turns != '1) phase_idle_turns <= phase_idle_turns + 1'b1;
        if (open_end_s5 && phase_open_ends != '1) phase_open_ends <= phase_open_ends + 1'b1;
      end
    end

`ifndef FORMAL
    phase_idle_turns_bounded_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (PhaseCountW + 1)'(phase_idle_turns) <=
        (PhaseCountW + 1)'(TENANTS + 1) + (PhaseCountW + 1)'(phase_open_ends));
`endif

    // ========================================================================
    // Allocation budget
    // ========================================================================

    // The pass of the next build never meets a close still running. Written
    // without an implication, which the proof front end refuses here.
    boundary_after_close_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !close_running[port] ||
        !(state[port] == TNS_BOUNDARY || state[port] == TNS_WAIT ||
          state[port] == TNS_SURPLUS_START || state[port] == TNS_SURPLUS));

    budget_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      budget[port] <= RECORD_CNT_W'(MAX_RECORDS));

`ifndef FORMAL
    budget_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !plc_tns_cap_valid[port] |-> budget_spent[port] <= budget[port]);

    // A take of one build never carries into the next
    take_within_surplus_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(state[port] inside {TNS_SURPLUS, TNS_SURPLUS_START}) |-> !take_pending[port]);

    // A phase that ends without an abort has finished the take of every
    // round end, so no tenant is left without a current T-CONT while its
    // take is still open
    logic [TENANTS-1:0] take_open;
    logic               surplus_before;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        surplus_before <= 1'b0;
      end else begin
        surplus_before <= state[port] == TNS_SURPLUS;
      end
    end

    assign take_open = ~tcs_tns_current_valid[port] & ~sit_out[port] &
                       (settling[port] | tcs_tns_select_pending[port] | tcs_tns_next_valid[port]);

    take_done_at_close_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[port] == TNS_CLOSE && surplus_before |-> take_open == '0);

    // The cut counts settle three cycles after an abort and hold until the
    // next build's boundary
    logic [1:0] abort_delay;
    logic       counts_frozen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_delay   <= '0;
        counts_frozen <= 1'b0;
      end else begin
        abort_delay   <= {abort_delay[0], seq_all_abort[port]};
        counts_frozen <= abort_delay[1] || (counts_frozen && !boundary_first[port]);
      end
    end

    cut_counts_frozen_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      counts_frozen && !boundary_first[port] |=>
        $stable(tns_seq_cut[port]));

    takes_once_per_tenant_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tns_seq_cut[port].takes <= CUT_TAKES_W'(TENANTS));

    // A boundary done reports tenant steps that began after the build's late
    // start with no abort since, so steps of a cut build give none
    logic steps_own;

    ccd_late_own_sva u_steps_own (
        .clk                (clk),
        .rst_n              (rst_n),
        .boundary_late_start(seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY)),
        .build_abort        (seq_all_abort[port]),
        .work_begins        (boundary_first[port]),
        .work_own           (steps_own)
    );

    boundary_done_own_steps_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tns_seq_done[port] && (seq_all_phase[port] == PHASE_BOUNDARY) |-> steps_own);

`endif

    // Reserve. A reservation of an unmarked tenant leaves an allocation for
    // every mark, and a marked one spends its own. Marks are only set when
    // the phase starts.
    logic                  marked_reserve;
    logic [RECORD_CNT_W:0] unmarked_spent;
    logic [    TENANT_W:0] needy_count;

    assign marked_reserve = reserve_s5 && charge_port_s5 == PORT_W'(port) &&
                            needy[port][charge_tenant_s5];
    assign unmarked_spent = (RECORD_CNT_W + 1)'(budget_spent[port]) -
                            (RECORD_CNT_W + 1)'(marked_reserve);

    always_comb begin
      needy_count = '0;
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        needy_count = needy_count + (TENANT_W + 1)'(needy[port][tenant]);
      end
    end

`ifndef FORMAL
    reserve_leaves_marks_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !plc_tns_cap_valid[port] && unmarked_spent != '0 |->
        (RECORD_CNT_W + 1)'(budget[port]) >=
        unmarked_spent + (RECORD_CNT_W + 1)'(needy_count));

    marks_set_at_start_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      released && !$past(surplus_first[port]) |-> (needy[port] & ~$past(needy[port])) == '0);
`else
    reserve_leaves_marks_f :
    assert property (@(posedge clk)
      !rst_n || plc_tns_cap_valid[port] || unmarked_spent == '0 ||
      (RECORD_CNT_W + 1)'(budget[port]) >= unmarked_spent + (RECORD_CNT_W + 1)'(needy_count));
`endif

  end


`ifndef FORMAL
  // A select of a tenant with a zero count waits until the budget that
  // tenant may use is sure, because it takes an entry out that the rule
  // leaves in place once that budget is spent
  zero_count_select_sure_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_SELECT &&
      tcs_tns_count_zero[tns_tcs_cmd.port][tns_tcs_cmd.tenant] |->
      budget_free[tns_tcs_cmd.port][tns_tcs_cmd.tenant] ||
      budget_empty[tns_tcs_cmd.port][tns_tcs_cmd.tenant]);

  zero_count_take_sure_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH && tns_tcs_cmd.end_round &&
      tns_tcs_cmd.take == TAKE_SELECT |-> budget_empty[tns_tcs_cmd.port][tns_tcs_cmd.tenant]);

  surplus_not_guaranteed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |-> !tns_pck_alloc.guaranteed);

  within_capacity_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |->
      (CAP_W + 1)'(tns_pck_alloc.words) + (CAP_W + 1)'(charge_overhead_s5) <=
      (CAP_W + 1)'(capacity[tns_pck_alloc.port]));

`endif

  // ==========================================================================
  // Virtual time
  // ==========================================================================

`ifndef FORMAL
  // V moves only in an iteration that takes or dispatches
  vtime_with_take_or_dispatch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_s3 == TNS_SURPLUS && turn_s3.write_vtime |->
      turn_s3.turn == TURN_DISPATCH || take_start_s3);

  vtime_with_dispatch_made_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_s5 && charge_s5.write_vtime && charge_s5.turn == TURN_DISPATCH |->
      charge_s5.dispatch);
`endif

  // ==========================================================================
  // Port wheel slots
  // ==========================================================================

  // The local wheel copies must track the wheel
  local_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_s0 == seq_wheel_port);

  turn_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_s3 == seq_wheel_port - QueryOffset);

`ifndef FORMAL
  query_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_query_valid |-> tns_pck_query_port == seq_wheel_port - QueryOffset);

  command_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid |-> tns_tcs_cmd.port == seq_wheel_port - CommandOffset);

  stat_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_sts_stat_valid |-> tns_sts_stat.port == seq_wheel_port - CommandOffset);

`endif

  // ==========================================================================
  // Early tag read
  // ==========================================================================

`ifndef FORMAL
  // The start tag read at stage 5 must still be the stored one at the write
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      start_read_current_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        start_write_s7[port][tenant] |-> start_read_s7 == tenant_start[port][tenant]);
    end
  end

  start_write_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_write_s7));

  // Unused
  logic unused_fields;
  assign unused_fields = ^{tns_pck_alloc, tns_sts_stat};

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tns_pck_alloc_valid,
        tns_pck_query_valid,
        tns_tcs_cmd_valid,
        tns_seq_done,
        tns_sts_stat_valid
      }
  ));

`endif

  // ==========================================================================
  // Forms for the proof tools
  // ==========================================================================

  // The same properties as clocked single expressions
`ifdef FORMAL
  for (genvar port = 0; port < PORTS; port++) begin : g_formal
    idle_turns_bounded_f :
    assert property (@(posedge clk) !rst_n || idle_turns[port] <= IdleTurnW'(IdleTurnBound));

    budget_range_f :
    assert property (@(posedge clk) !rst_n || budget[port] <= RECORD_CNT_W'(MAX_RECORDS));

    budget_no_underflow_f :
    assert property (@(posedge clk)
      !rst_n || plc_tns_cap_valid[port] || budget_spent[port] <= budget[port]);
  end

  grant_or_round_end_f :
  assert property (@(posedge clk)
    !rst_n || !tns_tcs_cmd_valid || tns_tcs_cmd.op != SCHED_DISPATCH ||
    tns_tcs_cmd.words >= WORD_W'(MIN_GRANT) || tns_tcs_cmd.end_round);
`endif

endmodule

bind ccd_tenant_sched ccd_tenant_sched_sva u_ccd_tenant_sched_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_wheel_port        (seq_wheel_port),
    .tns_pck_alloc_valid   (tns_pck_alloc_valid),
    .tns_pck_alloc         (tns_pck_alloc),
    .tns_pck_query_valid   (tns_pck_query_valid),
    .tns_pck_query_port    (tns_pck_query_port),
    .tns_tcs_cmd_valid     (tns_tcs_cmd_valid),
    .tns_tcs_cmd           (tns_tcs_cmd),
    .tns_seq_done          (tns_seq_done),
    .tns_seq_cut           (tns_seq_cut),
    .seq_all_abort         (seq_all_abort),
    .seq_all_phase         (seq_all_phase),
    .seq_all_phase_start   (seq_all_phase_start),
    .boundary_first        (boundary_first),
    .turn_s3               (turn_s3),
    .take_start_s3         (take_start_s3),
    .charge_valid_s5       (valid_s5),
    .charge_s5             (charge_s5),
    .tns_sts_stat_valid    (tns_sts_stat_valid),
    .tns_sts_stat          (tns_sts_stat),
    .plc_tns_cap_valid     (plc_tns_cap_valid),
    .tcs_tns_idle          (tcs_tns_idle),
    .capacity              (capacity),
    .budget                (budget),
    .budget_spent          (budget_spent),
    .budget_free           (budget_free),
    .budget_empty          (budget_empty),
    .needy                 (needy),
    .surplus_first         (surplus_first),
    .reserve_s5            (reserve_s5),
    .charge_port_s5        (charge_s5.port),
    .charge_tenant_s5      (charge_s5.tenant),
    .tcs_tns_count_zero    (tcs_tns_count_zero),
    .charge_overhead_s5    (charge_s5.overhead),
    .port_s0               (port_s0),
    .port_s3               (port_s3),
    .state_s3              (state_s3),
    .state                 (state),
    .take_pending          (take_pending),
    .close_running         (close_running),
    .aborted               (aborted),
    .tcs_tns_current_valid (tcs_tns_current_valid),
    .tcs_tns_next_valid    (tcs_tns_next_valid),
    .tcs_tns_select_pending(tcs_tns_select_pending),
    .settling              (settling),
    .sit_out               (sit_out),
    .tenant_start          (tenant_start),
    .start_write_s7        (start_write_s7),
    .start_read_s7         (start_read_s7)
);
