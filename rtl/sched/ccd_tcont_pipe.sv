// ============================================================================
// ccd_tcont_pipe.sv  Operation pipeline, tag tables and calendar queues
// ============================================================================

module ccd_tcont_pipe
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  port_cfg_t    [       PORTS-1:0]                          tcs_pipe_cfg,
    input  logic                                                     tcs_pipe_init_busy,
    input  logic         [     TCONT_W-1:0]                          tcs_pipe_init_index,
    input  logic                                                     tcs_pipe_valid_s0,
    input  op_t                                                      tcs_pipe_op_s0,
    input  tag_t         [       PORTS-1:0][TENANTS-1:0]             tcs_pipe_vtime,
    input  logic         [       PORTS-1:0][TENANTS-1:0][WSUM_W-1:0] tcs_pipe_weight_sum,
    input  logic         [       PORTS-1:0][TENANTS-1:0]             tcs_pipe_next_valid,
    input  tag_t         [       PORTS-1:0][TENANTS-1:0]             tcs_pipe_next_finish,
    input  logic         [       PORTS-1:0][TENANTS-1:0]             tcs_pipe_select_pending,
    input  logic         [       PORTS-1:0][TENANTS-1:0]             tcs_pipe_count_zero,
    input  logic         [       PORTS-1:0]                          tcs_pipe_cal_ready,
    output logic         [       PORTS-1:0]                          pipe_tcs_cal_valid,
    output cal_req_t     [       PORTS-1:0]                          pipe_tcs_cal_req,
    output logic         [       PORTS-1:0]                          pipe_tcs_cal_may_raise,
    output cal_count_t   [       PORTS-1:0]                          pipe_tcs_queue_count,
    output aside_count_t [       PORTS-1:0]                          pipe_tcs_aside_count,
    output logic         [       PORTS-1:0]                          pipe_tcs_in_flight,
    output tag_entry_t   [       PORTS-1:0]                          pipe_tcs_entry_s2,
    output logic                                                     pipe_tcs_valid_s2,
    output op_t                                                      pipe_tcs_op_s2,
    output logic                                                     pipe_tcs_valid_s6,
    output op_t                                                      pipe_tcs_op_s6,
    output logic                                                     pipe_tcs_charge_valid_s6,
    output tag_t                                                     pipe_tcs_vtime_new_s6,
    output logic                                                     pipe_tcs_valid_s7,
    output op_t                                                      pipe_tcs_op_s7,
    output decision_t                                                pipe_tcs_decision_s7,
    output cal_push_t                                                pipe_tcs_push_s7,
    output logic         [       PORTS-1:0][        1:0]             pipe_tcs_pushes,
    output logic                                                     pipe_tcs_select_push_s7,
    output logic                                                     pipe_tcs_select_raise_s7,
    output logic                                                     pipe_tcs_follow_s7,
    output logic                                                     pipe_tcs_take_read_s7,
    output logic                                                     pipe_tcs_take_empty_s7,
    output round_t                                                   pipe_tcs_take_round_s7,
    output logic                                                     pipe_tcs_round_end_s7,
    output logic                                                     pipe_tcs_continue_s7,
    output logic                                                     pipe_tcs_lookahead_s7,
    output logic         [     ROUND_W-1:0]                          pipe_tcs_length_s7,
    output logic         [WEIGHT_VAL_W-1:0]                          pipe_tcs_weight_s7
);

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  stage_valid_t                    valid_s;
  op_t                             op_s        [TCS_STAGES];
  decision_t                       decision_s  [         6];
  logic         [     ROUND_W-1:0] length_s    [TCS_STAGES];
  logic         [WEIGHT_VAL_W-1:0] weight_new_s[TCS_STAGES];
  decision_t                       decision_s2;

  assign op_s[0]         = tcs_pipe_op_s0;
  assign decision_s[0]   = '0;
  assign decision_s[1]   = '0;
  assign decision_s[2]   = decision_s2;
  assign length_s[0]     = '0;
  assign weight_new_s[0] = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[TCS_STAGES-2:1], tcs_pipe_valid_s0};
    end
  end

  for (genvar stage = 1; stage < TCS_STAGES; stage++) begin : g_stage
    logic stage_enable;
    assign stage_enable = (stage == 1) ? tcs_pipe_valid_s0 : valid_s[stage-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_s[stage] <= '0;
      end else if (stage_enable) begin
        op_s[stage] <= op_s[stage-1];
      end
    end

    if (stage > 2 && stage < 6) begin : g_carry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          decision_s[stage] <= '0;
        end else if (stage_enable) begin
          decision_s[stage] <= decision_s[stage-1];
        end
      end
    end

    if (stage == 2) begin : g_length
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          length_s[stage]     <= '0;
          weight_new_s[stage] <= '0;
        end else if (stage_enable) begin
          length_s[stage] <= round_length(
              op_s[1].round.na, op_s[1].round.be, tcs_pipe_cfg[op_s[1].port].max_alloc
          );
          weight_new_s[stage] <= round_weight(
              op_s[1].round.na, op_s[1].round.weight_na, op_s[1].round.weight_be
          );
        end
      end
    end else begin : g_length_carry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          length_s[stage]     <= '0;
          weight_new_s[stage] <= '0;
        end else if (stage_enable) begin
          length_s[stage]     <= length_s[stage-1];
          weight_new_s[stage] <= weight_new_s[stage-1];
        end
      end
    end
  end

  // Ports with an operation between stages 1 and 7
  always_comb begin
    pipe_tcs_in_flight = '0;
    for (int stage = 1; stage < TCS_STAGES; stage++) begin
      if (valid_s[stage]) pipe_tcs_in_flight[op_s[stage].port] = 1'b1;
    end
  end

  // ==========================================================================
  // Tag table and set-aside list, one bank per port
  // ==========================================================================

  tag_entry_t               entry_read_s2  [PORTS];
  logic       [TCONT_W-1:0] aside_read_s1  [PORTS];
  tag_entry_t               entry_s2;
  tag_entry_t               write_entry_s7;
  logic       [TCONT_W-1:0] tcont_s1;

  // The drain reads its T-CONT from the set-aside list one stage earlier
  assign tcont_s1 = (op_s[1].op == OP_DRAIN) ? aside_read_s1[op_s[1].port] : op_s[1].tcont;

  // A round end that carries a promotion or set-aside reads the entry of
  // that T-CONT at stage 3. A set-aside goes on the list a cycle after
  // stage 7, because the round end's continue decision leaves no time to
  // reach the list memory in the same cycle.
  logic               follow_s7;
  logic               aside_take_s7;
  logic               aside_take_s8;
  logic [ PORT_W-1:0] aside_port_s8;
  logic [TCONT_W-1:0] aside_tcont_s8;

  // Tag table enables per port, decoded a stage early so that the port
  // compare stays off the memory address
  logic [  PORTS-1:0] bank_read_s1;
  logic [  PORTS-1:0] bank_take_read_s3;
  logic [  PORTS-1:0] bank_write_s7;

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic own_s0;
    logic aside_command_s1;

    assign own_s0 = tcs_pipe_valid_s0 && op_s[0].port == PORT_W'(port);
    assign aside_command_s1 = valid_s[1] && op_s[1].port == PORT_W'(port) && !op_s[1].empty &&
                              (op_s[1].op == OP_SET_ASIDE || op_s[1].op == OP_ASIDE);

    ccd_tcont_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .pipe_bank_init_busy(tcs_pipe_init_busy),
        .pipe_bank_init_index(tcs_pipe_init_index),
        .pipe_bank_read_s1(bank_read_s1[port]),
        .pipe_bank_read_tcont_s1(tcont_s1),
        .pipe_bank_write_s7(bank_write_s7[port]),
        .pipe_bank_write_tcont_s7(op_s[7].tcont),
        .pipe_bank_write_entry_s7(write_entry_s7),
        .pipe_bank_take_read_s3(bank_take_read_s3[port]),
        .pipe_bank_take_tcont_s3(op_s[3].take_tcont),
        .pipe_bank_aside_push(aside_command_s1 || (aside_take_s8 && aside_port_s8 == PORT_W'(port))),
        .pipe_bank_aside_pop_s0(own_s0 && op_s[0].op == OP_DRAIN),
        .pipe_bank_aside_tcont(aside_command_s1 ? op_s[1].tcont : aside_tcont_s8),
        .bank_pipe_entry_s2(entry_read_s2[port]),
        .bank_pipe_aside_tcont_s1(aside_read_s1[port]),
        .bank_pipe_aside_count(pipe_tcs_aside_count[port])
    );

    assign pipe_tcs_entry_s2[port] = entry_read_s2[port];
  end

  assign entry_s2 = entry_read_s2[op_s[2].port];

  // ==========================================================================
  // Stage 2: decision and tag arithmetic launch
  // ==========================================================================

  logic                  rebase_valid_s2;
  tag_t                  rebase_vtime_s2;
  logic [    WSUM_W-1:0] rebase_weight_s2;
  logic [INC_WORD_W-1:0] rebase_words_s2;
  logic                  rebase_window_s2;
  tag_t                  rebase_start_in_s2;
  logic                  charge_valid_s2;
  logic                  served_valid_s2;

  ccd_tcont_decide u_decide (
      .pipe_decide_op_s2           (op_s[2]),
      .pipe_decide_entry_s2        (entry_s2),
      .pipe_decide_max_alloc_s2    (tcs_pipe_cfg[op_s[2].port].max_alloc),
      .pipe_decide_length_s2       (length_s[2]),
      .pipe_decide_weight_s2       (weight_new_s[2]),
      .pipe_decide_vtime_s2        (tcs_pipe_vtime[op_s[2].port][op_s[2].tenant]),
      .pipe_decide_vtime_entry_s2  (tcs_pipe_vtime[op_s[2].port][entry_s2.tenant]),
      .decide_pipe_decision_s2     (decision_s2),
      .decide_pipe_rebase_vtime_s2 (rebase_vtime_s2),
      .decide_pipe_rebase_weight_s2(rebase_weight_s2),
      .decide_pipe_rebase_words_s2 (rebase_words_s2),
      .decide_pipe_rebase_window_s2(rebase_window_s2)
  );

  // The start tag keeps the entry's value, so a round end can reuse KEEP mode
  // with a zero start to obtain INC(L, wc) alone.
  assign rebase_start_in_s2 = (op_s[2].op == OP_ROUND_END) ? '0 : entry_s2.start;
  assign rebase_valid_s2 = valid_s[2] && (op_s[2].op == OP_PASS || op_s[2].op == OP_ROUND_END);
  assign charge_valid_s2 = valid_s[2] && (op_s[2].op == OP_DISPATCH || op_s[2].op == OP_ROUND_END);
  assign served_valid_s2 = valid_s[2] && op_s[2].op == OP_ROUND_END;

  tag_t rebase_start_s5;
  tag_t rebase_finish_s5;
  logic rebase_done_s5;
  logic rebase_moved_s5;

  ccd_tag_rebase u_rebase (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .caller_rebase_valid_s0 (rebase_valid_s2),
      .caller_rebase_mode_s0  (decision_s2.mode),
      .caller_rebase_start_s0 (rebase_start_in_s2),
      .caller_rebase_finish_s0(entry_s2.finish),
      .caller_rebase_vtime_s0 (rebase_vtime_s2),
      .caller_rebase_weight_s0(rebase_weight_s2),
      .caller_rebase_words_s0 (rebase_words_s2),
      .caller_rebase_window_s0(rebase_window_s2),
      .rebase_caller_valid_s3 (rebase_done_s5),
      .rebase_caller_start_s3 (rebase_start_s5),
      .rebase_caller_finish_s3(rebase_finish_s5),
      .rebase_caller_moved_s3 (rebase_moved_s5)
  );

  // INC(q, W[t]) for the tenant virtual time
  tag_t                  inc_charge_s5;
  logic                  charge_done_s5;
  logic [INC_WORD_W-1:0] charge_words_s3;
  logic [INC_WORD_W-1:0] served_words_s3;

  assign charge_words_s3 = INC_WORD_W'(op_s[3].words);
  assign served_words_s3 = INC_WORD_W'(op_s[3].round.served);

  ccd_tag_inc u_charge_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (charge_valid_s2),
      .caller_inc_weight_s0(tcs_pipe_weight_sum[op_s[2].port][op_s[2].tenant]),
      .caller_inc_words_s1 (charge_words_s3),
      .inc_caller_valid_s3 (charge_done_s5),
      .inc_caller_value_s3 (inc_charge_s5)
  );

  // INC(served, wr) for the finish tag of the round
  tag_t inc_served_s5;
  logic served_done_s5;

  ccd_tag_inc u_served_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (served_valid_s2),
      .caller_inc_weight_s0(WSUM_W'(op_s[2].round.round_weight)),
      .caller_inc_words_s1 (served_words_s3),
      .inc_caller_valid_s3 (served_done_s5),
      .inc_caller_value_s3 (inc_served_s5)
  );

  // ==========================================================================
  // Stages 5 to 7: tags of a round end, table write and calendar request
  // ==========================================================================

  tag_t      vtime_s5;
  tag_t      vtime_new_s5;
  tag_t      start_s5;
  decision_t decision_pass_s5;

  assign vtime_s5     = tcs_pipe_vtime[op_s[5].port][op_s[5].tenant];
  assign vtime_new_s5 = vtime_s5 + (charge_done_s5 ? inc_charge_s5 : '0);
  assign start_s5     = decision_s[5].entry.start;

  always_comb begin
    decision_pass_s5 = decision_s[5];
    if (op_s[5].op == OP_PASS && rebase_done_s5) begin
      decision_pass_s5.entry.start  = rebase_start_s5;
      decision_pass_s5.entry.finish = rebase_finish_s5;

      // A T-CONT that kept its place gets a reinsert when the window moves
      // its tags, so that one in a late list stays where it is.
      if (rebase_moved_s5 && decision_s[5].mode == REBASE_HOLD) begin
        decision_pass_s5.first_valid = 1'b1;
        decision_pass_s5.first_op    = CAL_REINSERT;
      end
    end
  end

  decision_t decision_s6;
  logic      charge_valid_s6;
  tag_t      f_round_s6;
  tag_t      vtime_new_s6;
  tag_t      inc_length_s6;

  // The charged v[t] is written from here rather than added again at every
  // tenant register, so the sum reaches one register in its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s6 <= 1'b0;
    end else begin
      charge_valid_s6 <= valid_s[5] && charge_done_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_s6   <= '0;
      f_round_s6    <= '0;
      vtime_new_s6  <= '0;
      inc_length_s6 <= '0;
    end else if (valid_s[5]) begin
      decision_s6   <= decision_pass_s5;
      f_round_s6    <= start_s5 + inc_served_s5;
      vtime_new_s6  <= vtime_new_s5;
      inc_length_s6 <= rebase_finish_s5;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_bank_enable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_read_s1[port]      <= 1'b0;
        bank_take_read_s3[port] <= 1'b0;
        bank_write_s7[port]     <= 1'b0;
      end else begin
        bank_read_s1[port] <= tcs_pipe_valid_s0 && op_s[0].port == PORT_W'(port);
        bank_take_read_s3[port] <= valid_s[2] && op_s[2].port == PORT_W'(port) &&
                                   op_s[2].op == OP_ROUND_END &&
                                   (op_s[2].take == TAKE_PROMOTE || op_s[2].take == TAKE_SET_ASIDE);
        bank_write_s7[port] <= valid_s[6] && decision_s6.write_entry &&
                               op_s[6].port == PORT_W'(port);
      end
    end
  end

  // A kept round starts at its finish tag, and the next round's finish tag
  // is formed here so that stage 7 only compares it.
  logic      start_due_s6;
  decision_t decision_s7;
  logic      start_due_s7;
  tag_t      finish_keep_s7;
  tag_t      vtime_new_s7;
  tag_t      f_round_s7;

  assign start_due_s6 = tag_le(f_round_s6, vtime_new_s6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_s7    <= '0;
      start_due_s7   <= 1'b0;
      finish_keep_s7 <= '0;
      vtime_new_s7   <= '0;
      f_round_s7     <= '0;
    end else if (valid_s[6]) begin
      decision_s7    <= decision_s6;
      start_due_s7   <= start_due_s6;
      finish_keep_s7 <= f_round_s6 + inc_length_s6;
      vtime_new_s7   <= vtime_new_s6;
      f_round_s7     <= f_round_s6;
    end
  end

  // The drain T-CONT came from the set-aside list and is carried here
  logic [TCONT_W-1:0] drain_tcont_s[TCS_STAGES];

  assign drain_tcont_s[0] = '0;
  assign drain_tcont_s[1] = tcont_s1;
  for (genvar stage = 2; stage < TCS_STAGES; stage++) begin : g_drain_tcont
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_tcont_s[stage] <= '0;
      end else if (valid_s[stage-1]) begin
        drain_tcont_s[stage] <= drain_tcont_s[stage-1];
      end
    end
  end

  // Round of the T-CONT that a round end's take moves, from the stage-3 read.
  // Its round weight is also the weight that a set-aside removes.
  tag_entry_t take_entry_s4;
  round_t     take_round_s5;
  round_t     take_round_s6;
  round_t     take_round_s7;

  assign take_entry_s4 = entry_read_s2[op_s[4].port];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_round_s5 <= '0;
    end else if (valid_s[4]) begin
      take_round_s5 <= '{
          tcont: op_s[4].take_tcont,
          onu: take_entry_s4.onu,
          profile: take_entry_s4.profile,
          alloc_id: take_entry_s4.alloc_id,
          round_left:
          round_length
          (
              take_entry_s4.na, take_entry_s4.be, tcs_pipe_cfg[op_s[4].port].max_alloc
          ),
          served: '0,
          round_weight:
          round_weight
          (
              take_entry_s4.na, take_entry_s4.weight_na, take_entry_s4.weight_be
          ),
          na: take_entry_s4.na,
          be: take_entry_s4.be,
          weight_na: take_entry_s4.weight_na,
          weight_be: take_entry_s4.weight_be
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_round_s6 <= '0;
      take_round_s7 <= '0;
    end else begin
      if (valid_s[5]) take_round_s6 <= take_round_s5;
      if (valid_s[6]) take_round_s7 <= take_round_s6;
    end
  end

  // Round end: continue as current or go back to the calendar
  logic                port_next_valid_s7;
  logic                port_select_pending_s7;
  tag_t                next_finish_s7;
  logic                before_next_s7;
  logic                round_end_s7;
  logic                continue_s7;
  logic                lookahead_s7;
  logic [  PORT_W-1:0] port_s7;
  logic [TENANT_W-1:0] tenant_s7;

  assign port_s7 = op_s[7].port;
  assign tenant_s7 = op_s[7].tenant;
  assign round_end_s7 = valid_s[7] && op_s[7].op == OP_ROUND_END;
  assign port_next_valid_s7 = tcs_pipe_next_valid[port_s7][tenant_s7];
  assign port_select_pending_s7 = tcs_pipe_select_pending[port_s7][tenant_s7];
  assign next_finish_s7 = tcs_pipe_next_finish[port_s7][tenant_s7];
  assign before_next_s7 = !tag_le(next_finish_s7, finish_keep_s7);
  assign continue_s7            = round_end_s7 && decision_s7.keep && !op_s[7].closing &&
                                  start_due_s7 && (!port_next_valid_s7 || before_next_s7);
  assign lookahead_s7 = continue_s7 && !port_next_valid_s7 && !port_select_pending_s7;

  // Final entry and requests
  cal_req_t first_req_s7;
  cal_req_t second_req_s7;
  logic     first_push_s7;
  logic     second_push_s7;
  logic     follow_raise_s7;

  // A round end that does not continue carries out its take here and queues
  // the take's select behind its insertion, so the calendar can carry out
  // both in one turn of the port.
  logic take_read_s7;
  logic take_empty_s7;

  assign follow_s7       = round_end_s7 && !continue_s7 && op_s[7].take != TAKE_NONE;
  assign follow_raise_s7 = op_s[7].take != TAKE_PROMOTE;

  // A set-aside or select take reads the allocation count with the round
  // end's own insert added, which only a T-CONT that leaves does not make
  assign take_read_s7  = follow_s7 && op_s[7].take != TAKE_PROMOTE;
  assign take_empty_s7 = take_read_s7 && !decision_s7.keep &&
                         tcs_pipe_count_zero[port_s7][tenant_s7];
  assign aside_take_s7 = follow_s7 && op_s[7].take == TAKE_SET_ASIDE && !take_empty_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_take_s8 <= 1'b0;
    end else begin
      aside_take_s8 <= aside_take_s7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_port_s8  <= '0;
      aside_tcont_s8 <= '0;
    end else if (aside_take_s7) begin
      aside_port_s8  <= port_s7;
      aside_tcont_s8 <= op_s[7].take_tcont;
    end
  end

  always_comb begin
    write_entry_s7 = decision_s7.entry;
    if (op_s[7].op == OP_ROUND_END) begin
      if (decision_s7.keep) begin
        write_entry_s7.start  = f_round_s7;
        write_entry_s7.finish = finish_keep_s7;
      end else begin
        write_entry_s7.finish = f_round_s7;
      end
    end

    // A continued round needs no insertion, and its slot carries the
    // look-ahead selection when the tenant has no next T-CONT.
    first_push_s7 = decision_s7.first_valid;
    if (continue_s7) first_push_s7 = lookahead_s7;

    first_req_s7 = '0;
    first_req_s7.op = continue_s7 ? CAL_SELECT : decision_s7.first_op;
    first_req_s7.port = port_s7;
    first_req_s7.tenant = decision_s7.first_tenant;
    first_req_s7.tcont = (op_s[7].op == OP_DRAIN) ? drain_tcont_s[7] : op_s[7].tcont;
    first_req_s7.key_start = write_entry_s7.start;
    first_req_s7.key_finish = write_entry_s7.finish;
    first_req_s7.vtime      = (op_s[7].op == OP_ROUND_END) ? vtime_new_s7 :
                              tcs_pipe_vtime[port_s7][decision_s7.first_tenant];
    first_req_s7.spent = op_s[7].spent && decision_s7.first_op == CAL_SELECT;
    first_req_s7.late = op_s[7].op == OP_RETURN || op_s[7].op == OP_RESTORE ||
                        op_s[7].op == OP_DRAIN;
    if (decision_s7.first_op == CAL_REMOVE) begin
      first_req_s7.key_start  = decision_s7.old_start;
      first_req_s7.key_finish = decision_s7.old_finish;
    end

    // The take's select behind a round end's insert
    second_push_s7 = follow_s7 && !take_empty_s7;

    second_req_s7        = '0;
    second_req_s7.op     = CAL_SELECT;
    second_req_s7.port   = port_s7;
    second_req_s7.tcont  = op_s[7].tcont;
    second_req_s7.tenant = tenant_s7;
    second_req_s7.vtime  = vtime_new_s7;
    second_req_s7.spent  = op_s[7].take != TAKE_PROMOTE;
  end

  // ==========================================================================
  // Calendar request queues, one per port
  // ==========================================================================

  cal_push_t                        push_s7;
  queued_req_t [TCS_CAL_PUSHES-1:0] push_entry_s7;
  logic                             select_push_s7;
  logic                             select_raise_s7;

  assign push_s7 = valid_s[7] ? {second_push_s7, first_push_s7} : '0;
  // Only a select for a tenant without a current T-CONT may raise v[t], and
  // at stage 7 that is the select of a take other than a promotion
  assign push_entry_s7[0] = '{may_raise: 1'b0, request: first_req_s7};
  assign push_entry_s7[1] = '{may_raise: follow_s7 && follow_raise_s7, request: second_req_s7};

  // Selects pushed at stage 7, at most one per operation
  assign select_push_s7 = (push_s7[0] && first_req_s7.op == CAL_SELECT) ||
                          (push_s7[1] && follow_s7);
  assign select_raise_s7 = follow_s7 && follow_raise_s7;

  // The select of a command needs only the tenant and v[t], which no earlier
  // operation of the port still changes, so it is queued at stage 1 rather
  // than stage 7. No operation of the same port is at stage 7 then.
  logic        command_select_s1;
  queued_req_t command_entry_s1;

  assign command_select_s1 = valid_s[1] && !op_s[1].empty &&
                             (op_s[1].op == OP_PROMOTE || op_s[1].op == OP_SET_ASIDE ||
                              op_s[1].op == OP_SELECT);

  always_comb begin
    command_entry_s1                = '0;
    command_entry_s1.may_raise      = op_s[1].op != OP_PROMOTE;
    command_entry_s1.request.op     = CAL_SELECT;
    command_entry_s1.request.port   = op_s[1].port;
    command_entry_s1.request.tenant = op_s[1].tenant;
    command_entry_s1.request.tcont  = op_s[1].tcont;
    command_entry_s1.request.vtime  = tcs_pipe_vtime[op_s[1].port][op_s[1].tenant];
    command_entry_s1.request.spent  = op_s[1].spent;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_queue
    queued_req_t                      head;
    cal_push_t                        queue_push;
    queued_req_t [TCS_CAL_PUSHES-1:0] queue_entry;

    always_comb begin
      queue_push  = '0;
      queue_entry = push_entry_s7;
      if (command_select_s1 && op_s[1].port == PORT_W'(port)) begin
        queue_push     = cal_push_t'(1);
        queue_entry[0] = command_entry_s1;
      end else if (port_s7 == PORT_W'(port)) begin
        queue_push = push_s7;
      end
    end

    assign pipe_tcs_pushes[port] = 2'(queue_push[0]) + 2'(queue_push[1]);

    ccd_tcont_cal_queue u_queue (
        .clk                (clk),
        .rst_n              (rst_n),
        .pipe_queue_push_s7 (queue_push),
        .pipe_queue_entry_s7(queue_entry),
        .cal_queue_ready    (tcs_pipe_cal_ready[port]),
        .queue_cal_valid    (pipe_tcs_cal_valid[port]),
        .queue_cal_head     (head),
        .queue_pipe_count   (pipe_tcs_queue_count[port])
    );

    assign pipe_tcs_cal_req[port]       = head.request;
    assign pipe_tcs_cal_may_raise[port] = head.may_raise;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pipe_tcs_valid_s2        = valid_s[2];
  assign pipe_tcs_op_s2           = op_s[2];
  assign pipe_tcs_valid_s6        = valid_s[6];
  assign pipe_tcs_op_s6           = op_s[6];
  assign pipe_tcs_charge_valid_s6 = charge_valid_s6;
  assign pipe_tcs_vtime_new_s6    = vtime_new_s6;
  assign pipe_tcs_valid_s7        = valid_s[7];
  assign pipe_tcs_op_s7           = op_s[7];
  assign pipe_tcs_decision_s7     = decision_s7;
  assign pipe_tcs_push_s7         = push_s7;
  assign pipe_tcs_select_push_s7  = select_push_s7;
  assign pipe_tcs_select_raise_s7 = select_raise_s7;
  assign pipe_tcs_follow_s7       = follow_s7;
  assign pipe_tcs_take_read_s7    = take_read_s7;
  assign pipe_tcs_take_empty_s7   = take_empty_s7;
  assign pipe_tcs_take_round_s7   = take_round_s7;
  assign pipe_tcs_round_end_s7    = round_end_s7;
  assign pipe_tcs_continue_s7     = continue_s7;
  assign pipe_tcs_lookahead_s7    = lookahead_s7;
  assign pipe_tcs_length_s7       = length_s[7];
  assign pipe_tcs_weight_s7       = weight_new_s[7];

  logic unused_fields;
  assign unused_fields = ^{served_done_s5, decision_s7.mode, op_s[7].pass, op_s[7].words,
                           take_entry_s4.start, take_entry_s4.finish, take_entry_s4.tenant,
                           take_entry_s4.scheduled};

endmodule
