// =============================================================================
// ccd_calendar_formal.sv
// Proof harness of the calendar lists at reduced sizes
// =============================================================================

module ccd_calendar_formal
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
#(
    parameter int REACH        = 0,
    parameter int REQUEST_PORT = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [PORTS-1:0] tcs_cal_req_valid,
    input cal_req_t [PORTS-1:0] tcs_cal_req,
    input logic     [PORTS-1:0] tcs_cal_req_may_raise,
    input logic     [PORTS-1:0][TCONTS-1:0] pck_cal_tcont_has
);

  logic      [PORT_W-1:0]              seq_wheel_port;
  logic                                cal_seq_init_done;
  logic      [ PORTS-1:0]              cal_tcs_req_ready;
  logic                                cal_tcs_resp_valid;
  cal_resp_t                           cal_tcs_resp;
  logic      [ PORTS-1:0][TENANTS-1:0] cal_tcs_occupied;

  ccd_calendar u_dut (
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
      .cal_tcs_occupied     (cal_tcs_occupied),
      .pck_cal_tcont_has    (pck_cal_tcont_has)
  );

  // ===========================================================================
  // Reset and port wheel
  // ===========================================================================

  logic started;

  ccd_formal_wheel u_wheel (
      .clk           (clk),
      .rst_n         (rst_n),
      .started       (started),
      .seq_wheel_port(seq_wheel_port)
  );

  // Requests on one port only, the others stay idle. The sweep ends in the
  // issue cycle of port 4, so that port gets the most operations within a
  // given depth.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      if (port != REQUEST_PORT) begin
        assume (!tcs_cal_req_valid[port]);
      end
    end
    assume (tcs_cal_req[REQUEST_PORT].port == PORT_W'(REQUEST_PORT));
  end

  // ===========================================================================
  // Membership shadow
  // ===========================================================================

  // Final responses of one port come back in request order, so the raise
  // flag of each accepted select is queued beside it. The allocation flags
  // are free inputs, so a select made with the budget spent may set aside
  // any entry it pops.
  localparam int unsigned Outstanding = QUEUE_DEPTH + 1;
  localparam int unsigned CountWidth = $clog2(Outstanding + 1);

  logic                                 request_accept;
  logic                                 update_response;
  logic                                 select_response;
  logic                                 final_response;
  logic [  PORT_W-1:0]                  response_port;
  logic [ TCONT_W-1:0]                  response_node;
  logic [   PORTS-1:0][ CountWidth-1:0] raise_count;
  logic [   PORTS-1:0][Outstanding-1:0] raise_queue;
  logic [  TCONTS-1:0]                  linked;
  logic [TENANT_W-1:0]                  owner           [TCONTS];
  logic                                 tenant_linked;

  assign request_accept  = tcs_cal_req_valid[REQUEST_PORT] && cal_tcs_req_ready[REQUEST_PORT];
  assign update_response = cal_tcs_resp_valid && (cal_tcs_resp.op != CAL_SELECT);
  assign select_response = cal_tcs_resp_valid && (cal_tcs_resp.op == CAL_SELECT);
  assign final_response  = cal_tcs_resp_valid && !cal_tcs_resp.aside;
  assign response_port   = cal_tcs_resp.port;
  assign response_node   = cal_tcs_resp.tcont;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic accept;
    logic respond;

    assign accept  = tcs_cal_req_valid[port] && cal_tcs_req_ready[port];
    assign respond = final_response && (response_port == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        raise_count[port] <= '0;
      end else if (accept != respond) begin
        raise_count[port] <= accept ? raise_count[port] + 1'b1 : raise_count[port] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (respond) begin
        raise_queue[port] <= raise_queue[port] >> 1;
      end
      if (accept) begin
        raise_queue[port][raise_count[port]-CountWidth'(respond)] <= tcs_cal_req_may_raise[port];
      end
    end
  end

  always_comb begin
    tenant_linked = 1'b0;
    for (int node = 0; node < TCONTS; node++) begin
      tenant_linked |= linked[node] && (owner[node] == cal_tcs_resp.tenant);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked <= '0;
    end else if (cal_tcs_resp_valid) begin
      if ((cal_tcs_resp.op == CAL_INSERT) || (cal_tcs_resp.op == CAL_REINSERT)) begin
        linked[response_node] <= 1'b1;
      end else if (cal_tcs_resp.found) begin
        linked[response_node] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cal_tcs_resp_valid &&
        ((cal_tcs_resp.op == CAL_INSERT) || (cal_tcs_resp.op == CAL_REINSERT))) begin
      owner[response_node] <= cal_tcs_resp.tenant;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n && started && (REACH == 0)) begin
      // At most a full queue and one request in flight per port
      for (int port = 0; port < PORTS; port++) begin
        assert (raise_count[port] <= CountWidth'(Outstanding));
      end

      // An insert or remove finds the node exactly when it is in a list, and
      // a removed node was in a list of its own tenant
      if (update_response) begin
        assert (cal_tcs_resp.found == linked[response_node]);
      end
      if (update_response && (cal_tcs_resp.op == CAL_REMOVE) && cal_tcs_resp.found) begin
        assert (owner[response_node] == cal_tcs_resp.tenant);
      end

      // A selected node is in a list of the tenant, so it was neither lost
      // nor left behind in a second list
      if (select_response && cal_tcs_resp.found) begin
        assert (linked[response_node] && (owner[response_node] == cal_tcs_resp.tenant));
      end

      // A select that may raise the virtual time finds a node whenever the
      // tenant has one
      if (select_response && raise_queue[response_port][0]) begin
        assert (cal_tcs_resp.found == tenant_linked);
      end

      // A set-aside answer names a node, and the select goes on in the
      // next turn without a start step
      if (cal_tcs_resp_valid && cal_tcs_resp.aside) begin
        assert (select_response && cal_tcs_resp.found &&
                u_dut.plan_issue_busy[response_port]);
      end
    end
  end

  // ===========================================================================
  // List shadow inside the pipeline
  // ===========================================================================

  // Membership follows the unlink at stage 3 and the link at stage 4. Every
  // node, neighbour and list end that the pipeline reads must agree with it,
  // which finds a broken link at its first use rather than at a response.
  localparam int unsigned ListIdWidth = TENANT_W + 1 + $bits(list_t);

  typedef logic [ListIdWidth-1:0] list_id_t;

  function automatic list_id_t list_id(logic [TENANT_W-1:0] tenant, logic calendar, list_t list);
    return {tenant, calendar, list};
  endfunction

  logic     [ TCONTS-1:0] member;
  list_id_t               member_list        [TCONTS];

  logic                   valid_s3;
  logic     [ PORT_W-1:0] port_s3;
  logic     [TCONT_W-1:0] node_s3;
  logic                   node_read_s3;
  logic                   remove_s3;
  logic                   info_linked_s3;
  list_id_t               info_list_s3;
  logic                   prev_valid_s3;
  logic     [TCONT_W-1:0] prev_index_s3;
  logic                   next_valid_s3;
  logic     [TCONT_W-1:0] next_index_s3;
  logic                   head_step_s3;
  logic                   insert_s4;
  logic     [ PORT_W-1:0] port_s4;
  logic     [TCONT_W-1:0] node_s4;
  list_id_t               target_list_s4;
  logic                   neighbour_valid_s5;
  logic     [ PORT_W-1:0] port_s5;
  logic     [TCONT_W-1:0] neighbour_s5;
  list_id_t               target_list_s5;

  assign valid_s3 = u_dut.valid_s3;
  assign port_s3 = u_dut.uop_s3.port;
  assign node_s3 = u_dut.uop_s3.node;
  assign node_read_s3 = valid_s3 && u_dut.uop_s3.node_valid && (u_dut.uop_s3.kind != UOP_START);
  assign remove_s3 = u_dut.remove_s3;
  assign info_linked_s3 = u_dut.stage_s3.info.linked;
  assign info_list_s3 = list_id(
      u_dut.stage_s3.info.tenant, u_dut.stage_s3.info.calendar, u_dut.stage_s3.info.list
  );
  assign prev_valid_s3 = u_dut.stage_s3.prev.valid;
  assign prev_index_s3 = u_dut.stage_s3.prev.index;
  assign next_valid_s3 = u_dut.stage_s3.next.valid;
  assign next_index_s3 = u_dut.stage_s3.next.index;

  // An insert of a node in a late list whose target is that calendar
  cal_sel_e insert_calendar_s3;
  logic     late_reinsert_s3;

  assign insert_calendar_s3 = (u_dut.uop_s3.late || tag_le(u_dut.uop_s3.key_start,
                                                           u_dut.uop_s3.vtime)) ?
      CAL_SEL_READY : CAL_SEL_WAIT;
  assign late_reinsert_s3 = valid_s3 && (u_dut.uop_s3.kind == UOP_INSERT) && info_linked_s3 &&
      (u_dut.stage_s3.info.list.kind == LIST_LATE) &&
      (u_dut.stage_s3.info.tenant == u_dut.uop_s3.tenant) &&
      (u_dut.stage_s3.info.calendar == insert_calendar_s3);

  // Pops and wait moves take the first node of a list
  assign head_step_s3 = valid_s3 && ((u_dut.uop_s3.kind == UOP_MOVE) || (u_dut.uop_s3.kind == UOP_POP));

  assign insert_s4 = u_dut.valid_s4 && u_dut.stage_s4.insert;
  assign port_s4 = u_dut.stage_s4.port;
  assign node_s4 = u_dut.stage_s4.node;
  assign target_list_s4 = list_id(
      u_dut.stage_s4.target_tenant, u_dut.stage_s4.target_calendar, u_dut.stage_s4.target_list
  );

  assign neighbour_valid_s5 = u_dut.u_link.valid_s5 && u_dut.u_link.neighbour_s5.valid;
  assign port_s5 = u_dut.u_link.stage_s5.link.port;
  assign neighbour_s5 = u_dut.u_link.neighbour_s5.index;
  assign target_list_s5 = list_id(
      u_dut.u_link.stage_s5.target_tenant,
      u_dut.u_link.stage_s5.target_calendar,
      u_dut.u_link.stage_s5.target_list
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member <= '0;
    end else begin
      if (remove_s3) begin
        member[node_s3] <= 1'b0;
      end
      if (u_dut.check_due_s3) begin
        member[u_dut.check_node_s3] <= 1'b0;
      end
      if (insert_s4) begin
        member[node_s4] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_s4) begin
      member_list[node_s4] <= target_list_s4;
    end
  end

  // Only the close sets late, on an insert of a node that is in no list.
  // The previous step of the port has left stage 4 by the issue cycle, so
  // the pipeline shadow is current there.
  always_comb begin
    assume (!tcs_cal_req[REQUEST_PORT].late || (tcs_cal_req[REQUEST_PORT].op == CAL_INSERT));
    if (u_dut.request_issue_s0 && u_dut.request_s0.request.late) begin
      assume (!member[u_dut.request_s0.request.tcont]);
    end
  end

  always_comb begin
    if (rst_n && started && (REACH == 0)) begin
      // The idle ports stay idle, so one shadow of the request port is enough
      if (cal_tcs_resp_valid) begin
        assert (response_port == PORT_W'(REQUEST_PORT));
      end
      if (valid_s3) begin
        assert (port_s3 == PORT_W'(REQUEST_PORT));
      end
      if (insert_s4) begin
        assert (port_s4 == PORT_W'(REQUEST_PORT));
      end
      if (neighbour_valid_s5) begin
        assert (port_s5 == PORT_W'(REQUEST_PORT));
      end

      // The node entry read at stage 1 matches the shadow
      if (node_read_s3) begin
        assert (info_linked_s3 == member[node_s3]);
      end
      if (node_read_s3 && info_linked_s3) begin
        assert (info_list_s3 == member_list[node_s3]);
      end

      // Only a listed node is unlinked, and its neighbours are on its list
      if (remove_s3) begin
        assert (member[node_s3]);
      end
      if (remove_s3 && prev_valid_s3) begin
        assert (member[prev_index_s3] && (prev_index_s3 != node_s3) &&
                (member_list[prev_index_s3] == member_list[node_s3]));
      end
      if (remove_s3 && next_valid_s3) begin
        assert (member[next_index_s3] && (next_index_s3 != node_s3) &&
                (member_list[next_index_s3] == member_list[node_s3]));
      end
      if (head_step_s3) begin
        assert (!prev_valid_s3);
      end

      // A due riding check moves its listed entry, whose next entry is on
      // the same list, and answers nothing
      if (u_dut.check_due_s3) begin
        assert (member[u_dut.check_node_s3] && u_dut.check_info_s3.linked &&
                (member_list[u_dut.check_node_s3] == list_id(
            u_dut.uop_s3.tenant, CAL_SEL_WAIT, u_dut.uop_s3.wait_list
        )) && !remove_s3 && !u_dut.insert_s3);
      end
      if (u_dut.check_due_s3 && u_dut.check_next_s3.valid) begin
        assert (member[u_dut.check_next_s3.index] &&
                (u_dut.check_next_s3.index != u_dut.check_node_s3) &&
                (member_list[u_dut.check_next_s3.index] == member_list[u_dut.check_node_s3]));
      end
      if (valid_s3 && u_dut.uop_s3.wait_check) begin
        assert (u_dut.check_due_s3 ? (u_dut.check_move_s3.insert && !u_dut.check_move_s3.respond) :
                                     u_dut.stage_s4_next.respond);
      end

      // A node is linked only once, and the end it is linked to is on the
      // target list
      if (insert_s4) begin
        assert (!member[node_s4]);
      end
      if (neighbour_valid_s5) begin
        assert (member[neighbour_s5] && (member_list[neighbour_s5] == target_list_s5));
      end

      // A late insert goes to the ready late list of its tenant, and a
      // reinsert into the late list that holds its node leaves it there
      if (insert_s4 && u_dut.stage_s4.prepend) begin
        assert (target_list_s4 == list_id(u_dut.stage_s4.target_tenant, CAL_SEL_READY,
                                          LATE_LIST));
      end
      if (late_reinsert_s3) begin
        assert (!remove_s3 && !u_dut.insert_s3);
      end
    end
  end

  // ===========================================================================
  // Progress of the request port
  // ===========================================================================

  // Turns of the request port since its oldest request became the oldest,
  // with the wait moves and walk steps made meanwhile
  localparam int unsigned TurnWidth = 6;

  logic                 port_turn;
  logic                 port_answer;
  logic [TurnWidth-1:0] head_turns;
  logic [TurnWidth-1:0] head_moves;
  logic [TurnWidth-1:0] head_walks;
  logic [TurnWidth-1:0] head_asides;
  logic                 port_aside;
  logic                 head_open;

  assign port_turn = (seq_wheel_port == PORT_W'(REQUEST_PORT));
  assign port_answer = final_response && (response_port == PORT_W'(REQUEST_PORT));
  assign port_aside = cal_tcs_resp_valid && cal_tcs_resp.aside &&
      (response_port == PORT_W'(REQUEST_PORT));
  assign head_open = (raise_count[REQUEST_PORT] + CountWidth'(request_accept) -
      CountWidth'(port_answer)) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_turns   <= '0;
      head_moves   <= '0;
      head_walks   <= '0;
      head_asides  <= '0;
    end else if (port_answer || !head_open) begin
      head_turns   <= '0;
      head_moves   <= '0;
      head_walks   <= '0;
      head_asides  <= '0;
    end else begin
      head_asides  <= head_asides + TurnWidth'(port_aside);
      head_turns   <= head_turns + TurnWidth'(port_turn);
      head_moves   <= head_moves + TurnWidth'(valid_s3 &&
                                              (u_dut.move_taken_s3 || u_dut.check_due_s3));
      head_walks   <= head_walks + TurnWidth'(valid_s3 && (u_dut.uop_s3.kind == UOP_WALK));
    end
  end

  always_comb begin
    if (rst_n && started && (REACH == 0)) begin
      // Every turn of a port with queued work issues a step
      if (port_turn && (u_dut.issue_plan_held_valid[REQUEST_PORT] ||
                        u_dut.plan_issue_busy[REQUEST_PORT])) begin
        assert (u_dut.step_issue_s0 || u_dut.request_issue_s0);
      end

      // An update is answered within one turn and a select within
      // 7 + 6a + 3m + w turns of its port
      if (port_answer && (cal_tcs_resp.op != CAL_SELECT)) begin
        assert (head_turns <= 1);
      end
      if (port_answer && (cal_tcs_resp.op == CAL_SELECT)) begin
        assert (head_turns <= 7 + 6 * head_asides + 3 * head_moves + head_walks);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // A reach run sets REACH to one of the cases below and turns the proof off.
  // Its assertion must fail within the depth, which shows the case reachable.
  logic [12:0] reach_case;
  logic       chain_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open <= 1'b0;
    end else if (cal_tcs_resp_valid) begin
      chain_open <= cal_tcs_resp.aside;
    end
  end

  assign reach_case[0] = select_response && cal_tcs_resp.found;
  assign reach_case[1] = update_response && (cal_tcs_resp.op == CAL_REMOVE) && cal_tcs_resp.found;
  assign reach_case[2] = select_response && !cal_tcs_resp.found && raise_queue[response_port][0];
  assign reach_case[3] = update_response && (cal_tcs_resp.op == CAL_REINSERT) && cal_tcs_resp.found;
  assign reach_case[4] = update_response && cal_tcs_resp.found &&
      (owner[response_node] != cal_tcs_resp.tenant);
  assign reach_case[5] = u_dut.check_due_s3;
  assign reach_case[6] = valid_s3 && u_dut.uop_s3.wait_check &&
      (u_dut.uop_s3.kind == UOP_POP) && !u_dut.check_due_s3;
  assign reach_case[7] = cal_tcs_resp_valid && cal_tcs_resp.aside;
  assign reach_case[8] = select_response && !cal_tcs_resp.found && chain_open;
  assign reach_case[9] = insert_s4 && (u_dut.stage_s4.target_list.kind == LIST_LATE);
  assign reach_case[10] = head_step_s3 && (u_dut.stage_s3.info.list.kind == LIST_LATE);
  assign reach_case[11] = late_reinsert_s3;
  assign reach_case[12] = neighbour_valid_s5 && u_dut.u_link.stage_s5.link.prepend;

  always_comb begin
    if (rst_n && started && (REACH != 0)) begin
      assert (!reach_case[(REACH==0)?0 : REACH-1]);
    end
  end

endmodule
