// ============================================================================
// ccd_tenant_sched.sv  Tenant tags, virtual time and the dispatch loop
// ============================================================================

module ccd_tenant_sched
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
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
    input  logic          [   PORTS-1:0]                                tcs_tns_idle,
    input  logic          [   PORTS-1:0]                                tcs_tns_phase_done,
    output logic                                                        tns_sts_stat_valid,
    output tenant_stat_t                                                tns_sts_stat,
    output logic          [   PORTS-1:0]                                tns_seq_done,
    output logic                                                        tns_seq_init_done
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================

  localparam int unsigned DemandW = 28;
  localparam int unsigned WcW = 11;

  typedef enum logic [2:0] {
    TNS_IDLE          = 3'd0,
    TNS_BOUNDARY      = 3'd1,
    TNS_WAIT          = 3'd2,
    TNS_SURPLUS_START = 3'd3,
    TNS_SURPLUS       = 3'd4,
    TNS_CLOSE         = 3'd5,
    TNS_STATS         = 3'd6
  } tns_state_e;

  // Work of one port turn, decided in stage 3
  typedef enum logic [2:0] {
    TURN_NONE      = 3'd0,
    TURN_DISPATCH  = 3'd1,
    TURN_TAKE_NEXT = 3'd2,
    TURN_SELECT    = 3'd3,
    TURN_BOUNDARY  = 3'd4,
    TURN_END_PHASE = 3'd5,
    TURN_STATS     = 3'd6
  } turn_e;

  // ==========================================================================
  // Per port and tenant state
  // ==========================================================================

  tag_t                                       tenant_start     [PORTS] [TENANTS];
  tag_t                                       grain_inc        [PORTS] [TENANTS];
  tag_t                                       max_alloc_inc    [PORTS] [TENANTS];
  logic       [      WORD_W-1:0]              tokens           [PORTS] [TENANTS];
  logic       [      WORD_W-1:0]              min_left         [PORTS] [TENANTS];
  logic       [        WORD_W:0]              guaranteed_sum   [PORTS] [TENANTS];
  logic       [     DemandW-1:0]              demand_sum       [PORTS] [TENANTS];
  logic       [        WORD_W:0]              surplus_sum      [PORTS] [TENANTS];
  logic       [       PORTS-1:0][TENANTS-1:0] sit_out;
  logic       [       PORTS-1:0][TENANTS-1:0] enabled_before;

  tag_t                                       vtime            [PORTS];
  logic       [       CAP_W-1:0]              capacity         [PORTS];
  logic       [RECORD_CNT_W-1:0]              budget           [PORTS];
  tns_state_e                                 state            [PORTS];
  logic       [    TENANT_W-1:0]              step_index       [PORTS];
  logic       [       PORTS-1:0]              take_pending;
  logic       [    TENANT_W-1:0]              take_tenant      [PORTS];
  logic       [       PORTS-1:0]              boundary_request;
  logic       [       PORTS-1:0]              surplus_request;
  logic       [       PORTS-1:0]              abort_request;
  logic       [       PORTS-1:0]              aborted;
  logic       [       PORTS-1:0]              end_sent;
  logic       [       PORTS-1:0]              end_done;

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

  always_comb begin
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      candidate_s0[tenant] = cfg_all_tenant[port_s0][tenant].enable &&
                             tcs_tns_backlogged[port_s0][tenant] &&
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

  logic                selected_s3;
  logic                winner_valid_s3;
  logic [TENANT_W-1:0] winner_index_s3;
  logic                from_min_s3;
  tag_t                vtime_step_s3;
  logic [     WcW-1:0] weight_total_s3;

  ccd_tenant_select #(
      .WEIGHT_TOTAL_W(WcW)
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
  // Stage 3: port turn decision
  // ==========================================================================

  // Stage 3 to 4 payload
  typedef struct packed {
    turn_e                   turn;
    logic [PORT_W-1:0]       port;
    logic [TENANT_W-1:0]     tenant;
    logic                    write_vtime;
    tag_t                    vtime_step;
    logic                    from_min;
    logic [WEIGHT_VAL_W-1:0] weight;
    logic [WcW-1:0]          weight_total;
    current_info_t           current;
    logic [ROUND_W-1:0]      grain_or_round;
    logic [CAP_W-1:0]        overhead;
    logic [WORD_W-1:0]       tokens_full;
    logic [WORD_W-1:0]       tokens_less;
    logic                    tokens_cover;
    logic                    capacity_cover_full;
    logic                    capacity_cover_less;
    logic                    select_pending;
    logic                    budget_zero;
  } turn_t;

  tns_state_e                   state_s3;
  logic          [TENANT_W-1:0] tenant_s3;
  current_info_t                current_s3;
  logic          [   CAP_W-1:0] capacity_s3;
  logic          [   CAP_W-1:0] overhead_s3;
  logic          [   CAP_W-1:0] capacity_less_s3;
  logic          [  WORD_W-1:0] tokens_s3;
  logic          [  WORD_W-1:0] grain_s3;
  logic          [ ROUND_W-1:0] round_s3;
  logic                         phase_over_s3;
  turn_t                        turn_s3;
  logic                         sit_out_s3;
  logic                         continued_s3;
  logic                         take_s3;

  assign state_s3 = state[port_s3];
  assign take_s3 = take_pending[port_s3] || (selected_s3 && !phase_over_s3 &&
                                             !tcs_tns_current_valid[port_s3][winner_index_s3]);
  assign tenant_s3 = take_pending[port_s3] ? take_tenant[port_s3] : winner_index_s3;
  assign current_s3 = tcs_tns_current[port_s3][tenant_s3];
  assign capacity_s3 = capacity[port_s3];
  assign overhead_s3 = CAP_W'(cfg_all_profile[port_s3][current_s3.profile].overhead);
  assign capacity_less_s3 = capacity_s3 - overhead_s3;
  assign tokens_s3 = tokens[port_s3][tenant_s3];
  assign grain_s3 = cfg_all_port[port_s3].grain;
  assign round_s3 = current_s3.round_left;
  assign phase_over_s3 = !winner_valid_s3 ||
                         (capacity_s3 < CAP_W'(MIN_GRANT) + CAP_W'(cfg_all_hmax[port_s3])) ||
                         abort_request[port_s3];

  always_comb begin
    turn_s3 = '0;
    turn_s3.port = port_s3;
    turn_s3.tenant = tenant_s3;
    turn_s3.current = current_s3;
    turn_s3.vtime_step = vtime_step_s3;
    turn_s3.from_min = from_min_s3;
    turn_s3.weight = WEIGHT_VAL_W'(cfg_all_tenant[port_s3][tenant_s3].weight) + 1'b1;
    turn_s3.weight_total = weight_total_s3;
    turn_s3.grain_or_round = (ROUND_W'(grain_s3) < round_s3) ? ROUND_W'(grain_s3) : round_s3;

    turn_s3.overhead = overhead_s3;
    turn_s3.tokens_full = (CAP_W'(tokens_s3) < capacity_s3) ? tokens_s3 : WORD_W'(capacity_s3);
    turn_s3.tokens_less = (CAP_W'(tokens_s3) < capacity_less_s3) ? tokens_s3 :
                          WORD_W'(capacity_less_s3);
    turn_s3.tokens_cover = (tokens_s3 >= round_s3);
    turn_s3.capacity_cover_full = (capacity_s3 >= CAP_W'(round_s3));
    turn_s3.capacity_cover_less = (capacity_less_s3 >= CAP_W'(round_s3));
    turn_s3.select_pending = tcs_tns_select_pending[port_s3][tenant_s3];
    turn_s3.budget_zero = (budget[port_s3] == '0);
    sit_out_s3 = 1'b0;
    continued_s3 = 1'b0;

    unique case (state_s3)
      TNS_BOUNDARY: begin
        turn_s3.turn   = TURN_BOUNDARY;
        turn_s3.tenant = step_index[port_s3];
        turn_s3.weight = WEIGHT_VAL_W'(cfg_all_tenant[port_s3][step_index[port_s3]].weight) + 1'b1;
      end
      TNS_CLOSE: begin
        if (!end_sent[port_s3] && tcs_tns_idle[port_s3]) turn_s3.turn = TURN_END_PHASE;
      end
      TNS_STATS: begin
        turn_s3.turn   = TURN_STATS;
        turn_s3.tenant = step_index[port_s3];
      end
      TNS_SURPLUS: begin
        if (take_s3) begin
          if (!tcs_tns_idle[port_s3]) begin
            turn_s3.turn = TURN_NONE;
          end else if (tcs_tns_current_valid[port_s3][tenant_s3]) begin
            continued_s3 = 1'b1;
          end else if (tcs_tns_next_valid[port_s3][tenant_s3]) begin
            turn_s3.turn = TURN_TAKE_NEXT;
          end else if (tcs_tns_backlogged[port_s3][tenant_s3]) begin
            turn_s3.turn = TURN_SELECT;
          end else begin
            sit_out_s3 = 1'b1;
          end
          turn_s3.write_vtime = selected_s3 && !take_pending[port_s3];
        end else if (selected_s3 && !phase_over_s3) begin
          turn_s3.write_vtime = 1'b1;
          if (tcs_tns_cmd_ready[port_s3]) turn_s3.turn = TURN_DISPATCH;
        end
      end
      default: ;
    endcase
  end

  // Allocation queries
  always_comb begin
    tns_pck_query_valid = 1'b0;
    tns_pck_query_port  = port_s3;
    tns_pck_query_tcont = current_s3.tcont;
    tns_pck_query_onu   = current_s3.onu;
    if (turn_s3.turn == TURN_DISPATCH) begin
      tns_pck_query_valid = 1'b1;
    end else if (turn_s3.turn == TURN_TAKE_NEXT) begin
      tns_pck_query_valid = 1'b1;
      tns_pck_query_tcont = tcs_tns_next_tcont[port_s3][tenant_s3];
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
  // Stage 4: grant size
  // ==========================================================================

  // Grant for either answer of the ONU query, chosen when the answer arrives
  typedef struct packed {
    logic [WORD_W-1:0] words;
    logic              end_round;
  } grant_t;

  grant_t    grant_full_s4;
  grant_t    grant_less_s4;
  grant_t    grant_s4;
  logic      dispatch_s4;
  logic      onu_has_s4;
  sched_op_e take_op_s4;

  assign onu_has_s4 = pck_tns_query_onu_has;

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

  always_comb begin
    grant_full_s4 = grant_size(
      turn_s4.grain_or_round,
      turn_s4.current.round_left,
      turn_s4.tokens_full,
      turn_s4.tokens_cover && turn_s4.capacity_cover_full
    );
    grant_less_s4 = grant_size(
      turn_s4.grain_or_round,
      turn_s4.current.round_left,
      turn_s4.tokens_less,
      turn_s4.tokens_cover && turn_s4.capacity_cover_less
    );
    grant_s4 = onu_has_s4 ? grant_full_s4 : grant_less_s4;

    // A round end waits while the next selection may still move v[t]
    dispatch_s4 = valid_s4 && turn_s4.turn == TURN_DISPATCH &&
                  !(grant_s4.end_round && turn_s4.select_pending);
    take_op_s4 = (turn_s4.budget_zero && !pck_tns_query_tcont_has) ? SCHED_SET_ASIDE :
                 SCHED_PROMOTE;
  end

  typedef struct packed {
    turn_e               turn;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic                dispatch;
    logic                write_vtime;
    tag_t                vtime_step;
    logic                from_min;
    current_info_t       current;
    logic [WORD_W-1:0]   words;
    logic                end_round;
    logic                new_alloc;
    logic [CAP_W-1:0]    overhead;
    sched_op_e           take_op;
    logic [WORD_W-1:0]   tenant_words;
    logic [WORD_W-1:0]   total_words;
  } charge_t;

  charge_t charge_s5;
  logic    valid_s5;
  logic    reserve_s5;

  // A T-CONT without an allocation reserves one when it becomes current
  assign reserve_s5 = valid_s5 && charge_s5.turn == TURN_TAKE_NEXT &&
                      charge_s5.take_op == SCHED_PROMOTE && charge_s5.new_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_s5 <= '0;
    end else if (valid_s4) begin
      charge_s5 <= '{
          turn: turn_s4.turn,
          port: turn_s4.port,
          tenant: turn_s4.tenant,
          dispatch: dispatch_s4,
          write_vtime: turn_s4.write_vtime,
          vtime_step: turn_s4.vtime_step,
          from_min: turn_s4.from_min,
          current: turn_s4.current,
          words: grant_s4.words,
          end_round: grant_s4.end_round,
          new_alloc: !pck_tns_query_tcont_has,
          overhead: onu_has_s4 ? '0 : turn_s4.overhead,
          take_op: take_op_s4,
          tenant_words:
          (
          turn_s4.turn == TURN_BOUNDARY
          ) ?
          cfg_all_port[turn_s4.port].grain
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

  // ==========================================================================
  // Tag increments: INC(q, w[t]) and INC(q, WC), or the boundary products
  // ==========================================================================

  logic                  inc_valid_s4;
  logic [    WSUM_W-1:0] tenant_weight_s4;
  logic [    WSUM_W-1:0] total_weight_s4;
  logic [INC_WORD_W-1:0] tenant_words_s5;
  logic [INC_WORD_W-1:0] total_words_s5;
  logic                  tenant_inc_valid_s7;
  logic                  total_inc_valid_s7;
  tag_t                  tenant_inc_s7;
  tag_t                  total_inc_s7;

  assign inc_valid_s4 = valid_s4 && (turn_s4.turn == TURN_DISPATCH || turn_s4.turn == TURN_BOUNDARY);
  assign tenant_weight_s4 = WSUM_W'(turn_s4.weight);
  assign total_weight_s4 = (turn_s4.turn == TURN_BOUNDARY) ? WSUM_W'(turn_s4.weight) :
                           WSUM_W'(turn_s4.weight_total);
  assign tenant_words_s5 = INC_WORD_W'(charge_s5.tenant_words);
  assign total_words_s5 = INC_WORD_W'(charge_s5.total_words);

  ccd_tag_inc u_tenant_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (inc_valid_s4),
      .caller_inc_weight_s0(tenant_weight_s4),
      .caller_inc_words_s1 (tenant_words_s5),
      .inc_caller_valid_s3 (tenant_inc_valid_s7),
      .inc_caller_value_s3 (tenant_inc_s7)
  );

  ccd_tag_inc u_total_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (inc_valid_s4),
      .caller_inc_weight_s0(total_weight_s4),
      .caller_inc_words_s1 (total_words_s5),
      .inc_caller_valid_s3 (total_inc_valid_s7),
      .inc_caller_value_s3 (total_inc_s7)
  );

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
        end_round: charge_s5.end_round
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

  // Statistics beat
  logic [  PORT_W-1:0] stats_port_s5;
  logic [TENANT_W-1:0] stats_tenant_s5;
  logic [    WORD_W:0] stats_surplus_s5;
  logic [ DemandW-1:0] stats_demand_s5;

  assign stats_port_s5 = charge_s5.port;
  assign stats_tenant_s5 = charge_s5.tenant;
  assign stats_surplus_s5 = surplus_sum[stats_port_s5][stats_tenant_s5];
  assign stats_demand_s5 = demand_sum[stats_port_s5][stats_tenant_s5];
  assign tns_sts_stat_valid = valid_s5 && charge_s5.turn == TURN_STATS;
  assign tns_sts_stat = '{
          port: stats_port_s5,
          tenant: stats_tenant_s5,
          surplus_words: STAT_W'(stats_surplus_s5),
          unmet_words:
          (
          stats_demand_s5 > DemandW'(stats_surplus_s5)
          ) ?
          STAT_W'(stats_demand_s5 - DemandW'(stats_surplus_s5))
          : '0,
          starved: (stats_demand_s5 != '0) && (stats_surplus_s5 == '0)
      };

  // ==========================================================================
  // Stages 6 and 7: tags
  // ==========================================================================

  // The start tag is read at stage 5 rather than stage 7. Nothing writes the
  // tags of a port between its turn at stage 3 and its own stage-7 write,
  // because boundary clamps happen only in the port's stage-3 slot and the
  // previous turn of the port wrote eight cycles earlier.
  typedef struct packed {
    turn_e               turn;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic                dispatch;
    logic                write_vtime;
    logic                from_min;
    tag_t                vtime_step;
    tag_t                clamp;
    tag_t                start;
  } tag_stage_t;

  // Stage 7 keeps only the operands of the final adds
  typedef struct packed {
    logic dispatch;
    logic from_min;
    tag_t vtime_step;
    tag_t clamp;
    tag_t start;
    tag_t clamp_gap;
  } tag_write_t;

  tag_stage_t                          tag_s6;
  tag_write_t                          tag_s7;
  logic                                valid_s6;
  logic       [PORTS-1:0][TENANTS-1:0] start_write_s7;
  logic       [PORTS-1:0][TENANTS-1:0] inc_write_s7;
  logic       [PORTS-1:0]              vtime_write_s7;
  logic       [PORTS-1:0]              boundary_done_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s6 <= '0;
    end else if (valid_s5) begin
      tag_s6 <= '{
          turn: charge_s5.turn,
          port: charge_s5.port,
          tenant: charge_s5.tenant,
          dispatch: charge_s5.dispatch,
          write_vtime: charge_s5.write_vtime,
          from_min: charge_s5.from_min,
          vtime_step: charge_s5.vtime_step,
          clamp: charge_s5.vtime_step + max_alloc_inc[charge_s5.port][charge_s5.tenant],
          start: tenant_start[charge_s5.port][charge_s5.tenant]
      };
    end
  end

  // Clamp distance, so stage 7 compares with one add beside the charge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s7 <= '0;
    end else if (valid_s6) begin
      tag_s7 <= '{
          dispatch: tag_s6.dispatch,
          from_min: tag_s6.from_min,
          vtime_step: tag_s6.vtime_step,
          clamp: tag_s6.clamp,
          start: tag_s6.start,
          clamp_gap: tag_s6.clamp - tag_s6.start
      };
    end
  end

  // Write enables decoded a cycle early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_write_s7   <= '0;
      inc_write_s7     <= '0;
      vtime_write_s7   <= '0;
      boundary_done_s7 <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic own_s6;
        own_s6 = valid_s6 && tag_s6.port == PORT_W'(port);
        vtime_write_s7[port] <= own_s6 && tag_s6.write_vtime;
        boundary_done_s7[port] <= own_s6 && tag_s6.turn == TURN_BOUNDARY &&
                                  tag_s6.tenant == TENANT_W'(TENANTS - 1);
        for (int tenant = 0; tenant < TENANTS; tenant++) begin
          start_write_s7[port][tenant] <= own_s6 && tag_s6.tenant == TENANT_W'(tenant) &&
                                          tag_s6.dispatch;
          inc_write_s7[port][tenant] <= own_s6 && tag_s6.tenant == TENANT_W'(tenant) &&
                                        tag_s6.turn == TURN_BOUNDARY;
        end
      end
    end
  end

  // Charge and clamp side by side. The clamp wins when the charged tag lies
  // after it, that is when clamp - (start + inc) is negative.
  tag_t start_charged_s7;
  tag_t clamp_over_s7;
  tag_t start_new_s7;
  tag_t vtime_new_s7;

  assign start_charged_s7 = tag_s7.start + tenant_inc_s7;
  assign clamp_over_s7 = tag_s7.clamp_gap - tenant_inc_s7;
  assign start_new_s7 = (tag_s7.from_min && clamp_over_s7[TAG_W-1]) ? tag_s7.clamp :
                        start_charged_s7;
  assign vtime_new_s7 = tag_s7.vtime_step + (tag_s7.dispatch ? total_inc_s7 : '0);

  // ==========================================================================
  // State updates
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic own_s3;
    logic own_s5;
    logic pass_here;

    assign own_s3 = (port_s3 == PORT_W'(port));
    assign own_s5 = valid_s5 && charge_s5.port == PORT_W'(port);
    assign pass_here = sla_tns_pass_valid && sla_tns_pass_port == PORT_W'(port);

    // Phase requests
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_request[port] <= 1'b0;
        surplus_request[port]  <= 1'b0;
        abort_request[port]    <= 1'b0;
      end else begin
        if (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_BOUNDARY) begin
          boundary_request[port] <= 1'b1;
        end else if (own_s3 && (state[port] == TNS_IDLE || state[port] == TNS_WAIT)) begin
          boundary_request[port] <= 1'b0;
        end
        if (seq_all_phase_start[port] && seq_all_phase[port] == PHASE_SURPLUS) begin
          surplus_request[port] <= 1'b1;
        end else if ((seq_all_phase_start[port] && seq_all_phase[port] == PHASE_BOUNDARY) ||
                     (own_s3 && state[port] == TNS_WAIT && !boundary_request[port])) begin
          surplus_request[port] <= 1'b0;
        end
        if (seq_all_abort[port]) begin
          abort_request[port] <= 1'b1;
        end else if (own_s3 && state[port] != TNS_SURPLUS) begin
          abort_request[port] <= 1'b0;
        end
      end
    end

    // Capacity and budget
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capacity[port] <= '0;
        budget[port]   <= '0;
      end else if (plc_tns_cap_valid[port]) begin
        capacity[port] <= plc_tns_capacity[port];
        budget[port]   <= plc_tns_budget[port];
      end else if (own_s5 && charge_s5.dispatch) begin
        capacity[port] <= capacity[port] - CAP_W'(charge_s5.words) - charge_s5.overhead;
      end else if (own_s5 && reserve_s5) begin
        budget[port] <= budget[port] - 1'b1;
      end
    end

    // Port sequence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state[port]        <= TNS_IDLE;
        step_index[port]   <= '0;
        aborted[port]      <= 1'b0;
        end_sent[port]     <= 1'b0;
        end_done[port]     <= 1'b0;
        take_pending[port] <= 1'b0;
        take_tenant[port]  <= '0;
      end else begin
        if (tcs_tns_phase_done[port]) end_done[port] <= 1'b1;
        if (own_s3) begin
          unique case (state[port])
            TNS_IDLE, TNS_WAIT: begin
              if (boundary_request[port]) begin
                state[port]      <= TNS_BOUNDARY;
                step_index[port] <= '0;
              end else if (state[port] == TNS_WAIT && surplus_request[port]) begin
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
              if (take_s3 && !abort_request[port]) begin
                if (turn_s3.turn == TURN_NONE) begin
                  take_pending[port] <= !sit_out_s3 && !continued_s3;
                  take_tenant[port]  <= tenant_s3;
                end
              end else if (selected_s3 && phase_over_s3) begin
                state[port]        <= TNS_CLOSE;
                aborted[port]      <= abort_request[port];
                take_pending[port] <= 1'b0;
                end_sent[port]     <= 1'b0;
                end_done[port]     <= 1'b0;
              end else if (abort_request[port]) begin
                state[port]        <= TNS_CLOSE;
                aborted[port]      <= 1'b1;
                take_pending[port] <= 1'b0;
                end_sent[port]     <= 1'b0;
                end_done[port]     <= 1'b0;
              end
            end
            TNS_CLOSE: begin
              if (turn_s3.turn == TURN_END_PHASE) end_sent[port] <= 1'b1;
              if (end_done[port]) begin
                state[port]      <= TNS_STATS;
                step_index[port] <= '0;
              end
            end
            TNS_STATS: begin
              step_index[port] <= step_index[port] + 1'b1;
              if (step_index[port] == TENANT_W'(TENANTS - 1)) state[port] <= TNS_IDLE;
            end
            default: state[port] <= TNS_IDLE;
          endcase
        end

        // Take outcome, known two cycles after the decision
        if (own_s5) begin
          if (charge_s5.turn == TURN_TAKE_NEXT || charge_s5.turn == TURN_SELECT) begin
            take_pending[port] <= !(charge_s5.turn == TURN_TAKE_NEXT &&
                                    charge_s5.take_op == SCHED_PROMOTE);
            take_tenant[port] <= charge_s5.tenant;
          end else if (charge_s5.dispatch && charge_s5.end_round) begin
            take_pending[port] <= 1'b1;
            take_tenant[port]  <= charge_s5.tenant;
          end
        end
      end
    end

    // Phase done pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tns_seq_done[port] <= 1'b0;
      end else begin
        tns_seq_done[port] <= boundary_done_s7[port] ||
                              (own_s5 && charge_s5.turn == TURN_STATS &&
                               charge_s5.tenant == TENANT_W'(TENANTS - 1) && !aborted[port]);
      end
    end

    // Virtual time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vtime[port] <= '0;
      end else if (vtime_write_s7[port]) begin
        vtime[port] <= vtime_new_s7;
      end
    end

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic              own_tenant_s5;
      logic              boundary_first;
      logic              surplus_first;
      logic              low_tokens;
      logic              config_enable;
      logic [WORD_W-1:0] config_max_rate;
      logic [WORD_W-1:0] config_min_rate;


      assign own_tenant_s5 = own_s5 && charge_s5.tenant == TENANT_W'(tenant);
      assign boundary_first = own_s3 && state[port] == TNS_BOUNDARY && step_index[port] == '0;
      assign surplus_first = own_s3 && state[port] == TNS_SURPLUS_START;
      assign low_tokens = tokens[port][tenant] < WORD_W'(MIN_GRANT);
      assign config_enable = cfg_all_tenant[port][tenant].enable;
      assign config_max_rate = cfg_all_tenant[port][tenant].max_rate;
      assign config_min_rate = cfg_all_tenant[port][tenant].min_rate;

      // Start tag: boundary clamps and dispatch charges
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tenant_start[port][tenant] <= '0;
        end else if (boundary_first) begin
          if (config_enable && !enabled_before[port][tenant]) begin
            tenant_start[port][tenant] <= vtime[port];
          end else if (!tcs_tns_backlogged[port][tenant] || low_tokens) begin
            tenant_start[port][tenant] <= tag_max(tenant_start[port][tenant], vtime[port]);
          end
        end else if (start_write_s7[port][tenant]) begin
          tenant_start[port][tenant] <= start_new_s7;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enabled_before[port][tenant] <= 1'b0;
        end else if (boundary_first) begin
          enabled_before[port][tenant] <= config_enable;
        end
      end

      // Boundary products INC(grain, w) and INC(max_alloc, w)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grain_inc[port][tenant]     <= '0;
          max_alloc_inc[port][tenant] <= '0;
        end else if (inc_write_s7[port][tenant]) begin
          grain_inc[port][tenant]     <= tenant_inc_s7;
          max_alloc_inc[port][tenant] <= total_inc_s7;
        end
      end

      // Tokens, minimum rate and sit-out
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tokens[port][tenant]   <= '0;
          min_left[port][tenant] <= '0;
          sit_out[port][tenant]  <= 1'b0;
        end else if (boundary_first) begin
          tokens[port][tenant]  <= config_max_rate;
          sit_out[port][tenant] <= 1'b0;
        end else if (surplus_first) begin
          min_left[port][tenant] <= (guaranteed_sum[port][tenant] < (WORD_W + 1)'(config_min_rate)) ?
                                    config_min_rate - WORD_W'(guaranteed_sum[port][tenant]) : '0;
        end else if (own_tenant_s5 && charge_s5.dispatch) begin
          tokens[port][tenant] <= tokens[port][tenant] - charge_s5.words;
          min_left[port][tenant] <= (min_left[port][tenant] > charge_s5.words) ?
                                    min_left[port][tenant] - charge_s5.words : '0;
        end else if (own_s3 && state[port] == TNS_SURPLUS && sit_out_s3 &&
                     tenant_s3 == TENANT_W'(tenant)) begin
          sit_out[port][tenant] <= 1'b1;
        end
      end

      // Statistics accumulators
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          guaranteed_sum[port][tenant] <= '0;
          demand_sum[port][tenant]     <= '0;
        end else if (boundary_first) begin
          guaranteed_sum[port][tenant] <= '0;
          demand_sum[port][tenant]     <= '0;
        end else if (pass_here && sla_tns_pass_tenant == TENANT_W'(tenant)) begin
          guaranteed_sum[port][tenant] <= saturate_add(
              guaranteed_sum[port][tenant], sla_tns_pass_guaranteed
          );
          demand_sum[port][tenant] <= demand_sum[port][tenant] + DemandW'(sla_tns_pass_surplus);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          surplus_sum[port][tenant] <= '0;
        end else if (boundary_first) begin
          surplus_sum[port][tenant] <= '0;
        end else if (own_tenant_s5 && charge_s5.dispatch) begin
          surplus_sum[port][tenant] <= surplus_sum[port][tenant] + (WORD_W + 1)'(charge_s5.words);
        end
      end
    end
  end

  function automatic logic [WORD_W:0] saturate_add(logic [WORD_W:0] sum, logic [WORD_W-1:0] add);
    logic [WORD_W+1:0] wide;
    wide = {1'b0, sum} + (WORD_W + 2)'(add);
    return wide[WORD_W+1] ? '1 : wide[WORD_W:0];
  endfunction

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{tenant_inc_valid_s7, total_inc_valid_s7};

endmodule
