// =============================================================================
// ccd_calendar_sva.sv
// Checker for the calendar unit
// =============================================================================

module ccd_calendar_sva
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic          [      PORT_W-1:0] seq_wheel_port,
    input logic                             cal_seq_init_done,
    input logic          [       PORTS-1:0] tcs_cal_req_valid,
    input cal_req_t      [       PORTS-1:0] tcs_cal_req,
    input logic          [       PORTS-1:0] tcs_cal_req_may_raise,
    input logic          [       PORTS-1:0] cal_tcs_req_ready,
    input logic                             cal_tcs_resp_valid,
    input cal_resp_t                        cal_tcs_resp,
    input logic          [       PORTS-1:0] request_accept_s0,
    input logic          [       PORTS-1:0] queue_valid,
    input logic                             step_issue_s0,
    input logic                             request_issue_s0,
    input cal_op_e                          request_op_s0,
    input logic          [      PORT_W-1:0] request_port_s0,
    input logic          [       PORTS-1:0] plan_issue_busy,
    input logic                             plan_issue_valid_s0,
    input uop_t                             plan_issue_uop_s0,
    input logic                             valid_s3,
    input uop_t                             uop_s3,
    input logic                             move_taken_s3,
    input logic                             check_due_s3,
    input logic          [     TCONT_W-1:0] check_node_s3,
    input node_info_t                       check_info_s3,
    input link_t                            check_next_s3,
    input node_info_t                       info_s3,
    input link_t                            prev_s3,
    input link_t                            next_s3,
    input cal_sel_e                         target_calendar_s3,
    input logic                             remove_s3,
    input logic                             insert_s3,
    input list_t                            target_list_s3,
    input logic                             valid_s4,
    input logic                             insert_s4,
    input logic                             remove_s4,
    input logic                             respond_s4,
    input logic                             prepend_s4,
    input logic          [      PORT_W-1:0] port_s4,
    input logic          [     TCONT_W-1:0] node_s4,
    input logic          [    TENANT_W-1:0] target_tenant_s4,
    input cal_sel_e                         target_calendar_s4,
    input list_t                            target_list_s4,
    input logic                             base_write_s4,
    input node_info_t                       info_s4,
    input state_update_t                    pipe_state_update_s4,
    input tenant_state_t                    tenant_state         [PORTS][TENANTS],
    input info_access_t  [INFO_CLIENTS-1:0] info_access,
    input link_access_t  [PREV_CLIENTS-1:0] prev_access,
    input link_access_t  [NEXT_CLIENTS-1:0] next_access,
    input list_access_t  [LIST_CLIENTS-1:0] list_access,
    input logic                             valid_s5,
    input link_t                            neighbour_s5,
    input logic          [      PORT_W-1:0] port_s5,
    input logic          [    TENANT_W-1:0] target_tenant_s5,
    input cal_sel_e                         target_calendar_s5,
    input list_t                            target_list_s5
);

  localparam int Unlinked = -1;
  localparam int ListsPerCalendar = LISTS;
  localparam int SpanIndex = BUCKETS;
  localparam int BlockIndex = BUCKETS + SPANS;
  localparam int LateIndex = BUCKETS + SPANS + BLOCKS;

  // ===========================================================================
  // Handshake
  // ===========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_request
    request_known_a :
    assert property (@(posedge clk) disable iff (!rst_n) tcs_cal_req_valid[port] |-> !$isunknown(
        tcs_cal_req[port]
    ));

    request_on_own_port_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tcs_cal_req_valid[port] |-> (tcs_cal_req[port].port == PORT_W'(port)));

    request_held_until_taken_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tcs_cal_req_valid[port] && !cal_tcs_req_ready[port]) |=>
          (tcs_cal_req_valid[port] && $stable(
        tcs_cal_req[port]
    ) && $stable(
        tcs_cal_req_may_raise[port]
    )));
  end

  not_ready_during_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cal_seq_init_done |-> (cal_tcs_req_ready == '0));

  init_done_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) cal_seq_init_done |=> cal_seq_init_done);

  step_planned_for_busy_port_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_issue_busy[seq_wheel_port] |->
        plan_issue_valid_s0 && (plan_issue_uop_s0.port == seq_wheel_port));

  request_issued_in_its_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_issue_s0 |-> !plan_issue_busy[seq_wheel_port] && (request_port_s0 == seq_wheel_port));

  update_response_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (request_issue_s0 && (request_op_s0 != CAL_SELECT)) |->
        ##7 (cal_tcs_resp_valid && (cal_tcs_resp.port == $past(
      request_port_s0, 7
  ))));

  response_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) cal_tcs_resp_valid |-> !$isunknown(
      cal_tcs_resp
  ));

  // One final response per request, with a full queue and one in flight per
  // port. Set-aside answers of a select come before its final answer.
  logic final_response;
  int   outstanding   [PORTS];

  assign final_response = cal_tcs_resp_valid && !cal_tcs_resp.aside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) outstanding[port] <= 0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        outstanding[port] <= outstanding[port] + int'(request_accept_s0[port]) -
            int'(final_response && (cal_tcs_resp.port == PORT_W'(port)));
      end
    end
  end

  response_matches_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_tcs_resp_valid |-> (outstanding[cal_tcs_resp.port] >= 1));

  // ===========================================================================
  // Progress of each port
  // ===========================================================================

  // A port with a queued request or a select under way issues a step in
  // every one of its turns.
  turn_never_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_valid[seq_wheel_port] || plan_issue_busy[seq_wheel_port]) |->
        (step_issue_s0 || request_issue_s0));

  // The oldest request of a port is answered within 1 turn of the port for
  // an update, and within 7 + 6a + 3m + w turns for a select with a
  // set-aside answers, m wait moves, those of riding checks included, and w
  // span and block entries walked. Turns are counted from the first turn of
  // the port at or after the cycle in which the request became the oldest,
  // so a request with others ahead of it waits for their bounds too.
  int head_turns  [PORTS];
  int head_moves  [PORTS];
  int head_walks  [PORTS];
  int head_asides [PORTS];

  for (genvar port = 0; port < PORTS; port++) begin : g_progress
    logic turn;
    logic answer;
    logic aside;
    logic move;
    logic walk;
    int   outstanding_after;

    assign turn = (seq_wheel_port == PORT_W'(port));
    assign answer = final_response && (cal_tcs_resp.port == PORT_W'(port));
    assign aside = cal_tcs_resp_valid && cal_tcs_resp.aside && (cal_tcs_resp.port == PORT_W'(port));
    assign move = valid_s3 && (uop_s3.port == PORT_W'(port)) && (move_taken_s3 || check_due_s3);
    assign walk = valid_s3 && (uop_s3.port == PORT_W'(port)) && (uop_s3.kind == UOP_WALK);
    assign outstanding_after = outstanding[port] + int'(request_accept_s0[port]) - int'(answer);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_turns[port]   <= 0;
        head_moves[port]   <= 0;
        head_walks[port]   <= 0;
        head_asides[port]  <= 0;
      end else if (answer || (outstanding_after == 0)) begin
        head_turns[port]   <= 0;
        head_moves[port]   <= 0;
        head_walks[port]   <= 0;
        head_asides[port]  <= 0;
      end else begin
        head_turns[port]   <= head_turns[port] + int'(turn);
        head_moves[port]   <= head_moves[port] + int'(move);
        head_walks[port]   <= head_walks[port] + int'(walk);
        head_asides[port]  <= head_asides[port] + int'(aside);
      end
    end

    // A turn in the cycle of the take counts, and the answer comes in cycle 7
    // after a turn, which is never a turn of the same port.
    accept_within_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_accept_s0[port] |-> (outstanding[port] <= QUEUE_DEPTH));

    update_answered_in_one_turn_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (answer && (cal_tcs_resp.op != CAL_SELECT)) |-> (head_turns[port] <= 1));

    select_answered_within_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (answer && (cal_tcs_resp.op == CAL_SELECT)) |->
          (head_turns[port] <= 7 + 6 * head_asides[port] + 3 * head_moves[port] +
                               head_walks[port]));

    // The next pass of a select after a set-aside is planned in the turn of
    // the set-aside, so no start step comes between them.
    aside_planned_ahead_a :
    assert property (@(posedge clk) disable iff (!rst_n) aside |-> plan_issue_busy[port]);
  end

  // ===========================================================================
  // Membership seen at the responses
  // ===========================================================================

  // The same rules are proved at reduced sizes by the calendar proof harness.
  bit                  raise_queue     [PORTS][     $];
  bit                  spent_queue     [PORTS][     $];
  logic [   PORTS-1:0] spent_head;
  logic                response_linked [PORTS][TCONTS];
  logic [TENANT_W-1:0] response_owner  [PORTS][TCONTS];
  logic                update_response;
  logic                select_response;
  logic [   PORTS-1:0] raise_head;
  logic                response_raise;
  logic                tenant_has_node;

  assign update_response = cal_tcs_resp_valid && (cal_tcs_resp.op != CAL_SELECT);
  assign select_response = cal_tcs_resp_valid && (cal_tcs_resp.op == CAL_SELECT);

  assign response_raise  = raise_head[cal_tcs_resp.port];

  always_comb begin
    tenant_has_node = 1'b0;
    for (int node = 0; node < TCONTS; node++) begin
      tenant_has_node |= response_linked[cal_tcs_resp.port][node] &&
          (response_owner[cal_tcs_resp.port][node] == cal_tcs_resp.tenant);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (raise_queue[port]) raise_queue[port].delete();
      foreach (spent_queue[port]) spent_queue[port].delete();
      raise_head <= '0;
      spent_head <= '0;
      foreach (response_linked[port, node]) response_linked[port][node] <= 1'b0;
    end else begin
      if (final_response && (raise_queue[cal_tcs_resp.port].size() != 0)) begin
        void'(raise_queue[cal_tcs_resp.port].pop_front());
        void'(spent_queue[cal_tcs_resp.port].pop_front());
      end
      for (int port = 0; port < PORTS; port++) begin
        if (request_accept_s0[port]) begin
          raise_queue[port].push_back(tcs_cal_req_may_raise[port]);
          spent_queue[port].push_back(tcs_cal_req[port].spent);
        end
      end
      foreach (raise_head[port]) begin
        raise_head[port] <= (raise_queue[port].size() != 0) && raise_queue[port][0];
        spent_head[port] <= (spent_queue[port].size() != 0) && spent_queue[port][0];
      end
      if (cal_tcs_resp_valid && (cal_tcs_resp.op inside {CAL_INSERT, CAL_REINSERT})) begin
        response_linked[cal_tcs_resp.port][cal_tcs_resp.tcont] <= 1'b1;
        response_owner[cal_tcs_resp.port][cal_tcs_resp.tcont]  <= cal_tcs_resp.tenant;
      end else if (cal_tcs_resp_valid && cal_tcs_resp.found) begin
        response_linked[cal_tcs_resp.port][cal_tcs_resp.tcont] <= 1'b0;
      end
    end
  end

  update_finds_member_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_response |->
        (cal_tcs_resp.found == response_linked[cal_tcs_resp.port][cal_tcs_resp.tcont]));

  remove_from_own_tenant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_response && (cal_tcs_resp.op == CAL_REMOVE) && cal_tcs_resp.found) |->
        (response_owner[cal_tcs_resp.port][cal_tcs_resp.tcont] == cal_tcs_resp.tenant));

  select_takes_member_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (select_response && cal_tcs_resp.found) |->
        (response_linked[cal_tcs_resp.port][cal_tcs_resp.tcont] &&
         (response_owner[cal_tcs_resp.port][cal_tcs_resp.tcont] == cal_tcs_resp.tenant)));

  raising_select_finds_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (select_response && response_raise) |-> (cal_tcs_resp.found == tenant_has_node));

  // Only a select made with the budget spent sets a T-CONT aside
  aside_from_spent_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cal_tcs_resp_valid && cal_tcs_resp.aside) |->
        (select_response && cal_tcs_resp.found && spent_head[cal_tcs_resp.port]));

  // ===========================================================================
  // One client per bank and cycle
  // ===========================================================================

  logic bank_conflict;

  always_comb begin
    int info_clients;
    int prev_clients;
    int next_clients;
    int list_clients;
    bank_conflict = 1'b0;
    for (int bank = 0; bank < PORTS; bank++) begin
      info_clients = 0;
      prev_clients = 0;
      next_clients = 0;
      list_clients = 0;
      for (int client = 0; client < INFO_CLIENTS; client++) begin
        info_clients += int'(info_access[client].enable &&
                             (int'(info_access[client].port) == bank));
      end
      for (int client = 0; client < PREV_CLIENTS; client++) begin
        prev_clients += int'(prev_access[client].enable &&
                             (int'(prev_access[client].port) == bank));
      end
      for (int client = 0; client < NEXT_CLIENTS; client++) begin
        next_clients += int'(next_access[client].enable &&
                             (int'(next_access[client].port) == bank));
      end
      for (int client = 0; client < LIST_CLIENTS; client++) begin
        list_clients += int'(list_access[client].enable &&
                             (int'(list_access[client].port) == bank));
      end
      bank_conflict |= (info_clients > 1) || (prev_clients > 1) || (next_clients > 1) ||
          (list_clients > 1);
    end
  end

  one_client_per_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict);

  // ===========================================================================
  // List integrity against a shadow of list membership
  // ===========================================================================

  function automatic int list_id(logic [TENANT_W-1:0] tenant, cal_sel_e calendar, list_t list);
    int index;
    unique case (list.kind)
      LIST_SPAN:  index = SpanIndex + int'(list.index);
      LIST_BLOCK: index = BlockIndex + int'(list.index);
      LIST_LATE:  index = LateIndex;
      default:    index = int'(list.index);
    endcase
    return (int'(tenant) * CALENDARS + int'(calendar)) * ListsPerCalendar + index;
  endfunction

  int member_of[PORTS][TCONTS];
  int list_size[PORTS][TENANTS * CALENDARS * ListsPerCalendar];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (member_of[port, node]) member_of[port][node] <= Unlinked;
      foreach (list_size[port, list]) list_size[port][list] <= 0;
    end else begin
      if (remove_s3) begin
        member_of[uop_s3.port][uop_s3.node] <= Unlinked;
        list_size[uop_s3.port][list_id(
            info_s3.tenant, info_s3.calendar, info_s3.list
        )] <= list_size[uop_s3.port][list_id(
            info_s3.tenant, info_s3.calendar, info_s3.list
        )] - 1;
      end else if (check_due_s3) begin
        member_of[uop_s3.port][check_node_s3] <= Unlinked;
        list_size[uop_s3.port][list_id(
            check_info_s3.tenant, check_info_s3.calendar, check_info_s3.list
        )] <= list_size[uop_s3.port][list_id(
            check_info_s3.tenant, check_info_s3.calendar, check_info_s3.list
        )] - 1;
      end
      if (valid_s4 && insert_s4) begin
        member_of[port_s4][node_s4] <= list_id(
            target_tenant_s4, target_calendar_s4, target_list_s4
        );
        list_size[port_s4][list_id(
            target_tenant_s4, target_calendar_s4, target_list_s4
        )] <= list_size[port_s4][list_id(
            target_tenant_s4, target_calendar_s4, target_list_s4
        )] + 1;
      end
    end
  end

  logic node_read_s3;
  int   member_s3;
  int   member_s4;

  assign node_read_s3 = valid_s3 && uop_s3.node_valid && (uop_s3.kind != UOP_START);
  assign member_s3    = member_of[uop_s3.port][uop_s3.node];
  assign member_s4    = member_of[port_s4][node_s4];

  // The node entry agrees with the shadow
  node_entry_matches_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    node_read_s3 |-> (info_s3.linked ? (member_s3 == list_id(
      info_s3.tenant, info_s3.calendar, info_s3.list
  )) : (member_s3 == Unlinked)));

  // A node is on at most one list
  insert_of_unlinked_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s4 && insert_s4) |-> (member_s4 == Unlinked));

  // The neighbours of an unlinked node and the list end that a node is
  // linked to are on the same list
  unlink_neighbours_on_list_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    remove_s3 |-> (!prev_s3.valid || (member_of[uop_s3.port][prev_s3.index] == member_s3)) &&
                  (!next_s3.valid || (member_of[uop_s3.port][next_s3.index] == member_s3)));

  list_end_on_target_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s5 && neighbour_s5.valid) |->
        (member_of[port_s5][neighbour_s5.index] ==
         list_id(
      target_tenant_s5, target_calendar_s5, target_list_s5
  )));

  // The head of a list has no predecessor
  head_has_no_prev_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && ((uop_s3.kind == UOP_MOVE) || (uop_s3.kind == UOP_POP))) |->
        (info_s3.linked && !prev_s3.valid &&
         (info_s3.list.kind inside {LIST_BUCKET, LIST_LATE}) &&
         (info_s3.tenant == uop_s3.tenant) &&
         (info_s3.calendar == ((uop_s3.kind == UOP_MOVE) ? CAL_SEL_WAIT : CAL_SEL_READY))));

  links_differ_from_node_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (remove_s3) |-> (!prev_s3.valid || (prev_s3.index != uop_s3.node)) &&
                    (!next_s3.valid || (next_s3.index != uop_s3.node)));

  // A due riding check moves exactly the checked head of the first wait
  // list into the ready calendar, with no answer and no base move
  logic check_entry_listed_s3;

  always_comb begin
    check_entry_listed_s3 = check_info_s3.linked && (check_info_s3.tenant == uop_s3.tenant) &&
        (check_info_s3.calendar == CAL_SEL_WAIT) && (check_info_s3.list == uop_s3.wait_list) &&
        (member_of[uop_s3.port][check_node_s3] ==
         list_id(uop_s3.tenant, CAL_SEL_WAIT, uop_s3.wait_list)) &&
        (!check_next_s3.valid ||
         (member_of[uop_s3.port][check_next_s3.index] ==
          member_of[uop_s3.port][check_node_s3]));
  end

  check_due_moves_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_due_s3 |->
        ((uop_s3.kind == UOP_POP) || (uop_s3.kind == UOP_EMPTY)) && !remove_s3 &&
        !insert_s3 && check_entry_listed_s3 ##1
        valid_s4 && insert_s4 && remove_s4 && !respond_s4 &&
        (node_s4 == $past(check_node_s3)) && (target_tenant_s4 == $past(uop_s3.tenant)) &&
        (target_calendar_s4 == CAL_SEL_READY) && !pipe_state_update_s4.rebase);

  // No checking step stands back: it answers or moves its entry
  check_step_completes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && uop_s3.wait_check) |=> (respond_s4 || (insert_s4 && remove_s4)));

  move_targets_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_MOVE)) |-> (target_calendar_s3 == CAL_SEL_READY));

  // ===========================================================================
  // Late list and base moves
  // ===========================================================================

  // Only the previous step of the same port writes these registers, at the
  // end of its cycle 4, so at stage 3 they are still those the step was
  // planned from.
  cal_state_t step_state_s3;
  logic       head_step_s3;
  logic       base_bucket_first_s3;

  assign step_state_s3 = tenant_state[uop_s3.port][uop_s3.tenant][uop_s3.calendar];
  assign head_step_s3 = valid_s3 && ((uop_s3.kind == UOP_MOVE) || (uop_s3.kind == UOP_POP));

  // The moved base lands on the first occupied bucket counting up from the
  // old base
  always_comb begin
    logic [BASE_W-1:0] offset;
    offset = uop_s3.base - step_state_s3.base;
    base_bucket_first_s3 = (offset != '0) && (offset < BASE_W'(BUCKETS)) &&
        step_state_s3.map[uop_s3.base[BUCKET_IDX_W-1:0]];
    for (int step = 0; step < BUCKETS; step++) begin
      if (BASE_W'(step) < offset) begin
        base_bucket_first_s3 &=
            !step_state_s3.map[BUCKET_IDX_W'(step_state_s3.base[BUCKET_IDX_W-1:0] + step)];
      end
    end
  end

  // A move or pop takes the late head while the late list is occupied, and
  // then moves no base of its own calendar. A wait move into an empty ready
  // calendar still sets the ready base.
  late_head_taken_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_step_s3 |-> ((info_s3.list.kind == LIST_LATE) == step_state_s3.late) &&
                     !(step_state_s3.late && uop_s3.from_map));

  late_head_keeps_base_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_step_s3 && step_state_s3.late) |=>
        !pipe_state_update_s4.rebase &&
        !(pipe_state_update_s4.base_write &&
          (pipe_state_update_s4.target_calendar == $past(uop_s3.calendar))));

  // Looking up the first entry moves the base whether or not the entry is
  // then moved, so a wait move that finds its entry not due writes it too.
  base_move_to_first_bucket_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_step_s3 && uop_s3.from_map) |-> base_bucket_first_s3);

  base_move_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_step_s3 && uop_s3.from_map && !check_due_s3) |=>
        pipe_state_update_s4.valid && pipe_state_update_s4.rebase &&
        (pipe_state_update_s4.rebase_calendar == $past(uop_s3.calendar)) &&
        (pipe_state_update_s4.rebase_base == $past(uop_s3.base)));

  base_bucket_empty_before_move_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_step_s3 |-> (uop_s3.from_map == (!step_state_s3.late &&
        !step_state_s3.map[step_state_s3.base[BUCKET_IDX_W-1:0]])));

  normalize_with_late_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_NORMALIZE)) |-> !step_state_s3.late);

  // A filing without late into a calendar that keeps its base goes to the
  // late list exactly when the key is behind that base.
  cal_state_t        target_state_s4;
  logic              target_empty_s4;
  tag_t              filed_key_s4;
  logic [BASE_W-1:0] filed_distance_s4;

  assign target_state_s4 = tenant_state[port_s4][target_tenant_s4][target_calendar_s4];
  assign target_empty_s4 = (target_state_s4.map == '0) && (target_state_s4.spans == '0) &&
      (target_state_s4.blocks == '0) && !target_state_s4.late;
  assign filed_key_s4 = filed_key(target_calendar_s4, info_s4.key_start, info_s4.key_finish);
  assign filed_distance_s4 = filed_key_s4[TAG_W-1:BUCKET_SHIFT] - target_state_s4.base;

  late_filed_behind_base_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s4 && insert_s4 && !prepend_s4 && !base_write_s4) |->
        ((target_list_s4.kind == LIST_LATE) == filed_distance_s4[BASE_W-1]));

  // Past the late test, the key goes to its bucket in the base's span, its
  // span list in the base's block, and its block list otherwise.
  list_t filed_list_s4;

  always_comb begin
    if (filed_distance_s4[BASE_W-1]) begin
      filed_list_s4 = LATE_LIST;
    end else if (filed_key_s4[TAG_W-1:SPAN_SHIFT] == target_state_s4.base[BASE_W-1:SPAN_LSB]) begin
      filed_list_s4 = '{kind: LIST_BUCKET,
                        index: LIST_IDX_W'(filed_key_s4[BUCKET_SHIFT+:BUCKET_IDX_W])};
    end else if (filed_key_s4[TAG_W-1:BLOCK_SHIFT] == target_state_s4.base[BASE_W-1:BLOCK_LSB])
    begin
      filed_list_s4 = '{kind: LIST_SPAN, index: LIST_IDX_W'(filed_key_s4[SPAN_SHIFT+:SPAN_IDX_W])};
    end else begin
      filed_list_s4 = '{kind: LIST_BLOCK,
                        index: LIST_IDX_W'(filed_key_s4[BLOCK_SHIFT+:BLOCK_IDX_W])};
    end
  end

  filed_by_position_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s4 && insert_s4 && !prepend_s4 && !base_write_s4) |-> (target_list_s4 == filed_list_s4));

  // An insert with late finds its node unlinked and puts it at the head of
  // the ready late list, setting the base only of an empty calendar. The
  // list word is written in cycle 6 by client 3.
  close_filed_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_INSERT) && uop_s3.late) |->
        !info_s3.linked && (target_calendar_s3 == CAL_SEL_READY) ##1
        (valid_s4 && insert_s4 && prepend_s4 && (target_list_s4.kind == LIST_LATE) &&
         (target_calendar_s4 == CAL_SEL_READY) && (base_write_s4 == target_empty_s4)) ##2
        (list_access[3].enable && list_access[3].write &&
         (list_access[3].data.head == $past(uop_s3.node, 3))));

  // A reinsert of a node in a late list into the same calendar of the same
  // tenant writes no link, list word or register. The banks of a port belong
  // to its step from cycle 1 to cycle 8, so any write to them in cycles 3 to
  // 6 would be this step's.
  logic     [PORTS-1:0] link_write;
  cal_sel_e             insert_calendar_s3;
  logic                 late_reinsert_s3;

  always_comb begin
    link_write = '0;
    for (int client = 0; client < PREV_CLIENTS; client++) begin
      link_write[prev_access[client].port] |= prev_access[client].enable &&
          prev_access[client].write;
    end
    for (int client = 0; client < NEXT_CLIENTS; client++) begin
      link_write[next_access[client].port] |= next_access[client].enable &&
          next_access[client].write;
    end
    for (int client = 0; client < LIST_CLIENTS; client++) begin
      link_write[list_access[client].port] |= list_access[client].enable &&
          list_access[client].write;
    end
  end

  assign insert_calendar_s3 = (uop_s3.late || tag_le(uop_s3.key_start, uop_s3.vtime)) ?
      CAL_SEL_READY : CAL_SEL_WAIT;
  assign late_reinsert_s3 = valid_s3 && (uop_s3.kind == UOP_INSERT) && info_s3.linked &&
      (info_s3.list.kind == LIST_LATE) && (info_s3.tenant == uop_s3.tenant) &&
      (info_s3.calendar == insert_calendar_s3);

  for (genvar port = 0; port < PORTS; port++) begin : g_late_reinsert
    late_reinsert_in_place_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (late_reinsert_s3 && (uop_s3.port == PORT_W'(port))) |->
          !remove_s3 && !link_write[port] ##1
          (!link_write[port] && !(pipe_state_update_s4.valid &&
            (pipe_state_update_s4.port == PORT_W'(port)) &&
            (pipe_state_update_s4.clear || pipe_state_update_s4.set ||
             pipe_state_update_s4.base_write || pipe_state_update_s4.rebase))) ##1
          !link_write[port] ##1 !link_write[port]);
  end

  filed_list_one_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s4 && insert_s4) |->
        ((target_list_s4.kind != LIST_LATE) || (target_list_s4.index == '0)) &&
        ((target_list_s4.kind != LIST_SPAN) || (int'(target_list_s4.index) < SPANS)) &&
        ((target_list_s4.kind != LIST_BLOCK) || (int'(target_list_s4.index) < BLOCKS)));

  // ===========================================================================
  // Base moves into a new span or block, and their walks
  // ===========================================================================

  // A walk runs from its NORMALIZE to the WALK of the entry without a next
  // link, all in one calendar of the select's tenant.
  logic     [   PORTS-1:0] walk_open;
  logic     [TENANT_W-1:0] walk_tenant  [PORTS];
  cal_sel_e                walk_calendar[PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open <= '0;
    end else if (valid_s3 && (uop_s3.kind == UOP_NORMALIZE)) begin
      walk_open[uop_s3.port] <= 1'b1;
    end else if (valid_s3 && (uop_s3.kind == UOP_WALK) && !next_s3.valid) begin
      walk_open[uop_s3.port] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && (uop_s3.kind == UOP_NORMALIZE)) begin
      walk_tenant[uop_s3.port]   <= uop_s3.tenant;
      walk_calendar[uop_s3.port] <= uop_s3.calendar;
    end
  end

  // The base and walked list that a NORMALIZE must choose: the first
  // occupied span above the base span, else the first occupied block list
  // from the block after the base block, with the base block's own index last
  logic [     BASE_W-1:0] norm_base_s3;
  list_t                  norm_list_s3;

  always_comb begin
    logic [ SPAN_IDX_W-1:0] span;
    logic [BLOCK_NUM_W-1:0] block;
    logic                   found;
    span         = step_state_s3.base[SPAN_LSB+:SPAN_IDX_W];
    block        = step_state_s3.base[BLOCK_LSB+:BLOCK_NUM_W];
    found        = 1'b0;
    norm_base_s3 = '0;
    norm_list_s3 = LATE_LIST;
    for (int step = 1; step < SPANS; step++) begin
      logic [SPAN_IDX_W-1:0] ahead;
      ahead = span + SPAN_IDX_W'(step);
      if (!found && (int'(span) + step < SPANS) && step_state_s3.spans[ahead]) begin
        found        = 1'b1;
        norm_base_s3 = {block, ahead, BUCKET_IDX_W'(0)};
        norm_list_s3 = '{kind: LIST_SPAN, index: LIST_IDX_W'(ahead)};
      end
    end
    for (int step = 1; step <= BLOCKS; step++) begin
      logic [BLOCK_NUM_W-1:0] ahead;
      ahead = block + BLOCK_NUM_W'(step);
      if (!found && step_state_s3.blocks[ahead[BLOCK_IDX_W-1:0]]) begin
        found        = 1'b1;
        norm_base_s3 = {ahead, SPAN_IDX_W'(0), BUCKET_IDX_W'(0)};
        norm_list_s3 = '{kind: LIST_BLOCK, index: LIST_IDX_W'(ahead[BLOCK_IDX_W-1:0])};
      end
    end
  end

  normalize_with_buckets_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_NORMALIZE)) |->
        !step_state_s3.late && (step_state_s3.map == '0) &&
        ((step_state_s3.spans != '0) || (step_state_s3.blocks != '0)));

  normalize_to_first_list_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_NORMALIZE)) |->
        (uop_s3.base == norm_base_s3) && info_s3.linked && !prev_s3.valid &&
        (info_s3.tenant == uop_s3.tenant) && (info_s3.calendar == uop_s3.calendar) &&
        (info_s3.list == norm_list_s3));

  // The entry of a WALK lies on the list of the base's span or block, which
  // the NORMALIZE wrote, and leaves it for a finer list.
  logic walk_list_of_base_s3;

  assign walk_list_of_base_s3 =
      ((info_s3.list.kind == LIST_SPAN) &&
       (info_s3.list.index == LIST_IDX_W'(step_state_s3.base[SPAN_LSB+:SPAN_IDX_W])) &&
       (step_state_s3.base[BUCKET_IDX_W-1:0] == '0)) ||
      ((info_s3.list.kind == LIST_BLOCK) &&
       (info_s3.list.index == LIST_IDX_W'(step_state_s3.base[BLOCK_LSB+:BLOCK_IDX_W])) &&
       (step_state_s3.base[BLOCK_LSB-1:0] == '0));

  walk_only_after_normalize_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_WALK)) |->
        walk_open[uop_s3.port] && (walk_tenant[uop_s3.port] == uop_s3.tenant) &&
        (walk_calendar[uop_s3.port] == uop_s3.calendar) && info_s3.linked &&
        (info_s3.tenant == uop_s3.tenant) && (info_s3.calendar == uop_s3.calendar) &&
        walk_list_of_base_s3);

  walk_leaves_list_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s3 && (uop_s3.kind == UOP_WALK)) |->
        remove_s3 && insert_s3 && (target_calendar_s3 == uop_s3.calendar) &&
        ((info_s3.list.kind == LIST_BLOCK) ?
            (target_list_s3.kind inside {LIST_BUCKET, LIST_SPAN}) :
            (target_list_s3.kind == LIST_BUCKET)));

  // No bucket below the base bucket and no span list at or below the base
  // span is occupied, except the walked span list while its walk runs.
  // Checked on both calendars of the tenant of every step.
  logic maps_behind_clear_s3;

  always_comb begin
    cal_state_t state;
    logic       walking;
    maps_behind_clear_s3 = 1'b1;
    for (int calendar = 0; calendar < CALENDARS; calendar++) begin
      state   = tenant_state[uop_s3.port][uop_s3.tenant][calendar];
      walking = walk_open[uop_s3.port] && (walk_tenant[uop_s3.port] == uop_s3.tenant) &&
          (walk_calendar[uop_s3.port] == cal_sel_e'(calendar));
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (bucket < int'(state.base[BUCKET_IDX_W-1:0])) begin
          maps_behind_clear_s3 &= !state.map[bucket];
        end
      end
      for (int span = 0; span < SPANS; span++) begin
        if (span < int'(state.base[SPAN_LSB+:SPAN_IDX_W])) begin
          maps_behind_clear_s3 &= !state.spans[span];
        end else if ((span == int'(state.base[SPAN_LSB+:SPAN_IDX_W])) && !walking) begin
          maps_behind_clear_s3 &= !state.spans[span];
        end
      end
    end
  end

  maps_clear_behind_base_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> maps_behind_clear_s3);

  // ===========================================================================
  // Occupancy map bit set exactly when its list is not empty
  // ===========================================================================

  logic                    updated_s5;
  logic     [  PORT_W-1:0] updated_port_s5;
  logic     [TENANT_W-1:0] updated_tenant_s5  [2];
  cal_sel_e                updated_calendar_s5[2];
  logic                    map_consistent_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updated_s5 <= 1'b0;
    end else begin
      updated_s5 <= pipe_state_update_s4.valid;
    end
  end

  always_ff @(posedge clk) begin
    updated_port_s5        <= pipe_state_update_s4.port;
    updated_tenant_s5[0]   <= pipe_state_update_s4.clear_tenant;
    updated_calendar_s5[0] <= pipe_state_update_s4.clear_calendar;
    updated_tenant_s5[1]   <= pipe_state_update_s4.target_tenant;
    updated_calendar_s5[1] <= pipe_state_update_s4.target_calendar;
  end

  always_comb begin
    tenant_state_t               state;
    logic          [BUCKETS-1:0] map;
    logic          [  SPANS-1:0] spans;
    logic          [ BLOCKS-1:0] blocks;
    int                          first;
    map_consistent_s5 = 1'b1;
    for (int side = 0; side < 2; side++) begin
      state = tenant_state[updated_port_s5][updated_tenant_s5[side]];
      map = state[updated_calendar_s5[side]].map;
      spans = state[updated_calendar_s5[side]].spans;
      blocks = state[updated_calendar_s5[side]].blocks;
      first = (int'(updated_tenant_s5[side]) * CALENDARS + int'(updated_calendar_s5[side])) *
          ListsPerCalendar;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        map_consistent_s5 &= map[bucket] == (list_size[updated_port_s5][first+bucket] != 0);
      end
      for (int span = 0; span < SPANS; span++) begin
        map_consistent_s5 &= spans[span] ==
            (list_size[updated_port_s5][first+SpanIndex+span] != 0);
      end
      for (int block = 0; block < BLOCKS; block++) begin
        map_consistent_s5 &= blocks[block] ==
            (list_size[updated_port_s5][first+BlockIndex+block] != 0);
      end
      map_consistent_s5 &= state[updated_calendar_s5[side]].late ==
          (list_size[updated_port_s5][first+LateIndex] != 0);
    end
  end

  map_bit_iff_list_occupied_a :
  assert property (@(posedge clk) disable iff (!rst_n) updated_s5 |-> map_consistent_s5);

  // ===========================================================================
  // Unlink from another calendar
  // ===========================================================================

  // An insert of a node linked under another tenant or calendar clears the
  // old list's bit there and leaves that calendar's base alone.
  logic              foreign_clear_s4;
  logic              foreign_clear_s5;
  logic [BASE_W-1:0] foreign_base_s5;

  assign foreign_clear_s4 = pipe_state_update_s4.valid && pipe_state_update_s4.clear &&
      !((pipe_state_update_s4.clear_tenant == pipe_state_update_s4.target_tenant) &&
        ((pipe_state_update_s4.clear_calendar == pipe_state_update_s4.target_calendar) ||
         (pipe_state_update_s4.rebase &&
          (pipe_state_update_s4.clear_calendar == pipe_state_update_s4.rebase_calendar))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreign_clear_s5 <= 1'b0;
    end else begin
      foreign_clear_s5 <= foreign_clear_s4;
    end
  end

  always_ff @(posedge clk) begin
    foreign_base_s5 <= tenant_state[pipe_state_update_s4.port][pipe_state_update_s4.clear_tenant]
                                   [pipe_state_update_s4.clear_calendar].base;
  end

  foreign_unlink_keeps_base_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    foreign_clear_s5 |->
        (tenant_state[updated_port_s5][updated_tenant_s5[0]][updated_calendar_s5[0]].base ==
         foreign_base_s5));

  // Unused
  logic unused_fields;
  assign unused_fields = ^{tcs_cal_req, plan_issue_uop_s0, uop_s3, info_s3, pipe_state_update_s4,
                          info_access, prev_access, next_access, list_access};

endmodule

bind ccd_calendar ccd_calendar_sva u_ccd_calendar_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_wheel_port       (seq_wheel_port),
    .cal_seq_init_done    (cal_seq_init_done),
    .tcs_cal_req_valid    (tcs_cal_req_valid),
    .tcs_cal_req          (tcs_cal_req),
    .tcs_cal_req_may_raise(tcs_cal_req_may_raise),
    .cal_tcs_req_ready    (cal_tcs_req_ready),
    .cal_tcs_resp_valid   (cal_tcs_resp_valid),
    .cal_tcs_resp         (cal_tcs_resp),
    .request_accept_s0    (tcs_cal_req_valid & cal_tcs_req_ready),
    .queue_valid          (issue_plan_held_valid),
    .step_issue_s0        (step_issue_s0),
    .request_issue_s0     (request_issue_s0),
    .request_op_s0        (request_s0.request.op),
    .request_port_s0      (request_s0.request.port),
    .plan_issue_busy      (plan_issue_busy),
    .plan_issue_valid_s0  (plan_issue_valid_s0),
    .plan_issue_uop_s0    (plan_issue_uop_s0),
    .valid_s3             (valid_s3),
    .uop_s3               (uop_s3),
    .move_taken_s3        (move_taken_s3),
    .check_due_s3         (check_due_s3),
    .check_node_s3        (check_node_s3),
    .check_info_s3        (check_info_s3),
    .check_next_s3        (check_next_s3),
    .info_s3              (stage_s3.info),
    .prev_s3              (stage_s3.prev),
    .next_s3              (stage_s3.next),
    .target_calendar_s3   (stage_s3.target_calendar),
    .remove_s3            (remove_s3),
    .insert_s3            (insert_s3),
    .target_list_s3       (target_list_s3),
    .valid_s4             (valid_s4),
    .insert_s4            (stage_s4.insert),
    .remove_s4            (stage_s4.remove),
    .respond_s4           (stage_s4.respond),
    .prepend_s4           (stage_s4.prepend),
    .port_s4              (stage_s4.port),
    .node_s4              (stage_s4.node),
    .target_tenant_s4     (stage_s4.target_tenant),
    .target_calendar_s4   (stage_s4.target_calendar),
    .target_list_s4       (stage_s4.target_list),
    .base_write_s4        (stage_s4.base_write),
    .info_s4              (stage_s4.info),
    .pipe_state_update_s4 (pipe_state_update_s4),
    .tenant_state         (u_state.tenant_state),
    .info_access          (info_access),
    .prev_access          (prev_access),
    .next_access          (next_access),
    .list_access          (list_access),
    .valid_s5             (u_link.valid_s5),
    .neighbour_s5         (u_link.neighbour_s5),
    .port_s5              (u_link.stage_s5.link.port),
    .target_tenant_s5     (u_link.stage_s5.target_tenant),
    .target_calendar_s5   (u_link.stage_s5.target_calendar),
    .target_list_s5       (u_link.stage_s5.target_list)
);
