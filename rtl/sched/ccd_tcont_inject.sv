// ============================================================================
// ccd_tcont_inject.sv  Stage-0 choice of the operation of a wheel slot
// ============================================================================

module ccd_tcont_inject
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                                               tcs_inject_init_busy,
    input  logic       [PORT_W-1:0]                            tcs_inject_port_s0,
    input  cal_count_t [ PORTS-1:0]                            tcs_inject_queue_count,
    input  logic                                               tcs_inject_pass_valid_s0,
    input  pass_op_t                                           tcs_inject_pass_s0,
    input  logic       [ PORTS-1:0]                            tcs_inject_cmd_pending,
    input  logic       [ PORTS-1:0]                            tcs_inject_cmd_empty,
    input  sched_cmd_t [ PORTS-1:0]                            tcs_inject_cmd_held,
    input  round_t     [ PORTS-1:0]                            tcs_inject_cmd_round,
    input  phase_end_e [ PORTS-1:0]                            tcs_inject_phase_state,
    input  logic       [ PORTS-1:0][TENANT_W-1:0]              tcs_inject_phase_tenant,
    input  logic                                               tcs_inject_phase_ready_s0,
    input  round_t     [ PORTS-1:0][ TENANTS-1:0]              tcs_inject_round,
    input  logic       [ PORTS-1:0][ TENANTS-1:0][TCONT_W-1:0] tcs_inject_next_tcont,
    input  logic       [ PORTS-1:0]                            tcs_inject_answer_valid,
    input  logic       [ PORTS-1:0][TENANT_W-1:0]              tcs_inject_answer_tenant,
    input  logic       [ PORTS-1:0][ TCONT_W-1:0]              tcs_inject_answer_tcont,
    output logic                                               inject_tcs_take_answer_s0,
    output logic                                               inject_tcs_valid_s0,
    output op_t                                                inject_tcs_op_s0,
    output logic                                               inject_tcs_take_cmd_s0,
    output logic                                               inject_tcs_take_phase_end_s0,
    output logic                                               inject_tcs_pass_ready_s0,
    output round_t                                             inject_tcs_round_after_s0
);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic       [  PORT_W-1:0] port_s0;
  logic                      queue_room_s0;
  sched_cmd_t                cmd_s0;
  phase_end_e                phase_state_s0;
  logic       [TENANT_W-1:0] phase_tenant_s0;
  round_t                    round_cmd_s0;
  round_t                    round_phase_s0;
  round_t                    round_after_s0;
  logic       [ TCONT_W-1:0] next_cmd_s0;
  logic       [ TCONT_W-1:0] next_phase_s0;
  logic                      from_phase_end_s0;
  logic                      take_pass_s0;
  logic                      take_cmd_s0;
  logic                      take_phase_end_s0;
  logic                      take_answer_s0;
  op_t                       op_s0;

  assign port_s0 = tcs_inject_port_s0;
  // The previous operation of the port has left stage 7 by its next slot, so
  // the queue needs room only for the pushes of this one.
  assign queue_room_s0 = tcs_inject_queue_count[port_s0] <=
                         cal_count_t'(TCS_CAL_QUEUE_DEPTH - TCS_CAL_PUSHES);
  assign cmd_s0 = tcs_inject_cmd_held[port_s0];
  assign phase_state_s0 = tcs_inject_phase_state[port_s0];
  assign phase_tenant_s0 = tcs_inject_phase_tenant[port_s0];

  // The rounds and next T-CONTs of the command tenant and the phase-end
  // tenant are read beside the arbitration, which only picks among them.
  // The command's round was read when the command arrived.
  assign round_cmd_s0 = tcs_inject_cmd_round[port_s0];
  assign round_phase_s0 = tcs_inject_round[port_s0][phase_tenant_s0];
  assign next_cmd_s0 = tcs_inject_next_tcont[port_s0][cmd_s0.tenant];
  assign next_phase_s0 = tcs_inject_next_tcont[port_s0][phase_tenant_s0];
  assign from_phase_end_s0 = phase_state_s0 != PHASE_END_IDLE &&
                             phase_state_s0 != PHASE_END_SETTLE;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  always_comb begin
    take_phase_end_s0 = 1'b0;
    take_answer_s0    = 1'b0;
    take_cmd_s0       = 1'b0;
    take_pass_s0      = 1'b0;
    op_s0             = '0;
    op_s0.port        = port_s0;
    if (!tcs_inject_init_busy) begin
      if (from_phase_end_s0) begin
        take_phase_end_s0 = queue_room_s0 && tcs_inject_phase_ready_s0;
        op_s0.tenant      = phase_tenant_s0;
        unique case (phase_state_s0)
          PHASE_END_CURRENT: begin
            op_s0.op      = OP_ROUND_END;
            op_s0.tcont   = round_phase_s0.tcont;
            op_s0.closing = 1'b1;
          end
          PHASE_END_NEXT: begin
            op_s0.op    = OP_RETURN;
            op_s0.tcont = next_phase_s0;
          end
          PHASE_END_RESTORE: begin
            op_s0.op    = OP_RESTORE;
            op_s0.tcont = round_phase_s0.tcont;
          end
          default: op_s0.op = OP_DRAIN;
        endcase
      end else if (tcs_inject_answer_valid[port_s0]) begin
        // Pushes nothing, so it needs no room in the queue
        take_answer_s0 = 1'b1;
        op_s0.op       = OP_ASIDE;
        op_s0.tenant   = tcs_inject_answer_tenant[port_s0];
        op_s0.tcont    = tcs_inject_answer_tcont[port_s0];
      end else if (tcs_inject_cmd_pending[port_s0]) begin
        take_cmd_s0  = queue_room_s0 || (cmd_s0.op == SCHED_DISPATCH && !cmd_s0.end_round);
        op_s0.tenant = cmd_s0.tenant;
        op_s0.words  = cmd_s0.words;
        op_s0.take   = cmd_s0.end_round ? cmd_s0.take : TAKE_NONE;
        unique case (cmd_s0.op)
          SCHED_DISPATCH: begin
            op_s0.op         = cmd_s0.end_round ? OP_ROUND_END : OP_DISPATCH;
            op_s0.tcont      = round_cmd_s0.tcont;
            op_s0.take_tcont = next_cmd_s0;
          end
          SCHED_PROMOTE: begin
            op_s0.op    = OP_PROMOTE;
            op_s0.tcont = next_cmd_s0;
          end
          SCHED_SET_ASIDE: begin
            op_s0.op    = OP_SET_ASIDE;
            op_s0.tcont = next_cmd_s0;
            op_s0.spent = 1'b1;
            op_s0.empty = tcs_inject_cmd_empty[port_s0];
          end
          default: begin
            op_s0.op    = OP_SELECT;
            op_s0.spent = cmd_s0.spent;
            op_s0.empty = tcs_inject_cmd_empty[port_s0];
          end
        endcase
      end else if (tcs_inject_pass_valid_s0 && tcs_inject_pass_s0.port == port_s0) begin
        take_pass_s0 = queue_room_s0;
        op_s0.op     = OP_PASS;
        op_s0.tenant = tcs_inject_pass_s0.tenant;
        op_s0.tcont  = tcs_inject_pass_s0.tcont;
        op_s0.pass   = tcs_inject_pass_s0;
      end
    end

    // Only a held command carries words and only a phase-end round end
    // reads another tenant
    op_s0.round = from_phase_end_s0 ? round_phase_s0 : round_after_s0;
  end

  // ==========================================================================
  // Charge of the current round
  // ==========================================================================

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

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign inject_tcs_valid_s0 = take_phase_end_s0 || take_answer_s0 || take_cmd_s0 || take_pass_s0;
  assign inject_tcs_take_answer_s0 = take_answer_s0;
  assign inject_tcs_op_s0 = op_s0;
  assign inject_tcs_take_cmd_s0 = take_cmd_s0;
  assign inject_tcs_take_phase_end_s0 = take_phase_end_s0;
  assign inject_tcs_pass_ready_s0 = take_pass_s0;
  assign inject_tcs_round_after_s0 = round_after_s0;

  logic unused_command;
  assign unused_command = ^cmd_s0.port;

endmodule
