// ============================================================================
// ccd_cover_calendar.sv  Calendar base, wait check and queue cover points
// ============================================================================

module ccd_cover_calendar
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              look_valid,
    input logic           [      PORT_W-1:0] look_port,
    input logic                              look_walk_active,
    input logic                              look_wait_done,
    input logic                              look_may_raise,
    input logic                              look_ready_nonempty,
    input logic                              look_wait_occupied,
    input logic                              look_wait_late,
    input logic                              look_wait_not_due,
    input uop_e                              look_step_kind,
    input logic                              look_step_check,
    input select_update_t                    select_update
);

  // ==========================================================================
  // Wait move refused although v[t] is behind the wait base
  // ==========================================================================

  // The step planned in L2 comes back on the select update five cycles later.
  // A move or a check that rides on a pop or empty answer can find the head
  // due, and only those two outcomes count as a due head.
  localparam int unsigned OutcomeDelay = 5;

  typedef struct packed {
    logic              raise;
    logic              late;
    logic              move;
    logic              check;
    logic [PORT_W-1:0] port;
  } planned_move_t;

  logic          skip_candidate;
  logic          raise_refused;
  logic          late_refused;
  planned_move_t planned_move      [OutcomeDelay];
  planned_move_t outcome_move;
  logic          outcome_here;
  logic          outcome_due;

  assign skip_candidate = look_valid && !look_walk_active && !look_wait_done &&
      look_wait_occupied && look_wait_not_due;

  // Raising select on an empty ready calendar, late list empty
  assign raise_refused = skip_candidate && !look_wait_late && look_may_raise &&
      !look_ready_nonempty;

  // The occupied wait late list alone stops the skip
  assign late_refused = skip_candidate && look_wait_late &&
      !(look_may_raise && !look_ready_nonempty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < OutcomeDelay; stage++) planned_move[stage] <= '0;
    end else begin
      planned_move[0] <= '{
          raise: raise_refused,
          late: late_refused,
          move: look_step_kind == UOP_MOVE,
          check: look_step_check,
          port: look_port
      };
      for (int stage = 1; stage < OutcomeDelay; stage++) begin
        planned_move[stage] <= planned_move[stage-1];
      end
    end
  end

  assign outcome_move = planned_move[OutcomeDelay-1];
  assign outcome_here = select_update.valid && select_update.port == outcome_move.port;

  // A check found its head due and moved it, so the select neither ended nor
  // restarted, or a move was taken without writing v[t]
  assign outcome_due = outcome_move.check ? (!select_update.finish && !select_update.restart) :
      (outcome_move.move && !select_update.wait_done && !select_update.vtime_write);

  cover_calendar_raise_refuses_skip: cover property (@(posedge clk) rst_n && raise_refused);

  // v[t] rose to the key of the first wait entry
  cover_calendar_raise_to_wait: cover property (@(posedge clk)
      rst_n && outcome_here && outcome_move.raise && select_update.vtime_write);

  cover_calendar_late_refuses_skip: cover property (@(posedge clk) rst_n && late_refused);

  // The late head was due while v[t] was behind the wait base bucket, so a
  // skip would have left it in the wait calendar
  cover_calendar_late_entry_due: cover property (@(posedge clk)
      rst_n && outcome_here && outcome_move.late && outcome_due);

endmodule

// ============================================================================
// Request queues of several ports
// ============================================================================

module ccd_cover_calendar_issue
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [PORTS-1:0]                         queue_valid,
    input logic [PORTS-1:0][$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [PORTS-1:0]                         request_accept
);

  logic [$clog2(PORTS+1)-1:0] queued_ports;
  logic [$clog2(PORTS+1)-1:0] accepting_ports;
  logic                       queue_full;

  always_comb begin
    queued_ports    = '0;
    accepting_ports = '0;
    queue_full      = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      queued_ports    += $bits(queued_ports)'(queue_valid[port]);
      accepting_ports += $bits(accepting_ports)'(request_accept[port]);
      queue_full      |= (queue_count[port] == $bits(queue_count[port])'(QUEUE_DEPTH));
    end
  end

  cover_calendar_several_ports_queued: cover property (@(posedge clk)
      rst_n && (queued_ports > 1));

  cover_calendar_every_port_queued: cover property (@(posedge clk)
      rst_n && (int'(queued_ports) == PORTS));

  // Insert of a round end and the select behind it, both held
  cover_calendar_queue_full: cover property (@(posedge clk) rst_n && queue_full);

  cover_calendar_several_ports_taken: cover property (@(posedge clk)
      rst_n && (accepting_ports > 1));

endmodule

bind ccd_calendar_issue ccd_cover_calendar_issue u_ccd_cover_calendar_issue (
    .clk           (clk),
    .rst_n         (rst_n),
    .queue_valid   (issue_plan_held_valid),
    .queue_count   (queue_count),
    .request_accept(request_accept_s0)
);

// ============================================================================
// Steps that do the work of two
// ============================================================================

module ccd_cover_calendar_step
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic       valid_s3,
    input uop_t       uop_s3,
    input logic       check_due_s3,
    input logic       insert_s3,
    input logic       keep_s3,
    input list_t      target_list_s3,
    input list_t      head_list_s3,
    input cal_state_t target_state_s3,
    input logic       empty_insert_s3,
    input tag_t       key_s3,
    input logic       resp_valid,
    input cal_resp_t resp
);

  logic rebase_s3;

  assign rebase_s3 = valid_s3 && uop_s3.from_map &&
      ((uop_s3.kind == UOP_MOVE) || (uop_s3.kind == UOP_POP));

  // Base move and wait move, or base move and pop, in one turn
  cover_calendar_move_with_base: cover property (@(posedge clk)
      rst_n && rebase_s3 && (uop_s3.kind == UOP_MOVE));

  cover_calendar_pop_with_base: cover property (@(posedge clk)
      rst_n && rebase_s3 && (uop_s3.kind == UOP_POP) && !check_due_s3);

  // Wait check and pop, or wait check and empty answer, in one turn
  cover_calendar_check_and_pop: cover property (@(posedge clk)
      rst_n && valid_s3 && uop_s3.wait_check && (uop_s3.kind == UOP_POP) && !check_due_s3);

  cover_calendar_check_and_empty: cover property (@(posedge clk)
      rst_n && valid_s3 && uop_s3.wait_check && (uop_s3.kind == UOP_EMPTY) && !check_due_s3);

  // The checked entry was due, so the step moved it instead of answering
  cover_calendar_check_moves: cover property (@(posedge clk)
      rst_n && valid_s3 && check_due_s3);

  // A check rides again after a riding check of the same select moved its
  // entry. Any select answer of the port ends the run.
  logic [PORTS-1:0] check_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_moved <= '0;
    end else begin
      if (resp_valid && (resp.op == CAL_SELECT)) begin
        check_moved[resp.port] <= 1'b0;
      end
      if (check_due_s3) begin
        check_moved[uop_s3.port] <= 1'b1;
      end
    end
  end

  cover_calendar_check_rides_again: cover property (@(posedge clk)
      rst_n && valid_s3 && uop_s3.wait_check && check_moved[uop_s3.port]);

  // Late lists: a late head popped ahead of an occupied base bucket, and a
  // reinsert that keeps its place
  cover_calendar_late_pop_over_bucket: cover property (@(posedge clk)
      rst_n && valid_s3 && (uop_s3.kind == UOP_POP) && !check_due_s3 &&
      (head_list_s3.kind == LIST_LATE) &&
      target_state_s3.map[target_state_s3.base[BUCKET_IDX_W-1:0]]);

  cover_calendar_late_reinsert: cover property (@(posedge clk)
      rst_n && keep_s3);

  // Walks into finer lists
  cover_calendar_span_walk: cover property (@(posedge clk)
      rst_n && valid_s3 && (uop_s3.kind == UOP_WALK) && (head_list_s3.kind == LIST_SPAN) &&
      insert_s3 && (target_list_s3.kind == LIST_BUCKET));

  cover_calendar_block_walk: cover property (@(posedge clk)
      rst_n && valid_s3 && (uop_s3.kind == UOP_WALK) && (head_list_s3.kind == LIST_BLOCK) &&
      insert_s3 && (target_list_s3.kind == LIST_SPAN));

  // A NORMALIZE into a new block lands on a block start, since a span move
  // never reaches span 0.
  logic [BLOCK_NUM_W-1:0] old_block_s3;
  logic [BLOCK_NUM_W-1:0] new_block_s3;
  logic                   normalize_s3;
  logic                   block_move_s3;

  assign normalize_s3 = valid_s3 && (uop_s3.kind == UOP_NORMALIZE);
  assign old_block_s3 = target_state_s3.base[BLOCK_LSB+:BLOCK_NUM_W];
  assign new_block_s3 = uop_s3.base[BLOCK_LSB+:BLOCK_NUM_W];
  assign block_move_s3 = normalize_s3 && (uop_s3.base[BLOCK_LSB-1:0] == '0) &&
      (new_block_s3 != old_block_s3);

  // The block search passes list 15 and lands on a list index at or below
  // that of the old block, and the own index, 16 blocks ahead
  cover_calendar_wrap: cover property (@(posedge clk)
      rst_n && block_move_s3 &&
      (new_block_s3[BLOCK_IDX_W-1:0] <= old_block_s3[BLOCK_IDX_W-1:0]));

  cover_calendar_own_block: cover property (@(posedge clk)
      rst_n && block_move_s3 &&
      (new_block_s3[BLOCK_IDX_W-1:0] == old_block_s3[BLOCK_IDX_W-1:0]));

  // The block number of a base decreases across the wrap of the tag range,
  // by a NORMALIZE or by an insertion into an empty calendar
  logic [BLOCK_NUM_W-1:0] key_block_s3;

  assign key_block_s3 = key_s3[TAG_W-1:BLOCK_SHIFT];

  cover_calendar_tag_wrap: cover property (@(posedge clk)
      rst_n && ((block_move_s3 && (new_block_s3 < old_block_s3)) ||
                (valid_s3 && empty_insert_s3 && (key_block_s3 < old_block_s3))));

  // A span NORMALIZE that follows a block walk in the same lookup
  logic     [PORTS-1:0] after_block_walk;
  cal_sel_e             block_walk_calendar[PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_block_walk <= '0;
    end else if (block_move_s3) begin
      after_block_walk[uop_s3.port] <= 1'b1;
    end else if (valid_s3 && !(uop_s3.kind inside {UOP_WALK, UOP_START})) begin
      after_block_walk[uop_s3.port] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (block_move_s3) begin
      block_walk_calendar[uop_s3.port] <= uop_s3.calendar;
    end
  end

  cover_calendar_normalize_twice: cover property (@(posedge clk)
      rst_n && normalize_s3 && !block_move_s3 && after_block_walk[uop_s3.port] &&
      (block_walk_calendar[uop_s3.port] == uop_s3.calendar));

  // Chains of set-asides of a select made with the budget spent
  logic [PORTS-1:0] chain_aside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_aside <= '0;
    end else if (resp_valid) begin
      chain_aside[resp.port] <= resp.aside;
    end
  end

  cover_calendar_chain_found: cover property (@(posedge clk)
      rst_n && resp_valid && (resp.op == CAL_SELECT) && !resp.aside && resp.found &&
      chain_aside[resp.port]);

  cover_calendar_chain_empty: cover property (@(posedge clk)
      rst_n && resp_valid && (resp.op == CAL_SELECT) && !resp.found && chain_aside[resp.port]);

  // Two set-asides in a row
  cover_calendar_chain_aside_again: cover property (@(posedge clk)
      rst_n && resp_valid && resp.aside && chain_aside[resp.port]);

endmodule

bind ccd_calendar ccd_cover_calendar_step u_ccd_cover_calendar_step (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s3      (valid_s3),
    .uop_s3        (uop_s3),
    .check_due_s3  (check_due_s3),
    .insert_s3     (insert_s3),
    .keep_s3       (keep_s3),
    .target_list_s3(target_list_s3),
    .head_list_s3   (stage_s3.info.list),
    .target_state_s3(stage_s3.target),
    .empty_insert_s3(insert_s3 && calendar_empty_s3),
    .key_s3         (stage_s3.key),
    .resp_valid    (cal_tcs_resp_valid),
    .resp          (cal_tcs_resp)
);
