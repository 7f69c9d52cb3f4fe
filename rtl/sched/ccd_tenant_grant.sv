// ============================================================================
// ccd_tenant_grant.sv  Stage-4 grant size and take after a round end
// ============================================================================

module ccd_tenant_grant
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  port_cfg_t [PORTS-1:0] cfg_all_port,
    input  logic                  tns_grant_valid_s4,
    input  turn_t                 tns_grant_turn_s4,
    input  logic                  pck_tns_query_tcont_has,
    input  logic                  pck_tns_query_onu_has,
    output logic                  grant_tns_valid_s5,
    output charge_t               grant_tns_charge_s5
);

  // ==========================================================================
  // Grant size
  // ==========================================================================

  turn_t turn_s4;
  logic  onu_has_s4;
  logic  next_has_s4;

  assign turn_s4     = tns_grant_turn_s4;
  assign onu_has_s4  = pck_tns_query_onu_has;
  assign next_has_s4 = pck_tns_query_tcont_has;

  function automatic grant_t grant_size(logic [ROUND_W-1:0] grain_or_round,
                                        logic [ROUND_W-1:0] round_left, logic [WORD_W-1:0] limit,
                                        logic covered);
    logic   [ WORD_W-1:0] first_cut;
    logic   [ROUND_W-1:0] rest;
    logic                 tail;
    grant_t               grant;
    first_cut = (WORD_W'(grain_or_round) < limit) ? WORD_W'(grain_or_round) : limit;
    rest = round_left - ROUND_W'(first_cut);
    tail = (rest != '0) && (rest < ROUND_W'(MIN_GRANT));
    grant.words = (tail && covered) ? WORD_W'(round_left) : first_cut;
    grant.end_round = (rest == '0) || tail;
    return grant;
  endfunction

  // Grant for either answer of the ONU query, each formed from the stage-4
  // register alone and chosen when the answer arrives. The answer comes late
  // in the cycle, so it must meet only the choice. Both grants are kept nets:
  // without that, synthesis shared one compare and one subtraction between
  // them and put the answer in front of them.
  (* keep *) grant_t grant_full_s4;
  (* keep *) grant_t grant_less_s4;
  grant_t            grant_s4;

  assign grant_full_s4 = grant_size(
      turn_s4.grain_or_round,
      turn_s4.current.round_left,
      turn_s4.tokens_full,
      turn_s4.tokens_cover && turn_s4.capacity_cover_full
  );
  assign grant_less_s4 = grant_size(
      turn_s4.grain_or_round,
      turn_s4.current.round_left,
      turn_s4.tokens_less,
      turn_s4.tokens_cover && turn_s4.capacity_cover_less
  );
  assign grant_s4 = onu_has_s4 ? grant_full_s4 : grant_less_s4;

  // ==========================================================================
  // Take after a round end
  // ==========================================================================

  logic        [SURPLUS_W+1:0] beyond_round_s4;
  logic                        may_leave_s4;
  sched_take_e                 follow_s4;
  logic                        follow_reserve_s4;
  logic                        follow_wait_s4;

  // Surplus beyond the round. Below 16 the T-CONT may leave at the round end.
  assign beyond_round_s4 = (SURPLUS_W + 2)'(turn_s4.current.na) +
                           (SURPLUS_W + 2)'(turn_s4.current.be) -
                           (SURPLUS_W + 2)'(turn_s4.current.round_left);
  assign may_leave_s4 = beyond_round_s4 < (SURPLUS_W + 2)'(MIN_GRANT);

  // The take travels with the round-end dispatch. Each choice below comes
  // out the same whatever other tenants do before the T-CONT scheduler
  // carries it out, so the port goes on with other tenants meanwhile. A
  // T-CONT that may leave without a sure successor is taken in later port
  // turns with the port held, because its tenant may have to sit out.
  always_comb begin
    follow_s4         = TAKE_NONE;
    follow_reserve_s4 = 1'b0;
    follow_wait_s4    = 1'b0;
    if (turn_s4.next_valid) begin
      if (next_has_s4) begin
        follow_s4 = TAKE_PROMOTE;
      end else if (turn_s4.budget_free) begin
        follow_s4         = TAKE_PROMOTE;
        follow_reserve_s4 = 1'b1;
      end else if (!turn_s4.budget_empty) begin
        follow_wait_s4 = 1'b1;
      end else if (!may_leave_s4) begin
        follow_s4 = TAKE_SET_ASIDE;
      end
    end else if (turn_s4.budget_empty && !may_leave_s4) begin
      follow_s4 = TAKE_SELECT;
    end
  end

  // The finish tag is taken over l, the first dispatch of a full round,
  // which takes the whole round when D leaves a rest below 16
  function automatic logic [WORD_W-1:0] finish_words(logic [WORD_W-1:0] limit,
                                                     logic [WORD_W-1:0] max_alloc);
    return ((WORD_W + 1)'(limit) + (WORD_W + 1)'(MIN_GRANT - 1) >= (WORD_W + 1)'(max_alloc)) ?
        max_alloc : limit;
  endfunction

  // ==========================================================================
  // Stage 5 register
  // ==========================================================================

  logic      dispatch_s4;
  sched_op_e take_op_s4;

  // A round end waits while the next selection may still move v[t], and
  // while open reservations leave it unsure whether the budget is spent
  assign dispatch_s4 = tns_grant_valid_s4 && turn_s4.turn == TURN_DISPATCH &&
                       !(grant_s4.end_round && (turn_s4.select_pending || follow_wait_s4));
  assign take_op_s4 = (turn_s4.budget_empty && !next_has_s4) ? SCHED_SET_ASIDE : SCHED_PROMOTE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_tns_valid_s5 <= 1'b0;
    end else begin
      grant_tns_valid_s5 <= tns_grant_valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_tns_charge_s5 <= '0;
    end else if (tns_grant_valid_s4) begin
      grant_tns_charge_s5 <= '{
          turn: turn_s4.turn,
          port: turn_s4.port,
          tenant: turn_s4.tenant,
          dispatch: dispatch_s4,
          write_vtime: turn_s4.write_vtime && (turn_s4.turn != TURN_DISPATCH || dispatch_s4),
          vtime_step: turn_s4.vtime_step,
          from_min: turn_s4.from_min,
          current: turn_s4.current,
          words: grant_s4.words,
          end_round: grant_s4.end_round,
          new_alloc: !next_has_s4,
          overhead: onu_has_s4 ? '0 : turn_s4.overhead,
          take_op: take_op_s4,
          follow: follow_s4,
          follow_reserve: follow_reserve_s4,
          tenant_words:
          (
          turn_s4.turn == TURN_BOUNDARY
          ) ?
          finish_words(turn_s4.dispatch_limit, cfg_all_port[turn_s4.port].max_alloc)
          :
          grant_s4.words,
          total_words:
          (
          turn_s4.turn == TURN_BOUNDARY
          ) ?
          cfg_all_port[turn_s4.port].max_alloc
          :
          grant_s4.words
      };
    end
  end

  logic unused_fields;
  assign unused_fields = ^{turn_s4.write_vtime, turn_s4.vtime_step, turn_s4.from_min,
                           turn_s4.weight, turn_s4.weight_total};

endmodule
