// ============================================================================
// ccd_tcont_sched.sv  T-CONT tags, rounds and pass updates
// ============================================================================

module ccd_tcont_sched
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic          [PORT_W-1:0]                           seq_wheel_port,
    input  port_cfg_t     [ PORTS-1:0]                           cfg_all_port,
    input  logic                                                 sla_tcs_op_valid,
    output logic                                                 tcs_sla_op_ready,
    input  pass_op_t                                             sla_tcs_op,
    output logic                                                 tcs_cal_req_valid,
    input  logic                                                 cal_tcs_req_ready,
    output cal_req_t                                             tcs_cal_req,
    output logic                                                 tcs_cal_req_may_raise,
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
    output logic          [ PORTS-1:0]                           tcs_tns_idle,
    output logic          [ PORTS-1:0]                           tcs_tns_phase_done,
    output logic                                                 tcs_seq_init_done
);

  // ==========================================================================
  // Types and sizes
  // ==========================================================================

  localparam int unsigned Stages = 8;
  localparam int unsigned CalFifoDepth = 16;
  localparam int unsigned CalCountW = $clog2(CalFifoDepth + 1);
  localparam int unsigned CalFifoMargin = Stages + 2;
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned AsideCountW = TCONT_W + 1;

  typedef struct packed {
    tag_t                  start;
    tag_t                  finish;
    logic [SURPLUS_W-1:0]  na;
    logic [SURPLUS_W-1:0]  be;
    logic [WEIGHT_W-1:0]   weight_na;
    logic [WEIGHT_W-1:0]   weight_be;
    logic [TENANT_W-1:0]   tenant;
    logic [ONU_W-1:0]      onu;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic                  scheduled;
  } tag_entry_t;

  localparam int unsigned EntryW = $bits(tag_entry_t);

  // Round state of a current T-CONT
  typedef struct packed {
    logic [TCONT_W-1:0]      tcont;
    logic [ONU_W-1:0]        onu;
    logic [PROFILE_W-1:0]    profile;
    logic [ALLOC_ID_W-1:0]   alloc_id;
    logic [ROUND_W-1:0]      round_left;
    logic [ROUND_W-1:0]      served;
    logic [WEIGHT_VAL_W-1:0] round_weight;
    logic [SURPLUS_W-1:0]    na;
    logic [SURPLUS_W-1:0]    be;
    logic [WEIGHT_W-1:0]     weight_na;
    logic [WEIGHT_W-1:0]     weight_be;
  } round_t;

  typedef enum logic [3:0] {
    OP_PASS      = 4'd0,
    OP_DISPATCH  = 4'd1,
    OP_ROUND_END = 4'd2,
    OP_PROMOTE   = 4'd3,
    OP_SET_ASIDE = 4'd4,
    OP_SELECT    = 4'd5,
    OP_RETURN    = 4'd6,
    OP_DRAIN     = 4'd7,
    OP_DEFERRED  = 4'd8
  } tcs_op_e;

  typedef enum logic [2:0] {
    PHASE_END_IDLE    = 3'd0,
    PHASE_END_CURRENT = 3'd1,
    PHASE_END_NEXT    = 3'd2,
    PHASE_END_ASIDE   = 3'd3,
    PHASE_END_FINISH  = 3'd4
  } phase_end_e;

  // Pipeline payload
  typedef struct packed {
    tcs_op_e             op;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [TCONT_W-1:0]  tcont;
    logic [WORD_W-1:0]   words;
    logic                closing;
    pass_op_t            pass;
    round_t              round;
  } op_t;

  // Results of the decision stage
  typedef struct packed {
    tag_entry_t              entry;
    logic                    write_entry;
    rebase_mode_e            mode;
    logic                    first_valid;
    cal_op_e                 first_op;
    logic [TENANT_W-1:0]     first_tenant;
    logic                    second_valid;
    logic [TENANT_W-1:0]     second_tenant;
    logic                    sub_valid;
    logic [TENANT_W-1:0]     sub_tenant;
    logic [WEIGHT_VAL_W-1:0] sub_weight;
    logic                    add_valid;
    logic [TENANT_W-1:0]     add_tenant;
    logic [WEIGHT_VAL_W-1:0] add_weight;
    logic                    keep;
    tag_t                    old_start;
    tag_t                    old_finish;
  } decision_t;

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
  // Per port and tenant state
  // ==========================================================================

  tag_t                                       vtime             [PORTS] [TENANTS];
  logic       [      WSUM_W-1:0]              weight_sum        [PORTS] [TENANTS];
  logic       [       PORTS-1:0][TENANTS-1:0] select_raise;
  round_t                                     round_state       [PORTS] [TENANTS];
  logic       [       PORTS-1:0][TENANTS-1:0] current_valid;
  logic       [       PORTS-1:0][TENANTS-1:0] next_valid;
  logic       [       PORTS-1:0][TENANTS-1:0] select_pending;
  logic       [     TCONT_W-1:0]              next_tcont        [PORTS] [TENANTS];
  tag_t                                       next_finish       [PORTS] [TENANTS];

  // Per port control
  logic       [       PORTS-1:0]              cmd_pending;
  sched_cmd_t                                 cmd_held          [PORTS];
  logic       [       PORTS-1:0]              deferred_valid;
  cal_req_t                                   deferred_req      [PORTS];
  logic       [OutstandingW-1:0]              outstanding       [PORTS];
  logic       [     TCONT_W-1:0]              aside_head        [PORTS];
  logic       [     TCONT_W-1:0]              aside_tail        [PORTS];
  logic       [ AsideCountW-1:0]              aside_count       [PORTS];
  phase_end_e                                 phase_end_state   [PORTS];
  logic       [    TENANT_W-1:0]              phase_end_tenant  [PORTS];

  // ==========================================================================
  // Stage 0: injection at the wheel slot
  // ==========================================================================

  logic       [   CalCountW-1:0]              cal_fifo_count;
  logic                                       fifo_room_s0;
  logic       [      PORT_W-1:0]              port_s0;
  logic                                       valid_s0;
  op_t                                        op_s0;
  logic                                       take_pass_s0;
  logic                                       take_cmd_s0;
  logic                                       take_deferred_s0;
  logic                                       take_phase_end_s0;
  sched_cmd_t                                 cmd_s0;
  round_t                                     round_cmd_s0;
  round_t                                     round_phase_s0;
  round_t                                     round_after_s0;
  logic                                       from_phase_end_s0;
  logic       [       PORTS-1:0]              port_busy;
  logic       [       PORTS-1:0]              port_idle;

  // The wheel steps by one every cycle, so a local copy is registered one
  // cycle ahead to keep the input delay off the stage-0 decode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s0 <= '0;
    end else begin
      port_s0 <= seq_wheel_port + 1'b1;
    end
  end

  assign fifo_room_s0 = (cal_fifo_count <= CalCountW'(CalFifoDepth - CalFifoMargin));
  assign cmd_s0 = cmd_held[port_s0];

  always_comb begin
    take_deferred_s0  = 1'b0;
    take_phase_end_s0 = 1'b0;
    take_cmd_s0       = 1'b0;
    take_pass_s0      = 1'b0;
    op_s0             = '0;
    op_s0.port        = port_s0;
    if (!init_busy) begin
      if (deferred_valid[port_s0]) begin
        take_deferred_s0 = fifo_room_s0;
        op_s0.op         = OP_DEFERRED;
      end else if (phase_end_state[port_s0] != PHASE_END_IDLE) begin
        take_phase_end_s0 = fifo_room_s0 && phase_end_ready(port_s0);
        op_s0.tenant      = phase_end_tenant[port_s0];
        unique case (phase_end_state[port_s0])
          PHASE_END_CURRENT: begin
            op_s0.op      = OP_ROUND_END;
            op_s0.closing = 1'b1;
          end
          PHASE_END_NEXT:    op_s0.op = OP_RETURN;
          default:           op_s0.op = OP_DRAIN;
        endcase
      end else if (cmd_pending[port_s0]) begin
        take_cmd_s0  = fifo_room_s0 || (cmd_s0.op == SCHED_DISPATCH && !cmd_s0.end_round);
        op_s0.tenant = cmd_s0.tenant;
        op_s0.words  = cmd_s0.words;
        unique case (cmd_s0.op)
          SCHED_DISPATCH:  op_s0.op = cmd_s0.end_round ? OP_ROUND_END : OP_DISPATCH;
          SCHED_PROMOTE:   op_s0.op = OP_PROMOTE;
          SCHED_SET_ASIDE: op_s0.op = OP_SET_ASIDE;
          default:         op_s0.op = OP_SELECT;
        endcase
      end else if (sla_tcs_op_valid && sla_tcs_op.port == port_s0) begin
        take_pass_s0 = fifo_room_s0;
        op_s0.op     = OP_PASS;
        op_s0.tenant = sla_tcs_op.tenant;
        op_s0.tcont  = sla_tcs_op.tcont;
        op_s0.pass   = sla_tcs_op;
      end
    end

    // Only a held command carries words and only a phase-end round end
    // reads another tenant, so both rounds are read beside the arbitration.
    op_s0.round = from_phase_end_s0 ? round_phase_s0 : round_after_s0;
    unique case (op_s0.op)
      OP_DISPATCH, OP_ROUND_END: op_s0.tcont = op_s0.round.tcont;
      OP_PROMOTE, OP_SET_ASIDE, OP_RETURN: op_s0.tcont = next_tcont[port_s0][op_s0.tenant];
      default: ;
    endcase
  end

  // Charge of the current round
  assign round_cmd_s0   = round_state[port_s0][cmd_s0.tenant];
  assign round_phase_s0 = round_state[port_s0][phase_end_tenant[port_s0]];
  assign from_phase_end_s0 = !deferred_valid[port_s0] &&
                             phase_end_state[port_s0] != PHASE_END_IDLE;

  // Both outcomes of the split between na and be are formed beside the compare
  logic                 na_covers_s0;
  logic [SURPLUS_W-1:0] na_left_s0;
  logic [SURPLUS_W-1:0] be_spill_s0;

  assign na_covers_s0 = SURPLUS_W'(cmd_s0.words) < round_cmd_s0.na;
  assign na_left_s0   = round_cmd_s0.na - SURPLUS_W'(cmd_s0.words);
  assign be_spill_s0  = round_cmd_s0.be + round_cmd_s0.na - SURPLUS_W'(cmd_s0.words);

  always_comb begin
    round_after_s0            = round_cmd_s0;
    round_after_s0.na         = na_covers_s0 ? na_left_s0 : '0;
    round_after_s0.be         = na_covers_s0 ? round_cmd_s0.be : be_spill_s0;
    round_after_s0.served     = round_cmd_s0.served + cmd_s0.words;
    round_after_s0.round_left = round_cmd_s0.round_left - cmd_s0.words;
  end

  assign valid_s0 = take_deferred_s0 || take_phase_end_s0 || take_cmd_s0 || take_pass_s0;
  assign tcs_sla_op_ready = take_pass_s0;

  // A phase-end step of a tenant waits until its selection has returned
  function automatic logic phase_end_ready(logic [PORT_W-1:0] port);
    logic [TENANT_W-1:0] tenant;
    tenant = phase_end_tenant[port];
    unique case (phase_end_state[port])
      PHASE_END_CURRENT: return current_valid[port][tenant] && !select_pending[port][tenant];
      PHASE_END_NEXT:    return next_valid[port][tenant] && !select_pending[port][tenant];
      PHASE_END_ASIDE:   return aside_count[port] != '0;
      default:           return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  logic      [      Stages-1:1] valid_s;
  op_t                          op_s          [Stages];
  decision_t                    decision_s    [     6];
  tag_t                         f_round_s6;
  tag_t                         vtime_new_s6;
  tag_t                         start_keep_s7;
  tag_t                         inc_length_s6;
  tag_t                         finish_late_s7;
  tag_t                         finish_due_s7;
  logic                         start_due_s7;
  tag_t                         vtime_new_s7;
  tag_t                         f_round_s7;
  logic      [     ROUND_W-1:0] length_s      [Stages];
  logic      [     TCONT_W-1:0] drain_tcont_s7;
  logic      [WEIGHT_VAL_W-1:0] weight_new_s  [Stages];
  decision_t                    decision_s2;

  assign op_s[0]         = op_s0;
  assign decision_s[0]   = '0;
  assign decision_s[1]   = '0;
  assign decision_s[2]   = decision_s2;
  assign length_s[0]     = '0;
  assign weight_new_s[0] = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[Stages-2:1], valid_s0};
    end
  end

  for (genvar stage = 1; stage < Stages; stage++) begin : g_stage
    logic stage_enable;
    assign stage_enable = (stage == 1) ? valid_s0 : valid_s[stage-1];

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
              op_s[1].round.na, op_s[1].round.be, cfg_all_port[op_s[1].port].max_alloc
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

  // ==========================================================================
  // Tag table and set-aside list, one bank per port
  // ==========================================================================

  tag_entry_t               entry_read_s2  [PORTS];
  logic       [TCONT_W-1:0] aside_read_s1  [PORTS];
  tag_entry_t               entry_s2;
  tag_entry_t               write_entry_s7;
  logic                     write_s7;
  logic       [TCONT_W-1:0] tcont_s1;

  // The drain reads its T-CONT from the set-aside list one stage earlier
  assign tcont_s1 = (op_s[1].op == OP_DRAIN) ? aside_read_s1[op_s[1].port] : op_s[1].tcont;

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic                     tag_enable;
    logic                     tag_write;
    logic       [TCONT_W-1:0] tag_address;
    tag_entry_t               tag_write_data;
    logic                     aside_enable;
    logic                     aside_write;
    logic       [TCONT_W-1:0] aside_address;

    always_comb begin
      tag_enable     = 1'b0;
      tag_write      = 1'b0;
      tag_address    = tcont_s1;
      tag_write_data = write_entry_s7;
      if (init_busy) begin
        tag_enable     = 1'b1;
        tag_write      = 1'b1;
        tag_address    = init_index;
        tag_write_data = '0;
      end else if (valid_s[7] && write_s7 && op_s[7].port == PORT_W'(port)) begin
        tag_enable  = 1'b1;
        tag_write   = 1'b1;
        tag_address = op_s[7].tcont;
      end else if (valid_s[1] && op_s[1].port == PORT_W'(port)) begin
        tag_enable = 1'b1;
      end
    end

    ccd_ram_sp #(
        .DEPTH(TCONTS),
        .WIDTH(EntryW)
    ) u_tag_ram (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (tag_enable),
        .client_ram_write_s0     (tag_write),
        .client_ram_address_s0   (tag_address),
        .client_ram_write_data_s0(tag_write_data),
        .ram_client_read_data_s1 (entry_read_s2[port])
    );

    assign aside_write = valid_s0 && port_s0 == PORT_W'(port) && op_s0.op == OP_SET_ASIDE;
    assign aside_enable  = aside_write || (valid_s0 && port_s0 == PORT_W'(port) && op_s0.op == OP_DRAIN);
    assign aside_address = aside_write ? aside_tail[port] : aside_head[port];

    ccd_ram_sp #(
        .DEPTH(TCONTS),
        .WIDTH(TCONT_W)
    ) u_aside_ram (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (aside_enable),
        .client_ram_write_s0     (aside_write),
        .client_ram_address_s0   (aside_address),
        .client_ram_write_data_s0(op_s0.tcont),
        .ram_client_read_data_s1 (aside_read_s1[port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aside_head[port]  <= '0;
        aside_tail[port]  <= '0;
        aside_count[port] <= '0;
      end else if (aside_enable) begin
        if (aside_write) begin
          aside_tail[port]  <= aside_tail[port] + 1'b1;
          aside_count[port] <= aside_count[port] + 1'b1;
        end else begin
          aside_head[port]  <= aside_head[port] + 1'b1;
          aside_count[port] <= aside_count[port] - 1'b1;
        end
      end
    end
  end

  assign entry_s2 = entry_read_s2[op_s[2].port];

  // ==========================================================================
  // Stage 2: decision and tag arithmetic launch
  // ==========================================================================

  pass_op_t                    pass_s2;
  logic     [WEIGHT_VAL_W-1:0] weight_recorded_s2;
  logic     [WEIGHT_VAL_W-1:0] weight_pass_s2;
  logic     [     ROUND_W-1:0] length_pass_s2;
  logic                        demand_s2;
  logic                        rebase_valid_s2;
  tag_t                        rebase_vtime_s2;
  logic     [      WSUM_W-1:0] rebase_weight_s2;
  logic     [  INC_WORD_W-1:0] rebase_words_s2;
  logic                        charge_valid_s2;
  logic                        served_valid_s2;

  assign pass_s2 = op_s[2].pass;
  assign weight_recorded_s2 = round_weight(entry_s2.na, entry_s2.weight_na, entry_s2.weight_be);
  assign weight_pass_s2 = round_weight(pass_s2.na, pass_s2.weight_na, pass_s2.weight_be);
  assign length_pass_s2 = round_length(
      pass_s2.na, pass_s2.be, cfg_all_port[op_s[2].port].max_alloc
  );
  assign demand_s2 = (pass_s2.na != '0) || (pass_s2.be != '0);

  always_comb begin
    decision_s2 = '0;
    decision_s2.entry = entry_s2;
    decision_s2.old_start = entry_s2.start;
    decision_s2.old_finish = entry_s2.finish;
    decision_s2.mode = REBASE_HOLD;
    rebase_vtime_s2 = vtime[op_s[2].port][op_s[2].tenant];
    rebase_weight_s2 = WSUM_W'(weight_pass_s2);
    rebase_words_s2 = INC_WORD_W'(length_pass_s2);
    unique case (op_s[2].op)

      // Pass update
      OP_PASS: begin
        decision_s2.write_entry    = 1'b1;
        decision_s2.entry.na       = pass_s2.na;
        decision_s2.entry.be       = pass_s2.be;
        decision_s2.entry.onu      = pass_s2.onu;
        decision_s2.entry.profile  = pass_s2.profile;
        decision_s2.entry.alloc_id = pass_s2.alloc_id;
        if (pass_s2.leave) begin
          decision_s2.entry.scheduled = 1'b0;
          decision_s2.mode            = REBASE_IDLE;
          rebase_vtime_s2             = vtime[op_s[2].port][entry_s2.tenant];
          if (entry_s2.scheduled) begin
            decision_s2.first_valid  = 1'b1;
            decision_s2.first_op     = CAL_REMOVE;
            decision_s2.first_tenant = entry_s2.tenant;
            decision_s2.sub_valid    = 1'b1;
            decision_s2.sub_tenant   = entry_s2.tenant;
            decision_s2.sub_weight   = weight_recorded_s2;
          end
        end else begin
          decision_s2.entry.tenant    = pass_s2.tenant;
          decision_s2.entry.weight_na = pass_s2.weight_na;
          decision_s2.entry.weight_be = pass_s2.weight_be;
          decision_s2.entry.scheduled = demand_s2;
          if (demand_s2) begin
            decision_s2.add_valid  = 1'b1;
            decision_s2.add_tenant = pass_s2.tenant;
            decision_s2.add_weight = weight_pass_s2;
          end
          if (entry_s2.scheduled) begin
            decision_s2.sub_valid  = 1'b1;
            decision_s2.sub_tenant = entry_s2.tenant;
            decision_s2.sub_weight = weight_recorded_s2;
          end
          if (entry_s2.tenant != pass_s2.tenant) begin
            decision_s2.mode = REBASE_FRESH;
            if (!demand_s2) rebase_words_s2 = '0;
            if (entry_s2.scheduled) begin
              decision_s2.first_valid   = 1'b1;
              decision_s2.first_op      = CAL_REMOVE;
              decision_s2.first_tenant  = entry_s2.tenant;
              decision_s2.second_valid  = demand_s2;
              decision_s2.second_tenant = pass_s2.tenant;
            end else begin
              decision_s2.first_valid  = demand_s2;
              decision_s2.first_op     = CAL_INSERT;
              decision_s2.first_tenant = pass_s2.tenant;
            end
          end else if (entry_s2.scheduled) begin
            decision_s2.first_tenant = pass_s2.tenant;
            if (!demand_s2) begin
              decision_s2.mode        = REBASE_IDLE;
              decision_s2.first_valid = 1'b1;
              decision_s2.first_op    = CAL_REMOVE;
            end else if (entry_s2.weight_na != pass_s2.weight_na ||
                         entry_s2.weight_be != pass_s2.weight_be) begin
              decision_s2.mode        = REBASE_KEEP;
              decision_s2.first_valid = 1'b1;
              decision_s2.first_op    = CAL_REINSERT;
            end
          end else begin
            decision_s2.first_tenant = pass_s2.tenant;
            if (demand_s2) begin
              decision_s2.mode        = REBASE_RESUME;
              decision_s2.first_valid = 1'b1;
              decision_s2.first_op    = CAL_INSERT;
            end else begin
              decision_s2.mode = REBASE_IDLE;
            end
          end
        end
      end

      // End of a round: the entry is written at stage 7
      OP_ROUND_END: begin
        decision_s2.write_entry = 1'b1;
        decision_s2.entry.na = op_s[2].round.na;
        decision_s2.entry.be = op_s[2].round.be;
        decision_s2.keep             = (({1'b0, op_s[2].round.na} + {1'b0, op_s[2].round.be}) >=
                                        (SURPLUS_W + 1)'(MIN_GRANT));
        decision_s2.entry.scheduled = decision_s2.keep;
        decision_s2.first_valid = decision_s2.keep;
        decision_s2.first_op = CAL_INSERT;
        decision_s2.first_tenant = op_s[2].tenant;
        decision_s2.sub_valid = 1'b1;
        decision_s2.sub_tenant = op_s[2].tenant;
        decision_s2.sub_weight = op_s[2].round.round_weight;
        decision_s2.add_valid = decision_s2.keep;
        decision_s2.add_tenant = op_s[2].tenant;
        decision_s2.add_weight = weight_new_s[2];
        decision_s2.mode = REBASE_KEEP;
        rebase_vtime_s2 = '0;
        rebase_weight_s2 = WSUM_W'(weight_new_s[2]);
        rebase_words_s2 = INC_WORD_W'(length_s[2]);
      end

      // Selections
      OP_PROMOTE, OP_SELECT: begin
        decision_s2.first_valid  = 1'b1;
        decision_s2.first_op     = CAL_SELECT;
        decision_s2.first_tenant = op_s[2].tenant;
      end

      OP_SET_ASIDE: begin
        decision_s2.first_valid  = 1'b1;
        decision_s2.first_op     = CAL_SELECT;
        decision_s2.first_tenant = op_s[2].tenant;
        decision_s2.sub_valid    = 1'b1;
        decision_s2.sub_tenant   = op_s[2].tenant;
        decision_s2.sub_weight   = weight_recorded_s2;
      end

      // Reinsertion at the end of the phase, tags unchanged
      OP_RETURN: begin
        decision_s2.first_valid  = 1'b1;
        decision_s2.first_op     = CAL_INSERT;
        decision_s2.first_tenant = op_s[2].tenant;
      end

      OP_DRAIN: begin
        decision_s2.first_valid  = 1'b1;
        decision_s2.first_op     = CAL_INSERT;
        decision_s2.first_tenant = entry_s2.tenant;
        decision_s2.add_valid    = 1'b1;
        decision_s2.add_tenant   = entry_s2.tenant;
        decision_s2.add_weight   = weight_recorded_s2;
      end

      default: ;
    endcase
  end

  // The start tag keeps the entry's value, so a round end can reuse KEEP mode
  // with a zero start to obtain INC(L, wc) alone.
  tag_t rebase_start_in_s2;
  assign rebase_start_in_s2 = (op_s[2].op == OP_ROUND_END) ? '0 : entry_s2.start;
  assign rebase_valid_s2 = valid_s[2] && (op_s[2].op == OP_PASS || op_s[2].op == OP_ROUND_END);
  assign charge_valid_s2 = valid_s[2] && (op_s[2].op == OP_DISPATCH || op_s[2].op == OP_ROUND_END);
  assign served_valid_s2 = valid_s[2] && op_s[2].op == OP_ROUND_END;

  tag_t rebase_start_s5;
  tag_t rebase_finish_s5;
  logic rebase_done_s5;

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
      .rebase_caller_valid_s3 (rebase_done_s5),
      .rebase_caller_start_s3 (rebase_start_s5),
      .rebase_caller_finish_s3(rebase_finish_s5)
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
      .caller_inc_weight_s0(weight_sum[op_s[2].port][op_s[2].tenant]),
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

  tag_t vtime_s5;
  tag_t vtime_new_s5;
  tag_t start_s5;

  assign vtime_s5 = vtime[op_s[5].port][op_s[5].tenant];
  assign vtime_new_s5 = vtime_s5 + (charge_done_s5 ? inc_charge_s5 : '0);
  assign start_s5 = decision_s[5].entry.start;

  decision_t decision_pass_s5;
  always_comb begin
    decision_pass_s5 = decision_s[5];
    if (op_s[5].op == OP_PASS && rebase_done_s5) begin
      decision_pass_s5.entry.start  = rebase_start_s5;
      decision_pass_s5.entry.finish = rebase_finish_s5;
    end
  end

  decision_t decision_s6;
  decision_t decision_s7;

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

  // Both finish tags of a kept round are formed here, so stage 7 only picks
  // one. The start is due (s <= v) exactly when max() picks v[t].
  logic start_due_s6;
  assign start_due_s6 = tag_le(f_round_s6, vtime_new_s6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_s7    <= '0;
      start_keep_s7  <= '0;
      start_due_s7   <= 1'b0;
      finish_late_s7 <= '0;
      finish_due_s7  <= '0;
      vtime_new_s7   <= '0;
      f_round_s7     <= '0;
    end else if (valid_s[6]) begin
      decision_s7    <= decision_s6;
      start_keep_s7  <= start_due_s6 ? vtime_new_s6 : f_round_s6;
      start_due_s7   <= start_due_s6;
      finish_late_s7 <= f_round_s6 + inc_length_s6;
      finish_due_s7  <= vtime_new_s6 + inc_length_s6;
      vtime_new_s7   <= vtime_new_s6;
      f_round_s7     <= f_round_s6;
    end
  end

  // The drain T-CONT came from the set-aside list and is carried here
  logic [TCONT_W-1:0] drain_tcont_s2;
  logic [TCONT_W-1:0] drain_tcont_s  [Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_tcont_s2 <= '0;
    end else if (valid_s[1]) begin
      drain_tcont_s2 <= tcont_s1;
    end
  end

  assign drain_tcont_s[0] = '0;
  assign drain_tcont_s[1] = '0;
  assign drain_tcont_s[2] = drain_tcont_s2;
  for (genvar stage = 3; stage < Stages; stage++) begin : g_drain_tcont
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_tcont_s[stage] <= '0;
      end else if (valid_s[stage-1]) begin
        drain_tcont_s[stage] <= drain_tcont_s[stage-1];
      end
    end
  end

  assign drain_tcont_s7 = drain_tcont_s[7];

  // Round end: continue as current or go back to the calendar
  logic                round_end_s7;
  logic                next_valid_s7;
  logic                select_pending_s7;
  tag_t                next_finish_s7;
  logic                before_next_s7;
  logic                continue_s7;
  logic                lookahead_s7;
  logic [TENANT_W-1:0] tenant_s7;

  assign tenant_s7         = op_s[7].tenant;
  assign round_end_s7      = valid_s[7] && op_s[7].op == OP_ROUND_END;
  assign next_valid_s7     = next_valid[op_s[7].port][tenant_s7];
  assign select_pending_s7 = select_pending[op_s[7].port][tenant_s7];
  assign next_finish_s7    = next_finish[op_s[7].port][tenant_s7];
  assign before_next_s7    = !tag_le(next_finish_s7, finish_due_s7);
  assign continue_s7       = round_end_s7 && decision_s7.keep && !op_s[7].closing &&
                             start_due_s7 && (!next_valid_s7 || before_next_s7);
  assign lookahead_s7      = continue_s7 && !next_valid_s7 && !select_pending_s7;

  // Final entry and requests
  cal_req_t first_req_s7;
  cal_req_t second_req_s7;
  logic     first_push_s7;
  logic     may_raise_s7;
  tag_t     vtime_s7;

  assign vtime_s7 = vtime[op_s[7].port][decision_s7.first_tenant];

  always_comb begin
    write_entry_s7 = decision_s7.entry;
    write_s7 = decision_s7.write_entry;
    if (op_s[7].op == OP_ROUND_END) begin
      if (decision_s7.keep) begin
        write_entry_s7.start  = start_keep_s7;
        write_entry_s7.finish = start_due_s7 ? finish_due_s7 : finish_late_s7;
      end else begin
        write_entry_s7.finish = f_round_s7;
      end
    end

    // A continued round needs no insertion, and its slot carries the
    // look-ahead selection when the tenant has no next T-CONT.
    first_push_s7 = decision_s7.first_valid;
    if (continue_s7) first_push_s7 = lookahead_s7;

    // Only a selection made for a tenant without a current T-CONT may raise v[t]
    may_raise_s7 = (op_s[7].op == OP_SELECT) || (op_s[7].op == OP_SET_ASIDE);

    first_req_s7            = '0;
    second_req_s7           = '0;
    first_req_s7.op         = continue_s7 ? CAL_SELECT : decision_s7.first_op;
    first_req_s7.port       = op_s[7].port;
    first_req_s7.tenant     = decision_s7.first_tenant;
    first_req_s7.tcont      = (op_s[7].op == OP_DRAIN) ? drain_tcont_s7 : op_s[7].tcont;
    first_req_s7.key_start  = write_entry_s7.start;
    first_req_s7.key_finish = write_entry_s7.finish;
    first_req_s7.vtime      = (op_s[7].op == OP_ROUND_END) ? vtime_new_s7 : vtime_s7;
    if (decision_s7.first_op == CAL_REMOVE) begin
      first_req_s7.key_start  = decision_s7.old_start;
      first_req_s7.key_finish = decision_s7.old_finish;
    end


    second_req_s7.op = CAL_INSERT;
    second_req_s7.port = op_s[7].port;
    second_req_s7.tcont = op_s[7].tcont;
    second_req_s7.key_start = write_entry_s7.start;
    second_req_s7.key_finish = write_entry_s7.finish;
    second_req_s7.tenant = decision_s7.second_tenant;
    second_req_s7.vtime = vtime[op_s[7].port][decision_s7.second_tenant];
  end


  // ==========================================================================
  // Calendar request queue
  // ==========================================================================

  typedef struct packed {
    logic     may_raise;
    cal_req_t request;
  } queued_req_t;

  logic        push_s7;
  cal_req_t    push_req_s7;
  logic        push_ready;
  queued_req_t push_entry_s7;
  queued_req_t queue_head;

  assign push_entry_s7 = '{
          may_raise: may_raise_s7 && op_s[7].op != OP_DEFERRED,
          request: push_req_s7
      };

  always_comb begin
    push_s7     = 1'b0;
    push_req_s7 = first_req_s7;
    if (valid_s[7]) begin
      if (op_s[7].op == OP_DEFERRED) begin
        push_s7     = 1'b1;
        push_req_s7 = deferred_req[op_s[7].port];
      end else begin
        push_s7 = first_push_s7;
      end
    end
  end

  ccd_fifo #(
      .WIDTH($bits(queued_req_t)),
      .DEPTH(CalFifoDepth)
  ) u_cal_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (push_s7),
      .upstream_fifo_data   (push_entry_s7),
      .fifo_upstream_ready  (push_ready),
      .fifo_downstream_valid(tcs_cal_req_valid),
      .fifo_downstream_data (queue_head),
      .downstream_fifo_ready(cal_tcs_req_ready),
      .fifo_count           (cal_fifo_count)
  );

  assign tcs_cal_req           = queue_head.request;
  assign tcs_cal_req_may_raise = queue_head.may_raise;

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
  // Per port state updates
  // ==========================================================================



  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic own_s0;
    logic own_s2;
    logic own_s5;
    logic own_s7;
    logic pushed;
    logic responded;

    assign own_s0 = valid_s0 && port_s0 == PORT_W'(port);
    assign own_s2 = valid_s[2] && op_s[2].port == PORT_W'(port);
    assign own_s5 = valid_s[5] && op_s[5].port == PORT_W'(port);
    assign own_s7 = valid_s[7] && op_s[7].port == PORT_W'(port);
    assign pushed = own_s7 && push_s7;
    assign responded = resp_valid_r && resp_r.port == PORT_W'(port);

    // Held command, one per port turn
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_pending[port] <= 1'b0;
      end else if (tns_tcs_cmd_valid && tns_tcs_cmd.port == PORT_W'(port) &&
                   tns_tcs_cmd.op != SCHED_END_PHASE) begin
        cmd_pending[port] <= 1'b1;
      end else if (own_s0 && take_cmd_s0) begin
        cmd_pending[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_held[port] <= '0;
      end else if (tns_tcs_cmd_valid && tns_tcs_cmd.port == PORT_W'(port)) begin
        cmd_held[port] <= tns_tcs_cmd;
      end
    end

    // Second request of a tenant change
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deferred_valid[port] <= 1'b0;
      end else if (own_s7 && op_s[7].op == OP_PASS && decision_s7.second_valid) begin
        deferred_valid[port] <= 1'b1;
      end else if (own_s0 && take_deferred_s0) begin
        deferred_valid[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deferred_req[port] <= '0;
      end else if (own_s7 && op_s[7].op == OP_PASS && decision_s7.second_valid) begin
        deferred_req[port] <= second_req_s7;
      end
    end

    // Requests in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding[port] <= '0;
      end else if (pushed != responded) begin
        outstanding[port] <= pushed ? outstanding[port] + 1'b1 : outstanding[port] - 1'b1;
      end
    end

    // Phase end sequence
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_end_state[port] <= PHASE_END_IDLE;
        phase_end_tenant[port] <= '0;
        tcs_tns_phase_done[port] <= 1'b0;
      end else begin
        tcs_tns_phase_done[port] <= 1'b0;
        unique case (phase_end_state[port])
          PHASE_END_IDLE: begin
            if (tns_tcs_cmd_valid && tns_tcs_cmd.port == PORT_W'(port) &&
                tns_tcs_cmd.op == SCHED_END_PHASE) begin
              phase_end_state[port]  <= PHASE_END_CURRENT;
              phase_end_tenant[port] <= '0;
            end
          end
          PHASE_END_CURRENT, PHASE_END_NEXT: begin
            if (port_s0 == PORT_W'(port) && !deferred_valid[port] &&
                (take_phase_end_s0 || (!phase_end_ready(
                    PORT_W'(port)
                ) && !phase_end_wait(
                    PORT_W'(port)
                )))) begin
              phase_end_tenant[port] <= phase_end_tenant[port] + 1'b1;
              if (phase_end_tenant[port] == TENANT_W'(TENANTS - 1)) begin
                phase_end_state[port] <= (phase_end_state[port] == PHASE_END_CURRENT) ?
                                         PHASE_END_NEXT : PHASE_END_ASIDE;
              end
            end
          end
          PHASE_END_ASIDE: begin
            if (port_s0 == PORT_W'(port) && !deferred_valid[port] && aside_count[port] == '0) begin
              phase_end_state[port] <= PHASE_END_FINISH;
            end
          end
          default: begin
            if (port_idle[port]) begin
              phase_end_state[port]    <= PHASE_END_IDLE;
              tcs_tns_phase_done[port] <= 1'b1;
            end
          end
        endcase
      end
    end

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic own_tenant_s0;
      logic charge_here;
      logic select_here;
      logic lookahead_here;
      logic [WSUM_W-1:0] weight_add;
      logic [WSUM_W-1:0] weight_sub;

      assign own_tenant_s0 = own_s0 && op_s0.tenant == TENANT_W'(tenant);
      assign charge_here = own_s5 && charge_done_s5 && op_s[5].tenant == TENANT_W'(tenant);
      assign select_here = responded && resp_r.op == CAL_SELECT &&
                           resp_r.tenant == TENANT_W'(tenant);
      assign lookahead_here = own_s7 && lookahead_s7 && tenant_s7 == TENANT_W'(tenant);

      // Tenant virtual time: charges and the raise of a selection. A raising
      // selection is made only without a current T-CONT, so no charge of the
      // tenant can land while it is out and the answer replaces v[t].
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vtime[port][tenant] <= '0;
        end else if (charge_here) begin
          vtime[port][tenant] <= vtime[port][tenant] + inc_charge_s5;
        end else if (select_here && select_raise[port][tenant]) begin
          vtime[port][tenant] <= resp_r.vtime;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          select_raise[port][tenant] <= 1'b0;
        end else if (pushed && first_req_s7.op == CAL_SELECT &&
                     first_req_s7.tenant == TENANT_W'(tenant)) begin
          select_raise[port][tenant] <= may_raise_s7;
        end
      end

      // Total weight of the backlogged T-CONTs
      assign weight_add = (own_s7 && decision_s7.add_valid &&
                           decision_s7.add_tenant == TENANT_W'(tenant)) ?
                          WSUM_W'(decision_s7.add_weight) : '0;
      assign weight_sub = (own_s7 && decision_s7.sub_valid &&
                           decision_s7.sub_tenant == TENANT_W'(tenant)) ?
                          WSUM_W'(decision_s7.sub_weight) : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight_sum[port][tenant] <= '0;
        end else if (own_s7 && op_s[7].op != OP_DEFERRED) begin
          weight_sum[port][tenant] <= weight_sum[port][tenant] + weight_add - weight_sub;
        end
      end

      // Selection in flight
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          select_pending[port][tenant] <= 1'b0;
        end else if ((own_tenant_s0 && (op_s0.op == OP_PROMOTE || op_s0.op == OP_SET_ASIDE ||
                                        op_s0.op == OP_SELECT)) ||
                     (lookahead_here)) begin
          select_pending[port][tenant] <= 1'b1;
        end else if (select_here) begin
          select_pending[port][tenant] <= 1'b0;
        end
      end

      // Next T-CONT
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_valid[port][tenant] <= 1'b0;
        end else if (select_here) begin
          next_valid[port][tenant] <= resp_r.found;
        end else if (own_tenant_s0 && (op_s0.op == OP_PROMOTE || op_s0.op == OP_SET_ASIDE ||
                                       op_s0.op == OP_RETURN)) begin
          next_valid[port][tenant] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_tcont[port][tenant]  <= '0;
          next_finish[port][tenant] <= '0;
        end else if (select_here && resp_r.found) begin
          next_tcont[port][tenant]  <= resp_r.tcont;
          next_finish[port][tenant] <= resp_r.key_finish;
        end
      end

      // Current T-CONT and its round
      logic promote_here;
      logic charge_round_here;
      logic round_end_here;
      logic continue_here;

      assign promote_here = own_s2 && op_s[2].op == OP_PROMOTE &&
                            op_s[2].tenant == TENANT_W'(tenant);
      assign charge_round_here = own_tenant_s0 && take_cmd_s0 &&
                                 (op_s0.op == OP_DISPATCH || op_s0.op == OP_ROUND_END);
      assign round_end_here = own_s7 && round_end_s7 && tenant_s7 == TENANT_W'(tenant);
      assign continue_here = round_end_here && continue_s7;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          current_valid[port][tenant] <= 1'b0;
        end else if (promote_here) begin
          current_valid[port][tenant] <= 1'b1;
        end else if (round_end_here && !continue_s7) begin
          current_valid[port][tenant] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_state[port][tenant] <= '0;
        end else if (promote_here) begin
          round_state[port][tenant] <= '{
              tcont: op_s[2].tcont,
              onu: entry_s2.onu,
              profile: entry_s2.profile,
              alloc_id: entry_s2.alloc_id,
              round_left: round_length(entry_s2.na, entry_s2.be, cfg_all_port[port].max_alloc),
              served: '0,
              round_weight: weight_recorded_s2,
              na: entry_s2.na,
              be: entry_s2.be,
              weight_na: entry_s2.weight_na,
              weight_be: entry_s2.weight_be
          };
        end else if (continue_here) begin
          round_state[port][tenant].round_left   <= length_s[7];
          round_state[port][tenant].served       <= '0;
          round_state[port][tenant].round_weight <= weight_new_s[7];
        end else if (charge_round_here) begin
          round_state[port][tenant] <= round_after_s0;
        end
      end

      // Exports
      assign tcs_tns_current_valid[port][tenant] = current_valid[port][tenant];
      assign tcs_tns_current[port][tenant] = '{
              tcont: round_state[port][tenant].tcont,
              onu: round_state[port][tenant].onu,
              profile: round_state[port][tenant].profile,
              alloc_id: round_state[port][tenant].alloc_id,
              round_left: round_state[port][tenant].round_left
          };
      assign tcs_tns_next_valid[port][tenant] = next_valid[port][tenant];
      assign tcs_tns_next_tcont[port][tenant] = next_tcont[port][tenant];
      assign tcs_tns_select_pending[port][tenant] = select_pending[port][tenant];
      assign tcs_tns_backlogged[port][tenant] = current_valid[port][tenant] ||
                                                next_valid[port][tenant] ||
                                                select_pending[port][tenant] ||
                                                cal_tcs_occupied[port][tenant];
    end

    // A port is idle when nothing of it is held, in flight or unanswered
    logic in_flight;
    always_comb begin
      in_flight = own_s0;
      for (int stage = 1; stage < Stages; stage++) begin
        if (valid_s[stage] && op_s[stage].port == PORT_W'(port)) in_flight = 1'b1;
      end
    end

    assign port_busy[port] = in_flight || cmd_pending[port] || deferred_valid[port] ||
                             outstanding[port] != '0;
    assign port_idle[port] = !port_busy[port];
    assign tcs_tns_idle[port] = port_idle[port] && phase_end_state[port] == PHASE_END_IDLE;
    assign tcs_tns_cmd_ready[port] = !cmd_pending[port];
  end



  // A phase-end step with nothing to do moves on without a slot
  function automatic logic phase_end_wait(logic [PORT_W-1:0] port);
    logic [TENANT_W-1:0] tenant;
    tenant = phase_end_tenant[port];
    unique case (phase_end_state[port])
      PHASE_END_CURRENT, PHASE_END_NEXT: return select_pending[port][tenant];
      default:                           return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{sla_tcs_op.old_tenant, sla_tcs_op.tenant_changed,
                           sla_tcs_op.weight_changed, push_ready, served_done_s5,
                           resp_r.key_start, cmd_s0.words,
                                                      cmd_s0.port, pass_s2.port, pass_s2.tcont, pass_s2.old_tenant,
                           pass_s2.tenant_changed, pass_s2.weight_changed, decision_s7.mode};

endmodule
