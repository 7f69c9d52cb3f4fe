// ============================================================================
// ccd_tcont_decide.sv  Stage-2 decision on the tag entry of an operation
// ============================================================================

module ccd_tcont_decide
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  op_t                           pipe_decide_op_s2,
    input  tag_entry_t                    pipe_decide_entry_s2,
    input  logic       [      WORD_W-1:0] pipe_decide_max_alloc_s2,
    input  logic       [     ROUND_W-1:0] pipe_decide_length_s2,
    input  logic       [WEIGHT_VAL_W-1:0] pipe_decide_weight_s2,
    input  tag_t                          pipe_decide_vtime_s2,
    input  tag_t                          pipe_decide_vtime_entry_s2,
    output decision_t                     decide_pipe_decision_s2,
    output tag_t                          decide_pipe_rebase_vtime_s2,
    output logic       [      WSUM_W-1:0] decide_pipe_rebase_weight_s2,
    output logic       [  INC_WORD_W-1:0] decide_pipe_rebase_words_s2,
    output logic                          decide_pipe_rebase_window_s2
);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  op_t                           op_s2;
  tag_entry_t                    entry_s2;
  pass_op_t                      pass_s2;
  logic       [WEIGHT_VAL_W-1:0] weight_recorded_s2;
  logic       [WEIGHT_VAL_W-1:0] weight_pass_s2;
  logic       [     ROUND_W-1:0] length_pass_s2;
  logic                          demand_s2;
  decision_t                     decision_s2;
  tag_t                          rebase_vtime_s2;
  logic       [      WSUM_W-1:0] rebase_weight_s2;
  logic       [  INC_WORD_W-1:0] rebase_words_s2;

  assign op_s2              = pipe_decide_op_s2;
  assign entry_s2           = pipe_decide_entry_s2;
  assign pass_s2            = op_s2.pass;
  assign weight_recorded_s2 = round_weight(entry_s2.na, entry_s2.weight_na, entry_s2.weight_be);
  assign weight_pass_s2     = round_weight(pass_s2.na, pass_s2.weight_na, pass_s2.weight_be);
  assign length_pass_s2     = round_length(pass_s2.na, pass_s2.be, pipe_decide_max_alloc_s2);
  assign demand_s2          = (pass_s2.na != '0) || (pass_s2.be != '0);

  // ==========================================================================
  // Decision per operation
  // ==========================================================================

  always_comb begin
    decision_s2            = '0;
    decision_s2.entry      = entry_s2;
    decision_s2.old_start  = entry_s2.start;
    decision_s2.old_finish = entry_s2.finish;
    decision_s2.mode       = REBASE_HOLD;
    rebase_vtime_s2        = pipe_decide_vtime_s2;
    rebase_weight_s2       = WSUM_W'(weight_pass_s2);
    rebase_words_s2        = INC_WORD_W'(length_pass_s2);
    unique case (op_s2.op)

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
          rebase_vtime_s2             = pipe_decide_vtime_entry_s2;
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
          // The calendar unlinks a linked node from the old tenant's list
          // before it files it, so a move with demand left is one insert.
          if (entry_s2.tenant != pass_s2.tenant) begin
            decision_s2.mode = REBASE_FRESH;
            if (!demand_s2) rebase_words_s2 = '0;
            if (demand_s2) begin
              decision_s2.first_valid  = 1'b1;
              decision_s2.first_op     = CAL_INSERT;
              decision_s2.first_tenant = pass_s2.tenant;
            end else if (entry_s2.scheduled) begin
              decision_s2.first_valid  = 1'b1;
              decision_s2.first_op     = CAL_REMOVE;
              decision_s2.first_tenant = entry_s2.tenant;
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

      // End of a round, the entry is written at stage 7
      OP_ROUND_END: begin
        decision_s2.write_entry = 1'b1;
        decision_s2.entry.na = op_s2.round.na;
        decision_s2.entry.be = op_s2.round.be;
        decision_s2.keep            = (({1'b0, op_s2.round.na} + {1'b0, op_s2.round.be}) >=
                                       (SURPLUS_W + 1)'(MIN_GRANT));
        decision_s2.entry.scheduled = decision_s2.keep;
        decision_s2.first_valid = decision_s2.keep;
        decision_s2.first_op = CAL_INSERT;
        decision_s2.first_tenant = op_s2.tenant;
        decision_s2.sub_valid = 1'b1;
        decision_s2.sub_tenant = op_s2.tenant;
        decision_s2.sub_weight = op_s2.round.round_weight;
        decision_s2.add_valid = decision_s2.keep;
        decision_s2.add_tenant = op_s2.tenant;
        decision_s2.add_weight = pipe_decide_weight_s2;
        decision_s2.mode = REBASE_KEEP;
        rebase_vtime_s2 = '0;
        rebase_weight_s2 = WSUM_W'(pipe_decide_weight_s2);
        rebase_words_s2 = INC_WORD_W'(pipe_decide_length_s2);
      end

      // Selections, whose select was queued at stage 1
      OP_PROMOTE, OP_SELECT: ;

      // Set aside by the calendar on the way of a select
      OP_ASIDE: begin
        decision_s2.sub_valid  = 1'b1;
        decision_s2.sub_tenant = op_s2.tenant;
        decision_s2.sub_weight = weight_recorded_s2;
      end

      OP_SET_ASIDE: begin
        decision_s2.sub_valid  = !op_s2.empty;
        decision_s2.sub_tenant = op_s2.tenant;
        decision_s2.sub_weight = weight_recorded_s2;
      end

      // Unserved T-CONTs put back at the end of the phase, tags unchanged
      OP_RETURN, OP_RESTORE: begin
        decision_s2.first_valid  = 1'b1;
        decision_s2.first_op     = CAL_INSERT;
        decision_s2.first_tenant = op_s2.tenant;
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

  assign decide_pipe_decision_s2      = decision_s2;
  assign decide_pipe_rebase_vtime_s2  = rebase_vtime_s2;
  assign decide_pipe_rebase_weight_s2 = rebase_weight_s2;
  assign decide_pipe_rebase_words_s2  = rebase_words_s2;

  // Every T-CONT that a pass update leaves in a calendar is held to the window
  assign decide_pipe_rebase_window_s2 = (op_s2.op == OP_PASS) && decision_s2.entry.scheduled;

  logic unused_fields;
  assign unused_fields = ^{op_s2, pass_s2};

endmodule
