// ============================================================================
// ccd_tcont_state.sv  Per-port rounds, current and next T-CONTs
// ============================================================================

module ccd_tcont_state
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  port_cfg_t     [       PORTS-1:0]                           tcs_state_cfg,
    input  logic          [       PORTS-1:0][TENANTS-1:0]              tcs_state_occupied,
    input  logic                                                       tcs_state_cmd_valid,
    input  sched_cmd_t                                                 tcs_state_cmd,
    input  logic                                                       tcs_state_valid_s0,
    input  op_t                                                        tcs_state_op_s0,
    input  logic                                                       tcs_state_take_cmd_s0,
    input  round_t                                                     tcs_state_round_after_s0,
    input  logic                                                       tcs_state_valid_s2,
    input  op_t                                                        tcs_state_op_s2,
    input  tag_entry_t    [       PORTS-1:0]                           tcs_state_entry_s2,
    input  logic                                                       tcs_state_valid_s6,
    input  op_t                                                        tcs_state_op_s6,
    input  logic                                                       tcs_state_charge_valid_s6,
    input  tag_t                                                       tcs_state_vtime_new_s6,
    input  logic                                                       tcs_state_valid_s7,
    input  op_t                                                        tcs_state_op_s7,
    input  decision_t                                                  tcs_state_decision_s7,
    input  logic          [       PORTS-1:0][        1:0]              tcs_state_pushes,
    input  logic                                                       tcs_state_select_push_s7,
    input  logic                                                       tcs_state_select_raise_s7,
    input  logic                                                       tcs_state_follow_s7,
    input  round_t                                                     tcs_state_take_round_s7,
    input  logic                                                       tcs_state_round_end_s7,
    input  logic                                                       tcs_state_continue_s7,
    input  logic                                                       tcs_state_lookahead_s7,
    input  logic          [     ROUND_W-1:0]                           tcs_state_length_s7,
    input  logic          [WEIGHT_VAL_W-1:0]                           tcs_state_weight_s7,
    input  logic                                                       tcs_state_resp_valid,
    input  cal_resp_t                                                  tcs_state_resp,
    input  logic          [       PORTS-1:0]                           tcs_state_in_flight,
    input  logic          [       PORTS-1:0]                           tcs_state_pass_start,
    input  logic                                                       tcs_state_take_empty_s7,
    output tag_t          [       PORTS-1:0][TENANTS-1:0]              state_tcs_vtime,
    output logic          [       PORTS-1:0][TENANTS-1:0][ WSUM_W-1:0] state_tcs_weight_sum,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_select_raise,
    output round_t        [       PORTS-1:0][TENANTS-1:0]              state_tcs_round,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_current_valid,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_current_served,
    output current_info_t [       PORTS-1:0][TENANTS-1:0]              state_tcs_current,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_next_valid,
    output logic          [       PORTS-1:0][TENANTS-1:0][TCONT_W-1:0] state_tcs_next_tcont,
    output tag_t          [       PORTS-1:0][TENANTS-1:0]              state_tcs_next_finish,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_select_pending,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_backlogged,
    output logic          [       PORTS-1:0]                           state_tcs_cmd_pending,
    output sched_cmd_t    [       PORTS-1:0]                           state_tcs_cmd_held,
    output round_t        [       PORTS-1:0]                           state_tcs_cmd_round,
    output outstanding_t  [       PORTS-1:0]                           state_tcs_outstanding,
    output logic          [       PORTS-1:0]                           state_tcs_port_idle,
    output logic          [       PORTS-1:0]                           state_tcs_port_held,
    output alloc_count_t  [       PORTS-1:0][TENANTS-1:0]              state_tcs_alloc_count,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_count_zero,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_count_add,
    output logic          [       PORTS-1:0][TENANTS-1:0]              state_tcs_count_sub,
    output logic          [       PORTS-1:0]                           state_tcs_cmd_empty
);

  // ==========================================================================
  // Stage views
  // ==========================================================================

  op_t       op_s0;
  op_t       op_s2;
  op_t       op_s6;
  op_t       op_s7;
  decision_t decision_s7;
  cal_resp_t resp_r;

  assign op_s0       = tcs_state_op_s0;
  assign op_s2       = tcs_state_op_s2;
  assign op_s6       = tcs_state_op_s6;
  assign op_s7       = tcs_state_op_s7;
  assign decision_s7 = tcs_state_decision_s7;
  assign resp_r      = tcs_state_resp;

  // A pass update that leaves an allocated T-CONT in a calendar, or a round
  // end that inserts its T-CONT, adds one to the allocation count
  logic count_add_s7;

  assign count_add_s7 = (op_s7.op == OP_PASS && op_s7.pass.alloc && decision_s7.entry.scheduled) ||
                        (tcs_state_round_end_s7 && !tcs_state_continue_s7 &&
                         decision_s7.keep && !op_s7.closing);

  // ==========================================================================
  // Per port state
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic own_s0;
    logic own_s2;
    logic own_s6;
    logic own_s7;
    logic [1:0] pushed;
    logic responded;
    logic command_here;

    assign own_s0       = tcs_state_valid_s0 && op_s0.port == PORT_W'(port);
    assign own_s2       = tcs_state_valid_s2 && op_s2.port == PORT_W'(port);
    assign own_s6       = tcs_state_valid_s6 && op_s6.port == PORT_W'(port);
    assign own_s7       = tcs_state_valid_s7 && op_s7.port == PORT_W'(port);
    assign pushed       = tcs_state_pushes[port];
    assign responded    = tcs_state_resp_valid && resp_r.port == PORT_W'(port) && !resp_r.aside;
    assign command_here = tcs_state_cmd_valid && tcs_state_cmd.port == PORT_W'(port);

    // A promotion reads its own port's bank, which keeps the bank select
    // off the round length.
    tag_entry_t entry_s2;
    logic       unused_entry;
    assign entry_s2     = tcs_state_entry_s2[port];
    assign unused_entry = ^{entry_s2.start, entry_s2.finish, entry_s2.tenant, entry_s2.scheduled};

    // Held command, one per port turn
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_tcs_cmd_pending[port] <= 1'b0;
      end else if (command_here && tcs_state_cmd.op != SCHED_END_PHASE) begin
        state_tcs_cmd_pending[port] <= 1'b1;
      end else if (own_s0 && tcs_state_take_cmd_s0) begin
        state_tcs_cmd_pending[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_tcs_cmd_held[port] <= '0;
      end else if (command_here && tcs_state_cmd.op != SCHED_END_PHASE) begin
        state_tcs_cmd_held[port] <= tcs_state_cmd;
      end
    end

    // The round of the command's tenant is read when the command arrives,
    // which keeps the tenant select off the charge at stage 0. No other
    // operation changes that round before the command is taken, because the
    // tenant had a round open for dispatch when the command was sent.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_tcs_cmd_round[port] <= '0;
      end else if (command_here && tcs_state_cmd.op != SCHED_END_PHASE) begin
        state_tcs_cmd_round[port] <= state_tcs_round[port][tcs_state_cmd.tenant];
      end
    end

    // A take that would set aside or select with the budget spent reads the
    // allocation count of its tenant when it arrives. The tenant scheduler
    // sends it with no round end or select of the tenant in flight, so the
    // count cannot change before the take reaches stage 0.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_tcs_cmd_empty[port] <= 1'b0;
      end else if (command_here && tcs_state_cmd.op != SCHED_END_PHASE) begin
        state_tcs_cmd_empty[port] <= (tcs_state_cmd.op == SCHED_SET_ASIDE ||
                                      (tcs_state_cmd.op == SCHED_SELECT && tcs_state_cmd.spent)) &&
                                     state_tcs_count_zero[port][tcs_state_cmd.tenant];
      end
    end

    // Take carried out by a round end that did not continue
    logic follow_here;
    logic take_promote_here;
    logic take_aside_here;
    assign follow_here       = own_s7 && tcs_state_follow_s7;
    assign take_promote_here = follow_here && op_s7.take == TAKE_PROMOTE;
    assign take_aside_here   = follow_here && op_s7.take == TAKE_SET_ASIDE &&
                               !tcs_state_take_empty_s7;

    // Empty answer of a take on a zero count, given the cycle after stage 7
    logic                empty_answer_s8;
    logic [TENANT_W-1:0] empty_tenant_s8;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_answer_s8 <= 1'b0;
      end else begin
        empty_answer_s8 <= own_s7 && (op_s7.empty || tcs_state_take_empty_s7);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_tenant_s8 <= '0;
      end else if (own_s7) begin
        empty_tenant_s8 <= op_s7.tenant;
      end
    end

    // Requests in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_tcs_outstanding[port] <= '0;
      end else if (pushed != '0 || responded) begin
        state_tcs_outstanding[port] <= state_tcs_outstanding[port] + outstanding_t'(pushed) -
                                       outstanding_t'(responded);
      end
    end

    // Weight change of an operation, kept one cycle in a copy per port so
    // that the decision drives 16 tenant sums and not 128. The next read of
    // W[t] of the port is at the stage 2 of its next operation.
    logic                    weight_write_s8;
    logic                    weight_add_valid_s8;
    logic [    TENANT_W-1:0] weight_add_tenant_s8;
    logic [WEIGHT_VAL_W-1:0] weight_add_value_s8;
    logic                    weight_sub_valid_s8;
    logic [    TENANT_W-1:0] weight_sub_tenant_s8;
    logic [      WSUM_W-1:0] weight_sub_value_s8;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_write_s8     <= 1'b0;
        weight_add_valid_s8 <= 1'b0;
        weight_sub_valid_s8 <= 1'b0;
      end else begin
        weight_write_s8     <= own_s7;
        weight_add_valid_s8 <= own_s7 && decision_s7.add_valid;
        weight_sub_valid_s8 <= own_s7 && decision_s7.sub_valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_add_tenant_s8 <= '0;
        weight_add_value_s8  <= '0;
        weight_sub_tenant_s8 <= '0;
        weight_sub_value_s8  <= '0;
      end else if (own_s7) begin
        weight_add_tenant_s8 <= decision_s7.add_tenant;
        weight_add_value_s8 <= decision_s7.add_weight;
        weight_sub_tenant_s8 <= decision_s7.sub_tenant;
        weight_sub_value_s8  <= WSUM_W'(decision_s7.sub_weight) +
                                (take_aside_here ? WSUM_W'(tcs_state_take_round_s7.round_weight) : '0);
      end
    end

    // A port is idle when nothing of it is held, in flight or unanswered
    assign state_tcs_port_held[port] = tcs_state_in_flight[port] || state_tcs_cmd_pending[port] ||
                                       weight_write_s8 || empty_answer_s8 ||
                                       state_tcs_outstanding[port] != '0;
    assign state_tcs_port_idle[port] = !(own_s0 || state_tcs_port_held[port]);

    // ========================================================================
    // Per tenant state
    // ========================================================================

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic              own_tenant_s0;
      logic              charge_here;
      logic              select_here;
      logic              lookahead_here;
      logic              follow_tenant_here;
      logic              empty_here;
      logic [WSUM_W-1:0] weight_add;
      logic [WSUM_W-1:0] weight_sub;

      assign own_tenant_s0 = own_s0 && op_s0.tenant == TENANT_W'(tenant);
      assign charge_here = own_s6 && tcs_state_charge_valid_s6 && op_s6.tenant == TENANT_W'(tenant);
      assign select_here    = responded && resp_r.op == CAL_SELECT &&
                              resp_r.tenant == TENANT_W'(tenant);
      assign lookahead_here = own_s7 && tcs_state_lookahead_s7 && op_s7.tenant == TENANT_W'(tenant);
      assign follow_tenant_here = follow_here && op_s7.tenant == TENANT_W'(tenant);
      assign empty_here = empty_answer_s8 && empty_tenant_s8 == TENANT_W'(tenant);

      // Tenant virtual time: charges and the raise of a selection. A raising
      // selection is made only without a current T-CONT, so no charge of the
      // tenant can land while it is out and the answer replaces v[t].
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_vtime[port][tenant] <= '0;
        end else if (charge_here) begin
          state_tcs_vtime[port][tenant] <= tcs_state_vtime_new_s6;
        end else if (select_here && state_tcs_select_raise[port][tenant]) begin
          state_tcs_vtime[port][tenant] <= resp_r.vtime;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_select_raise[port][tenant] <= 1'b0;
        end else if (own_tenant_s0 && (op_s0.op == OP_PROMOTE || op_s0.op == OP_SET_ASIDE ||
                                       op_s0.op == OP_SELECT)) begin
          state_tcs_select_raise[port][tenant] <= op_s0.op != OP_PROMOTE;
        end else if (own_s7 && tcs_state_select_push_s7 && op_s7.tenant == TENANT_W'(tenant)) begin
          state_tcs_select_raise[port][tenant] <= tcs_state_select_raise_s7;
        end
      end

      // Total weight of the backlogged T-CONTs
      assign weight_add = (weight_add_valid_s8 && weight_add_tenant_s8 == TENANT_W'(tenant)) ?
                          WSUM_W'(weight_add_value_s8) : '0;
      assign weight_sub = (weight_sub_valid_s8 && weight_sub_tenant_s8 == TENANT_W'(tenant)) ?
                          weight_sub_value_s8 : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_weight_sum[port][tenant] <= '0;
        end else if (weight_write_s8) begin
          state_tcs_weight_sum[port][tenant] <= state_tcs_weight_sum[port][tenant] +
                                                weight_add - weight_sub;
        end
      end

      // Selection in flight. A command's select is counted from stage 0, and
      // a look-ahead or a take after a round end from its push at stage 7.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_select_pending[port][tenant] <= 1'b0;
        end else if ((own_tenant_s0 && (op_s0.op == OP_PROMOTE || op_s0.op == OP_SET_ASIDE ||
                                        op_s0.op == OP_SELECT)) ||
                     lookahead_here || follow_tenant_here) begin
          state_tcs_select_pending[port][tenant] <= 1'b1;
        end else if (select_here || empty_here) begin
          state_tcs_select_pending[port][tenant] <= 1'b0;
        end
      end

      // Next T-CONT
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_next_valid[port][tenant] <= 1'b0;
        end else if (select_here) begin
          state_tcs_next_valid[port][tenant] <= resp_r.found;
        end else if ((own_tenant_s0 && (op_s0.op == OP_PROMOTE || op_s0.op == OP_RETURN ||
                                        (op_s0.op == OP_SET_ASIDE && !op_s0.empty))) ||
                     (follow_tenant_here && op_s7.take != TAKE_SELECT &&
                      !tcs_state_take_empty_s7)) begin
          state_tcs_next_valid[port][tenant] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_next_tcont[port][tenant]  <= '0;
          state_tcs_next_finish[port][tenant] <= '0;
        end else if (select_here && resp_r.found) begin
          state_tcs_next_tcont[port][tenant]  <= resp_r.tcont;
          state_tcs_next_finish[port][tenant] <= resp_r.key_finish;
        end
      end

      // Current T-CONT and its round
      logic promote_here;
      logic charge_round_here;
      logic round_end_here;
      logic continue_here;
      logic closing_here;
      logic restore_here;

      assign promote_here = own_s2 && op_s2.op == OP_PROMOTE && op_s2.tenant == TENANT_W'(tenant);
      assign charge_round_here = own_tenant_s0 && tcs_state_take_cmd_s0 &&
                                 (op_s0.op == OP_DISPATCH || op_s0.op == OP_ROUND_END);
      assign round_end_here = own_s7 && tcs_state_round_end_s7 && op_s7.tenant == TENANT_W'(tenant);
      assign continue_here = round_end_here && tcs_state_continue_s7;
      assign restore_here = own_tenant_s0 && op_s0.op == OP_RESTORE;

      // A round-end dispatch closes the current T-CONT for dispatch at once,
      // so the tenant scheduler sees it open again only with its new round.
      assign closing_here = command_here && tcs_state_cmd.op == SCHED_DISPATCH &&
                            tcs_state_cmd.end_round && tcs_state_cmd.tenant == TENANT_W'(tenant);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_current_valid[port][tenant] <= 1'b0;
        end else if (closing_here) begin
          state_tcs_current_valid[port][tenant] <= 1'b0;
        end else if (promote_here || continue_here || (take_promote_here && follow_tenant_here)) begin
          state_tcs_current_valid[port][tenant] <= 1'b1;
        end else if (round_end_here || restore_here) begin
          state_tcs_current_valid[port][tenant] <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_round[port][tenant] <= '0;
        end else if (promote_here) begin
          state_tcs_round[port][tenant] <= '{
              tcont: op_s2.tcont,
              onu: entry_s2.onu,
              profile: entry_s2.profile,
              alloc_id: entry_s2.alloc_id,
              round_left: round_length(entry_s2.na, entry_s2.be, tcs_state_cfg[port].max_alloc),
              served: '0,
              round_weight: round_weight(entry_s2.na, entry_s2.weight_na, entry_s2.weight_be),
              na: entry_s2.na,
              be: entry_s2.be,
              weight_na: entry_s2.weight_na,
              weight_be: entry_s2.weight_be
          };
        end else if (take_promote_here && follow_tenant_here) begin
          state_tcs_round[port][tenant] <= tcs_state_take_round_s7;
        end else if (continue_here) begin
          state_tcs_round[port][tenant].round_left   <= tcs_state_length_s7;
          state_tcs_round[port][tenant].served       <= '0;
          state_tcs_round[port][tenant].round_weight <= tcs_state_weight_s7;
        end else if (charge_round_here) begin
          state_tcs_round[port][tenant] <= tcs_state_round_after_s0;
        end
      end

      // Allocation count: calendar entries of the tenant that hold an
      // allocation in this build. A found answer of this tenant can land in
      // the cycle of a stage-7 write of another tenant of the port.
      logic         count_add_here;
      logic         count_sub_here;
      alloc_count_t count_next;

      assign count_add_here = own_s7 && count_add_s7 && op_s7.tenant == TENANT_W'(tenant);
      assign count_sub_here = select_here && resp_r.found && resp_r.has;
      assign count_next     = state_tcs_alloc_count[port][tenant] +
                              alloc_count_t'(count_add_here) - alloc_count_t'(count_sub_here);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_tcs_alloc_count[port][tenant] <= '0;
          state_tcs_count_zero[port][tenant]  <= 1'b1;
        end else if (tcs_state_pass_start[port]) begin
          state_tcs_alloc_count[port][tenant] <= '0;
          state_tcs_count_zero[port][tenant]  <= 1'b1;
        end else if (count_add_here || count_sub_here) begin
          state_tcs_alloc_count[port][tenant] <= count_next;
          state_tcs_count_zero[port][tenant]  <= count_next == '0;
        end
      end

      assign state_tcs_count_add[port][tenant] = count_add_here;
      assign state_tcs_count_sub[port][tenant] = count_sub_here;

      // Exports
      assign state_tcs_current[port][tenant] = '{
              tcont: state_tcs_round[port][tenant].tcont,
              onu: state_tcs_round[port][tenant].onu,
              profile: state_tcs_round[port][tenant].profile,
              alloc_id: state_tcs_round[port][tenant].alloc_id,
              round_left: state_tcs_round[port][tenant].round_left,
              na: state_tcs_round[port][tenant].na,
              be: state_tcs_round[port][tenant].be
          };
      assign state_tcs_current_served[port][tenant] = state_tcs_round[port][tenant].served != '0;
      assign state_tcs_backlogged[port][tenant] = state_tcs_current_valid[port][tenant] ||
                                                  state_tcs_next_valid[port][tenant] ||
                                                  state_tcs_select_pending[port][tenant] ||
                                                  tcs_state_occupied[port][tenant];
    end
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  logic unused_fields;
  assign unused_fields = ^{op_s0, op_s2, op_s6, op_s7, decision_s7, resp_r.key_start,
                           tcs_state_cfg, tcs_state_cmd};

endmodule
