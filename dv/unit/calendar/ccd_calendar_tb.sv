// =============================================================================
// ccd_calendar_tb.sv
// Directed and random test of the calendar unit
// =============================================================================

module ccd_calendar_tb #(
    parameter int OPERATIONS = 30_000
);

  import ccd_pkg::*;
  import ccd_calendar_model_pkg::*;

  localparam int TurnCycles = PORTS;
  localparam int InitCyclesMax = 1200;
  localparam int PoolSize = 48;
  localparam int Bucket = 1 << BUCKET_SHIFT;
  localparam int AnswerLatency = 7;
  localparam int SpikeNodes = 1000;
  localparam int RandomReach = 11 * Block;

  logic                                clk;
  logic                                rst_n;
  logic      [PORT_W-1:0]              seq_wheel_port;
  logic                                cal_seq_init_done;
  logic      [ PORTS-1:0]              tcs_cal_req_valid;
  cal_req_t  [ PORTS-1:0]              tcs_cal_req;
  logic      [ PORTS-1:0]              cal_tcs_req_ready;
  logic      [ PORTS-1:0]              tcs_cal_req_may_raise;
  logic                                cal_tcs_resp_valid;
  cal_resp_t                           cal_tcs_resp;
  logic      [ PORTS-1:0][TENANTS-1:0] cal_tcs_occupied;
  logic      [ PORTS-1:0][ TCONTS-1:0] pck_cal_tcont_has;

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
  // Clock, wheel and watchdog
  // ===========================================================================

  longint cycle;
  longint watchdog_cycles;

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wheel_port <= '0;
    end else begin
      seq_wheel_port <= seq_wheel_port + 1'b1;
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (watchdog_cycles != 0 && cycle > watchdog_cycles) begin
        $display("ERROR: watchdog expired after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    cal_req_t request;
    bit       may_raise;
  } request_t;

  typedef struct {
    cal_resp_t          response;
    logic [TENANTS-1:0] occupied;
    logic [TENANTS-1:0] touched;
  } expected_t;

  typedef struct {
    cal_resp_t response;
    longint    cycle;
  } answer_t;

  // A taken request with the turn limit of its cost
  typedef struct {
    cal_op_e op;
    longint  cycle;
    int      wheel;
    int      limit;
    int      walked;
  } taken_t;

  ccd_calendar_model model;
  answer_t           answers        [PORTS] [$];
  expected_t         expected       [PORTS] [$];
  request_t          pending        [PORTS] [$];
  cal_resp_t         last_response  [PORTS];
  int                issued         [PORTS];
  int                completed      [PORTS];
  int                errors;
  int                checks;
  int                responses_by_op[    4];
  int                found_selects;
  int                empty_selects;
  int                aside_answers;
  int                chains_aside;
  int                chains_empty;
  int                chain_length   [PORTS];
  int                longest_chain;
  int                random_left;
  int                random_moves;
  int                late_random;
  int                refused_offers;
  taken_t            taken          [PORTS] [$];
  longint            final_cycle    [PORTS];
  int                final_wheel    [PORTS];
  int                bound_checks;
  int                least_margin;
  int                most_turns;
  int                most_walked_turns;
  int                spike_turns    [3];
  int                spike_limit    [3];
  int                last_walked    [PORTS];
  int                last_turns     [PORTS];
  int                last_limit     [PORTS];
  int                directed_span_walks;
  int                directed_block_walks;
  int                directed_block_filed;
  int                register_checks;

  // Tenants whose calendars the request last predicted on each port can change
  logic [TENANTS-1:0] touched[PORTS];

  function automatic void error(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d %s", cycle, message);
    end
  endfunction

  function automatic void check_field(string name, int port, longint actual, longint wanted);
    checks++;
    if (actual != wanted) begin
      error($sformatf("port %0d %s is %0h, expected %0h", port, name, actual, wanted));
    end
  endfunction

  function automatic void expect_answer(cal_req_t request, model_result_t result);
    expected_t entry;
    int        port = int'(request.port);
    entry.response.op         = request.op;
    entry.response.port       = request.port;
    entry.response.tenant     = TENANT_W'(result.tenant);
    entry.response.found      = result.found;
    entry.response.tcont      = TCONT_W'(result.tcont);
    entry.response.key_start  = result.key_start;
    entry.response.key_finish = result.key_finish;
    entry.response.vtime      = result.vtime;
    entry.response.aside      = result.aside;
    entry.response.has        = request.op == CAL_SELECT && result.found &&
                                model.allocated[port][result.tcont];
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      entry.occupied[tenant] = model.occupied(port, tenant);
    end
    entry.touched = touched[port];
    expected[port].push_back(entry);
  endfunction

  // Apply an accepted request to the model and queue what the unit must
  // answer. A select made with the budget spent gives one answer per entry
  // set aside before its final answer.
  function automatic void predict(request_t item);
    model_result_t result;
    cal_req_t      request = item.request;
    int            port = int'(request.port);
    tag_t          vtime = request.vtime;
    int            far_entries = model.far_entries(port, int'(request.tenant));
    touched[port] = '0;
    touched[port][request.tenant] = 1'b1;
    if (request.op != CAL_SELECT && model.linked[port][request.tcont]) begin
      touched[port][model.node_tenant[port][request.tcont]] = 1'b1;
    end
    model.cost_walked = 0;
    model.cost_moved  = 0;
    model.cost_asides = 0;
    if (request.op == CAL_SELECT && request.spent) begin
      do begin
        result = model.select_spent(port, int'(request.tenant), vtime, item.may_raise);
        vtime  = result.vtime;
        expect_answer(request, result);
      end while (result.aside);
      note_taken(request, far_entries);
      return;
    end
    unique case (request.op)
      CAL_INSERT, CAL_REINSERT: begin
        result = model.insert(
            port,
            int'(request.tenant),
            int'(request.tcont),
            request.key_start,
            request.key_finish,
            request.vtime,
            request.late
        );
      end
      CAL_REMOVE: begin
        result = model.remove(
            port,
            int'(request.tenant),
            int'(request.tcont),
            request.key_start,
            request.key_finish,
            request.vtime
        );
      end
      default: begin
        result = model.select(port, int'(request.tenant), request.vtime, item.may_raise);
      end
    endcase
    expect_answer(request, result);
    note_taken(request, far_entries);
  endfunction

  // Turn limit of the request just predicted, from the cost terms the model
  // counted, with the cycle and wheel position in which it was taken
  function automatic void note_taken(cal_req_t request, int far_entries);
    taken_t entry;
    if (request.op == CAL_SELECT && model.cost_walked > 2 * (far_entries + model.cost_moved)) begin
      model.rule_error($sformatf("a select walked %0d entries with %0d in span and block lists and %0d moved",
                                 model.cost_walked, far_entries, model.cost_moved));
    end
    entry.op     = request.op;
    entry.cycle  = cycle;
    entry.wheel  = int'(seq_wheel_port);
    entry.walked = model.cost_walked;
    entry.limit  = (request.op == CAL_SELECT) ?
        ccd_calendar_model::select_turns(model.cost_asides, model.cost_moved, model.cost_walked) : 1;
    taken[int'(request.port)].push_back(entry);
  endfunction

  // A final answer must come within the turn limit of its request, counted
  // from the first turn of the port at or after the cycle in which the
  // request was taken or the answer before it left, whichever is later
  function automatic void check_turns(int port);
    taken_t entry;
    longint start;
    int     start_wheel;
    longint first_issue;
    longint issue;
    int     turns;
    if (taken[port].size() == 0) begin
      error($sformatf("port %0d final answer without a taken request", port));
      return;
    end
    entry = taken[port].pop_front();
    start = entry.cycle;
    start_wheel = entry.wheel;
    if (final_wheel[port] >= 0 && final_cycle[port] >= start) begin
      start = final_cycle[port];
      start_wheel = final_wheel[port];
    end
    first_issue = start + longint'(int'((port - start_wheel + TurnCycles) % TurnCycles));
    issue = cycle - longint'(AnswerLatency);
    checks++;
    bound_checks++;
    if (int'(seq_wheel_port) != (port + AnswerLatency) % TurnCycles || issue < first_issue) begin
      error($sformatf("port %0d answer in cycle %0d is not %0d cycles after an issue cycle of the port",
                      port, cycle, AnswerLatency));
    end else begin
      turns = int'((issue - first_issue) / longint'(TurnCycles)) + 1;
      if (turns > entry.limit) begin
        error($sformatf("port %0d %s answered in turn %0d, limit %0d (%0d entries walked)",
                        port, entry.op.name(), turns, entry.limit, entry.walked));
      end
      if (entry.limit - turns < least_margin) least_margin = entry.limit - turns;
      last_turns[port] = turns;
      last_limit[port] = entry.limit;
      last_walked[port] = entry.walked;
      if (turns > most_turns) most_turns = turns;
      if (entry.walked > 0 && turns > most_walked_turns) most_walked_turns = turns;
    end
    final_cycle[port] = cycle;
    final_wheel[port] = int'(seq_wheel_port);
  endfunction

  function automatic void check_response();
    expected_t          entry;
    logic [TENANTS-1:0] later;
    int        port = int'(cal_tcs_resp.port);
    if (expected[port].size() == 0) begin
      error($sformatf("port %0d response without a request", port));
      return;
    end
    entry = expected[port].pop_front();
    check_field("op", port, longint'(cal_tcs_resp.op), longint'(entry.response.op));
    check_field("tenant", port, longint'(cal_tcs_resp.tenant), longint'(entry.response.tenant));
    check_field("found", port, longint'(cal_tcs_resp.found), longint'(entry.response.found));
    check_field("tcont", port, longint'(cal_tcs_resp.tcont), longint'(entry.response.tcont));
    check_field("key_start", port, longint'(cal_tcs_resp.key_start),
                longint'(entry.response.key_start));
    check_field("key_finish", port, longint'(cal_tcs_resp.key_finish),
                longint'(entry.response.key_finish));
    check_field("vtime", port, longint'(cal_tcs_resp.vtime), longint'(entry.response.vtime));
    check_field("aside", port, longint'(cal_tcs_resp.aside), longint'(entry.response.aside));
    check_field("has", port, longint'(cal_tcs_resp.has), longint'(entry.response.has));
    check_field("occupied", port, longint'(cal_tcs_occupied[port]), longint'(entry.occupied));
    answers[port].push_back('{cal_tcs_resp, cycle});
    if (cal_tcs_resp.aside) begin
      aside_answers++;
      chain_length[port]++;
      return;
    end
    responses_by_op[cal_tcs_resp.op]++;
    check_turns(port);
    if (cal_tcs_resp.op == CAL_SELECT) begin
      found_selects += int'(cal_tcs_resp.found);
      empty_selects += int'(!cal_tcs_resp.found);
      chains_aside += int'(chain_length[port] != 0);
      chains_empty += int'((chain_length[port] != 0) && !cal_tcs_resp.found);
      if (chain_length[port] > longest_chain) longest_chain = chain_length[port];
      chain_length[port] = 0;
    end
    last_response[port] = cal_tcs_resp;
    completed[port]++;

    // The last step of the request has written the registers, and no step
    // of a request taken after it has issued, so the calendars of each tenant
    // it touched that no later request touches must match the model
    later = '0;
    foreach (expected[port][index]) later |= expected[port][index].touched;
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      if (entry.touched[tenant] && !later[tenant]) begin
        check_registers(port, tenant, "after the answer");
        register_checks++;
      end
    end
  endfunction

  // ===========================================================================
  // Random stream
  // ===========================================================================

  int   pool        [PORTS][PoolSize];
  tag_t tenant_vtime[PORTS][ TENANTS];

  function automatic int random_tenant();
    return ($urandom_range(9, 0) < 8) ? $urandom_range(3, 0) : $urandom_range(TENANTS - 1, 0);
  endfunction

  // Key offsets cluster near the virtual time, and reach the span lists of
  // its block and the block lists of later blocks, with keys close to both
  // sides of a span or block boundary. Far offsets stay within 2^29, as tags
  // do (Interface Specification, section 20). A request made before a raise
  // can leave a base that far behind the raised virtual time, and larger
  // offsets would then put keys half the tag range from it.
  function automatic tag_t random_offset(tag_t vtime);
    tag_t boundary;
    unique case ($urandom_range(
        11, 0
    ))
      0, 1, 2: return tag_t'($urandom_range(8 * Bucket, 0)) - tag_t'(2 * Bucket);
      3: return tag_t'($urandom_range(3 * Horizon, 0)) - tag_t'(Horizon);
      4: return tag_t'($urandom_range(Block, 0));
      5: return tag_t'($urandom_range(4 * Block, 0));
      6: return tag_t'($urandom_range(Bucket, 0));
      7: return -tag_t'($urandom_range(4 * Bucket, 0));
      8, 9: begin
        boundary = ((vtime >> SpanShift) + tag_t'($urandom_range(3, 1))) << SpanShift;
        return boundary - vtime + tag_t'($urandom_range(4 * Bucket, 0)) - tag_t'(2 * Bucket);
      end
      default: begin
        boundary = ((vtime >> BlockShift) + tag_t'($urandom_range(3, 1))) << BlockShift;
        return boundary - vtime + tag_t'($urandom_range(4 * Bucket, 0)) - tag_t'(2 * Bucket);
      end
    endcase
  endfunction

  function automatic int pick_node(int port, bit want_linked);
    int node;
    for (int attempt = 0; attempt < 6; attempt++) begin
      node = pool[port][$urandom_range(PoolSize-1, 0)];
      if (model.linked[port][node] == want_linked) return node;
    end
    return node;
  endfunction

  function automatic request_t random_request(int port);
    request_t item;
    cal_req_t request;
    int       choice;
    tag_t     vtime;
    request        = '0;
    request.port   = PORT_W'(port);
    request.tenant = TENANT_W'(random_tenant());
    vtime          = tenant_vtime[port][request.tenant];
    if ($urandom_range(3, 0) == 0) begin
      vtime += tag_t'($urandom_range(2 * Bucket, 0));
      tenant_vtime[port][request.tenant] = vtime;
    end
    request.vtime      = vtime;
    request.key_start  = vtime + random_offset(vtime);
    request.key_finish = request.key_start + tag_t'($urandom_range(4 * Bucket, 1024));
    unique case ($urandom_range(19, 0))
      0, 1:    request.key_finish = request.key_start + tag_t'($urandom_range(2 * Horizon, 0));
      2:       request.key_finish = request.key_start + tag_t'($urandom_range(Block, 0));
      default: ;
    endcase
    choice = $urandom_range(99, 0);
    if (choice < 32) begin
      request.op    = CAL_INSERT;
      request.tcont = TCONT_W'(pick_node(port, choice >= 2 ? 1'b0 : 1'b1));
      request.late  = (choice >= 2) && ($urandom_range(3, 0) == 0);
    end else if (choice < 47) begin
      request.op    = CAL_REINSERT;
      request.tcont = TCONT_W'(pick_node(port, 1'b1));
      // Keep the keys near the old ones at times, so that moves within one
      // list, into the late list and to its end, are frequent. Keys of
      // another tenant stay with it, because its virtual time can be far
      // from this one.
      if (model.linked[port][request.tcont] &&
          (model.node_tenant[port][request.tcont] == int'(request.tenant)) &&
          ($urandom_range(2, 0) == 0)) begin
        request.key_start = model.node_start[port][request.tcont] + tag_t'($urandom_range(64, 0));
        request.key_finish = model.node_finish[port][request.tcont] + tag_t'($urandom_range(64, 0));
      end
    end else if (choice < 62) begin
      request.op    = CAL_REMOVE;
      request.tcont = TCONT_W'(pick_node(port, choice >= 50));
    end else begin
      request.op    = CAL_SELECT;
      request.tcont = '0;
      request.spent = ($urandom_range(2, 0) == 0);
    end
    item.request   = request;
    item.may_raise = ($urandom_range(1, 0) == 1);
    return item;
  endfunction

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================

  // Allocation flags of the pool. They change only while the port has no
  // request taken or offered, because the unit reads a flag in the pop step
  // and the model at the take, so a port pauses its offers at times to let
  // them change. A port clears them all at times, as at its boundary.
  int       allocated_percent [PORTS];
  bit       flags_random = 1'b0;
  bit       flags_pause       [PORTS];

  function automatic void set_allocated(int port, int tcont, bit value);
    model.allocated[port][tcont]   = value;
    pck_cal_tcont_has[port][tcont] = value;
  endfunction

  function automatic void shuffle_allocations(int port);
    if ($urandom_range(1023, 0) == 0) begin
      for (int tcont = 0; tcont < TCONTS; tcont++) set_allocated(port, tcont, 1'b0);
      allocated_percent[port] = $urandom_range(2, 0) * 40;
    end else begin
      repeat (4) begin
        set_allocated(port, pool[port][$urandom_range(PoolSize-1, 0)],
                      ($urandom_range(99, 0) < allocated_percent[port]));
      end
    end
  endfunction

  // Each port offers its own requests, in any cycle, and holds each until taken
  request_t offer             [PORTS];
  bit       offer_valid       [PORTS];
  bit       offer_gaps = 1'b1;
  int       queued_ports;
  int       most_queued_ports;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cal_tcs_resp_valid) begin
        check_response();
      end
      if (!cal_seq_init_done && (cal_tcs_req_ready != '0)) begin
        error("ready during the initialization sweep");
      end
      for (int port = 0; port < PORTS; port++) begin
        if (flags_random && !offer_valid[port] && (expected[port].size() == 0)) begin
          shuffle_allocations(port);
          flags_pause[port] = 1'b0;
        end else if (flags_random && !offer_valid[port] && ($urandom_range(63, 0) == 0)) begin
          flags_pause[port] = 1'b1;
        end
        if (pending[port].size() == 0 && random_left > 0) begin
          pending[port].push_back(random_request(port));
          random_left--;
        end
        if (!offer_valid[port] && !flags_pause[port] && (pending[port].size() != 0) &&
            (!offer_gaps || ($urandom_range(
                7, 0
            ) != 0))) begin
          offer[port]       = pending[port].pop_front();
          offer_valid[port] = 1'b1;
          // Only an unlinked node is given back at the close
          if (model.linked[port][offer[port].request.tcont]) offer[port].request.late = 1'b0;
          issued[port]++;
        end
        tcs_cal_req[port]           = offer[port].request;
        tcs_cal_req_may_raise[port] = offer[port].may_raise;
        tcs_cal_req_valid[port]     = offer_valid[port];
      end
      #0.2;
      for (int port = 0; port < PORTS; port++) begin
        if (offer_valid[port] && cal_tcs_req_ready[port]) begin
          if (flags_random && (offer[port].request.op inside {CAL_INSERT, CAL_REINSERT}) &&
              model.linked[port][offer[port].request.tcont] &&
              (model.node_tenant[port][offer[port].request.tcont] !=
               int'(offer[port].request.tenant))) begin
            random_moves++;
          end
          late_random += int'(flags_random && offer[port].request.late);
          predict(offer[port]);
          if (offer[port].request.op == CAL_SELECT) begin
            tenant_vtime[port][offer[port].request.tenant] = expected[port][$].response.vtime;
          end
          offer_valid[port] = 1'b0;
        end else if (offer_valid[port]) begin
          refused_offers++;
        end
      end

      // Ports with more than one request taken and not yet answered
      queued_ports = 0;
      for (int port = 0; port < PORTS; port++) begin
        queued_ports += int'(expected[port].size() > 1);
      end
      if (queued_ports > most_queued_ports) most_queued_ports = queued_ports;
    end
  end

  // Steps that carry a base move or a wait check, counted so that the run
  // shows it reached them
  int based_steps;
  int checked_steps;
  int late_heads;
  int late_checks;
  int late_keeps;
  int late_inserts;
  int late_prepends;
  int cross_moves;
  int cross_same_lists;
  int planned_steps[PORTS];
  int riding_moves;

  // Planned steps of each port, the START of a select excluded
  always @(posedge clk) begin
    if (rst_n && u_dut.step_issue_s0) planned_steps[int'(seq_wheel_port)]++;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      late_prepends += int'(u_dut.u_link.valid_s5 && u_dut.u_link.stage_s5.link.prepend &&
                            u_dut.u_link.neighbour_s5.valid);
    end
    if (rst_n && u_dut.valid_s3) begin
      based_steps += int'(u_dut.uop_s3.from_map &&
                          (u_dut.uop_s3.kind inside {ccd_calendar_pkg::UOP_MOVE, ccd_calendar_pkg::UOP_POP}) && !u_dut.check_due_s3);
      checked_steps += int'(u_dut.uop_s3.wait_check && !u_dut.check_due_s3);
      riding_moves += int'(u_dut.check_due_s3);
      late_heads += int'((u_dut.stage_s3.info.list.kind == ccd_calendar_pkg::LIST_LATE) &&
                         !u_dut.check_due_s3 &&
                         (u_dut.uop_s3.kind inside {ccd_calendar_pkg::UOP_MOVE,
                                                    ccd_calendar_pkg::UOP_POP}));
      late_checks += int'(u_dut.uop_s3.wait_check &&
                          (u_dut.uop_s3.wait_list.kind == ccd_calendar_pkg::LIST_LATE));
      late_keeps += int'(u_dut.keep_s3);
      late_inserts += int'(u_dut.insert_s3 && u_dut.uop_s3.late);
      cross_moves += int'(u_dut.unlink_s3 && u_dut.insert_s3 &&
                          (u_dut.old_tenant_s3 != u_dut.uop_s3.tenant));
      cross_same_lists += int'(u_dut.unlink_s3 && u_dut.insert_s3 &&
                               (u_dut.old_tenant_s3 != u_dut.uop_s3.tenant) &&
                               (u_dut.old_list_s3 == u_dut.target_list_s3));
    end
  end

  // ===========================================================================
  // Directed tasks
  // ===========================================================================

  task automatic run(request_t request, output cal_resp_t response);
    int port = int'(request.request.port);
    int target = issued[port] + pending[port].size() + 1;
    pending[port].push_back(request);
    while (completed[port] < target) @(posedge clk);
    response = last_response[port];
  endtask

  function automatic request_t make(cal_op_e op, int port, int tenant, int tcont, tag_t key_start,
                                    tag_t key_finish, tag_t vtime, bit may_raise = 1'b1,
                                    bit spent = 1'b0, bit late = 1'b0);
    request_t item;
    cal_req_t request;
    request            = '0;
    request.op         = op;
    request.port       = PORT_W'(port);
    request.tenant     = TENANT_W'(tenant);
    request.tcont      = TCONT_W'(tcont);
    request.key_start  = key_start;
    request.key_finish = key_finish;
    request.vtime      = vtime;
    request.spent      = spent;
    request.late       = late;
    item.request       = request;
    item.may_raise     = may_raise;
    return item;
  endfunction

  task automatic insert(int port, int tenant, int tcont, tag_t key_start, tag_t key_finish,
                        tag_t vtime);
    cal_resp_t response;
    run(make(CAL_INSERT, port, tenant, tcont, key_start, key_finish, vtime), response);
  endtask

  task automatic late_insert(int port, int tenant, int tcont, tag_t key_start, tag_t key_finish,
                             tag_t vtime);
    cal_resp_t response;
    run(make(CAL_INSERT, port, tenant, tcont, key_start, key_finish, vtime, 1'b1, 1'b0, 1'b1),
        response);
    if (response.found) error($sformatf("late insert of %0d found it linked", tcont));
  endtask

  task automatic reinsert(int port, int tenant, int tcont, tag_t key_start, tag_t key_finish,
                          tag_t vtime);
    cal_resp_t response;
    run(make(CAL_REINSERT, port, tenant, tcont, key_start, key_finish, vtime), response);
    if (!response.found) error($sformatf("reinsert of %0d found nothing", tcont));
  endtask

  task automatic remove(int port, int tcont, bit want_found);
    cal_resp_t response;
    run(make(CAL_REMOVE, port, 0, tcont, '0, '0, '0), response);
    if (response.found != want_found) begin
      error($sformatf("remove of %0d found %0d", tcont, response.found));
    end
  endtask

  // Select with a hand-computed expectation, on top of the comparison with the model
  task automatic expect_select(int port, int tenant, tag_t vtime, bit may_raise, bit want_found,
                               int want_tcont, tag_t want_vtime);
    cal_resp_t response;
    run(make(CAL_SELECT, port, tenant, 0, '0, '0, vtime, may_raise), response);
    checks++;
    if (response.found != want_found || (want_found && int'(response.tcont) != want_tcont) ||
        response.vtime != want_vtime) begin
      error($sformatf(
            "select port %0d tenant %0d gave found %0d tcont %0d vtime %h, wanted %0d %0d %h",
            port,
            tenant,
            response.found,
            response.tcont,
            response.vtime,
            want_found,
            want_tcont,
            want_vtime
            ));
    end
  endtask

  // Answers of port since index first, against a hand-computed chain: the
  // T-CONTs in answer order, every one but a found last one set aside, and
  // the virtual time of each answer. With one_turn set, each answer must
  // come exactly one turn after the one before.
  task automatic check_chain(int port, int first, int want_tcont[$], bit want_found,
                             tag_t want_vtime[$], bit one_turn, string label);
    int answered = answers[port].size() - first;
    int links = want_tcont.size() + int'(!want_found);
    checks++;
    if (answered != links) begin
      error($sformatf("%s: %0d answers, wanted %0d", label, answered, links));
      return;
    end
    for (int link = 0; link < links; link++) begin
      cal_resp_t response = answers[port][first+link].response;
      bit        last = (link == links - 1);
      checks++;
      if (response.op != CAL_SELECT || response.aside != !last ||
          response.found != (!last || want_found) ||
          (response.found && int'(response.tcont) != want_tcont[link]) ||
          response.vtime != want_vtime[link]) begin
        error($sformatf(
              "%s: answer %0d is found %0d aside %0d tcont %0d vtime %h, wanted tcont %0d vtime %h",
              label, link, response.found, response.aside, response.tcont, response.vtime,
              (link < want_tcont.size()) ? want_tcont[link] : -1, want_vtime[link]));
      end
      if (one_turn && link > 0) begin
        checks++;
        if (answers[port][first+link].cycle - answers[port][first+link-1].cycle !=
            longint'(TurnCycles)) begin
          error($sformatf("%s: answer %0d came %0d cycles after the one before", label, link,
                          answers[port][first+link].cycle - answers[port][first+link-1].cycle));
        end
      end
    end
  endtask

  task automatic spent_select(int port, int tenant, tag_t vtime, bit may_raise, int want_tcont[$],
                              bit want_found, tag_t want_vtime[$], bit one_turn, string label);
    cal_resp_t response;
    int        first = answers[port].size();
    run(make(CAL_SELECT, port, tenant, 0, '0, '0, vtime, may_raise, 1'b1), response);
    check_chain(port, first, want_tcont, want_found, want_vtime, one_turn, label);
  endtask

  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int port = 0; port < PORTS; port++) begin
        busy |= (pending[port].size() != 0) || offer_valid[port] || (expected[port].size() != 0);
      end
    end while (busy || random_left > 0);
    repeat (4 * TurnCycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic test_empty();
    expect_select(0, 9, 32'h1234_5678, 1, 0, 0, 32'h1234_5678);
    remove(0, 77, 0);
  endtask

  // Head, tail and middle removal in one bucket
  task automatic test_remove_positions();
    tag_t vtime = 32'h0400_0000;
    for (int node = 0; node < 5; node++) begin
      insert(1, 2, 100 + node, vtime - 16, vtime + 32'h100 + node, vtime);
    end
    remove(1, 100, 1);
    remove(1, 104, 1);
    remove(1, 102, 1);
    remove(1, 102, 0);
    expect_select(1, 2, vtime, 1, 1, 101, vtime);
    expect_select(1, 2, vtime, 1, 1, 103, vtime);
    expect_select(1, 2, vtime, 1, 0, 0, vtime);
  endtask

  // A whole wait bucket moves to ready in list order
  task automatic test_wait_bucket();
    tag_t vtime = 32'h1000_0000;
    tag_t start = vtime + 3 * Bucket + 32'h40;
    insert(2, 5, 200, vtime, vtime + Bucket, vtime);
    for (int node = 0; node < 4; node++) begin
      insert(2, 5, 210 + node, start + node, start + 4 * Bucket + 32'h10 - node, vtime);
    end
    expect_select(2, 5, vtime + 4 * Bucket, 0, 1, 200, vtime + 4 * Bucket);
    for (int node = 0; node < 4; node++) begin
      expect_select(2, 5, vtime + 4 * Bucket, 0, 1, 210 + node, vtime + 4 * Bucket);
    end
    expect_select(2, 5, vtime + 4 * Bucket, 0, 0, 0, vtime + 4 * Bucket);
  endtask

  // Only the due part of a wait bucket moves, and the rest waits for a raise
  task automatic test_wait_partial();
    tag_t base = 32'h1800_0000;
    insert(2, 6, 220, base + 32'h100, base + 2 * Bucket, base);
    insert(2, 6, 221, base + 32'h200, base + 2 * Bucket + 1, base);
    insert(2, 6, 222, base + 32'h300, base + 2 * Bucket + 2, base);
    expect_select(2, 6, base + 32'h180, 0, 1, 220, base + 32'h180);
    expect_select(2, 6, base + 32'h180, 0, 0, 0, base + 32'h180);
    expect_select(2, 6, base + 32'h180, 1, 1, 221, base + 32'h200);
    expect_select(2, 6, base + 32'h200, 1, 1, 222, base + 32'h300);
  endtask

  // Ready empty, so the virtual time rises to the first wait key
  task automatic test_raise();
    tag_t vtime = 32'h2000_0000;
    tag_t start = vtime + 10 * Bucket + 5;
    insert(3, 1, 300, start, start + Bucket, vtime);
    insert(3, 1, 301, start + 20 * Bucket, start + 21 * Bucket, vtime);
    expect_select(3, 1, vtime, 0, 0, 0, vtime);
    expect_select(3, 1, vtime, 1, 1, 300, start);
    expect_select(3, 1, vtime, 1, 1, 301, start + 20 * Bucket);
  endtask

  // Weight raised on the head: the new finish key is far behind the base and
  // goes to the late list, ahead of every bucket, and later keys behind the
  // base follow it in filing order
  task automatic test_behind();
    tag_t vtime = 32'h3000_0000;
    tag_t base = vtime + 8 * Bucket;
    insert(4, 7, 400, vtime, base + 32'h10, vtime);
    insert(4, 7, 404, vtime, base + 32'h20, vtime);
    insert(4, 7, 401, vtime, base + 2 * Bucket, vtime);
    insert(4, 7, 402, vtime, base + 5 * Bucket, vtime);
    reinsert(4, 7, 400, vtime, base - 3 * Bucket, vtime);
    expect_select(4, 7, vtime, 1, 1, 400, vtime);
    insert(4, 7, 403, vtime, base - 40 * Bucket, vtime);
    insert(4, 7, 405, vtime, base - 41 * Bucket, vtime);
    expect_select(4, 7, vtime, 1, 1, 403, vtime);
    expect_select(4, 7, vtime, 1, 1, 405, vtime);
    expect_select(4, 7, vtime, 1, 1, 404, vtime);
    expect_select(4, 7, vtime, 1, 1, 401, vtime);
    expect_select(4, 7, vtime, 1, 1, 402, vtime);
  endtask

  // Moves within one bucket: the tail, head and a middle entry go to the end.
  // Then keys behind the base fill the late list, where a reinsert of its
  // head leaves the node in place.
  task automatic test_same_list();
    tag_t vtime = 32'h6000_0000;
    tag_t behind = vtime - 5 * Bucket;
    insert(6, 8, 700, vtime, vtime + 32'h10, vtime);
    insert(6, 8, 701, vtime, vtime + 32'h20, vtime);
    insert(6, 8, 702, vtime, vtime + 32'h30, vtime);
    reinsert(6, 8, 702, vtime, vtime + 32'h40, vtime);
    reinsert(6, 8, 700, vtime, vtime + 32'h50, vtime);
    reinsert(6, 8, 702, vtime, vtime + 32'h60, vtime);
    reinsert(6, 8, 702, vtime, behind, vtime);
    reinsert(6, 8, 700, vtime, behind + 1, vtime);
    reinsert(6, 8, 702, vtime, behind + 2, vtime);
    reinsert(6, 8, 702, vtime, behind + 3, vtime);
    expect_select(6, 8, vtime, 1, 1, 702, vtime);
    expect_select(6, 8, vtime, 1, 1, 700, vtime);
    expect_select(6, 8, vtime, 1, 1, 701, vtime);
    expect_select(6, 8, vtime, 1, 0, 0, vtime);
  endtask

  // Reinserts within the late list, which keep their places: a lone late
  // node while buckets are occupied, the tail, the head and a middle node.
  // Then a reinsert within a bucket, where the list word is rewritten after
  // the target word is read, so the case checks the merge of the two.
  task automatic test_late_reinsert();
    tag_t vtime = 32'h0800_0000;
    tag_t start = vtime - 32'h20;
    int   order[7] = '{432, 433, 435, 430, 434, 431, -1};
    insert(1, 9, 430, start, vtime + 32'h10, vtime);
    insert(1, 9, 431, start, vtime + Bucket + 32'h10, vtime);
    insert(1, 9, 432, start, vtime - 2 * Bucket, vtime);
    reinsert(1, 9, 432, start, vtime - 3 * Bucket, vtime);
    insert(1, 9, 433, start, vtime - Bucket, vtime);
    reinsert(1, 9, 433, start, vtime - 5 * Bucket, vtime);
    reinsert(1, 9, 432, start, vtime - 4 * Bucket, vtime);
    insert(1, 9, 435, start, vtime - 6 * Bucket, vtime);
    reinsert(1, 9, 432, start, vtime - 7 * Bucket, vtime);
    insert(1, 9, 434, start, vtime + Bucket + 32'h20, vtime);
    reinsert(1, 9, 431, start, vtime + Bucket + 32'h30, vtime);
    foreach (order[index]) begin
      expect_select(1, 9, vtime, 1, order[index] >= 0, order[index] >= 0 ? order[index] : 0,
                    vtime);
    end
  endtask

  // A wait move that finds its entry not due still moves the wait base to
  // the first occupied bucket, so later keys behind that base are late and
  // are moved first, in filing order
  task automatic test_moved_base();
    tag_t origin = 32'h5000_0000;
    tag_t finish = origin + 4 * Bucket;
    insert(0, 10, 440, origin + 32'h100, origin + Bucket, origin + 32'h50);
    insert(0, 10, 441, origin + 3 * Bucket, finish + 1, origin + 32'h50);
    remove(0, 440, 1);
    expect_select(0, 10, origin + Bucket, 0, 0, 0, origin + Bucket);
    insert(0, 10, 442, origin + 2 * Bucket + 5, finish + 2, origin + Bucket);
    insert(0, 10, 443, origin + Bucket + 5, finish + 3, origin + Bucket);
    expect_select(0, 10, origin + 3 * Bucket + 32'h10, 0, 1, 442, origin + 3 * Bucket + 32'h10);
    expect_select(0, 10, origin + 3 * Bucket + 32'h10, 0, 1, 443, origin + 3 * Bucket + 32'h10);
    expect_select(0, 10, origin + 3 * Bucket + 32'h10, 0, 1, 441, origin + 3 * Bucket + 32'h10);
    expect_select(0, 10, origin + 3 * Bucket + 32'h10, 0, 0, 0, origin + 3 * Bucket + 32'h10);
  endtask

  // A wait entry behind the wait base is checked while v[t] is behind that
  // base: once not due, with the check riding on the pop, and once due, when
  // the pop stands back and the late head moves. The last late entry moves
  // into an empty ready calendar, which sets the ready base.
  task automatic test_wait_late();
    tag_t origin = 32'h5800_0000;
    tag_t start = origin - 32'h20;
    insert(2, 9, 450, origin + 3 * Bucket + 5, origin + 4 * Bucket, origin);
    insert(2, 9, 451, origin + Bucket + 5, origin + 32'h30, origin);
    insert(2, 9, 452, start, origin + 32'h10, origin);
    expect_select(2, 9, origin, 0, 1, 452, origin);
    insert(2, 9, 453, start, origin + 32'h20, origin);
    expect_select(2, 9, origin + Bucket + 32'h10, 0, 1, 453, origin + Bucket + 32'h10);
    expect_select(2, 9, origin + Bucket + 32'h10, 0, 1, 451, origin + Bucket + 32'h10);
    insert(2, 9, 454, origin + 2 * Bucket + 5, origin + 3 * Bucket, origin + Bucket + 32'h10);
    expect_select(2, 9, origin + 2 * Bucket + 32'h10, 0, 1, 454, origin + 2 * Bucket + 32'h10);
    expect_select(2, 9, origin + 2 * Bucket + 32'h10, 1, 1, 450, origin + 3 * Bucket + 5);
    expect_select(2, 9, origin + 3 * Bucket + 5, 1, 0, 0, origin + 3 * Bucket + 5);
  endtask

  // Steps issued for one select after its START, against a count worked out
  // from the case
  task automatic check_steps(int port, int first_step, int want, string label);
    checks++;
    if (planned_steps[port] - first_step != want) begin
      error($sformatf("%s: %0d steps after the START, wanted %0d", label,
                      planned_steps[port] - first_step, want));
    end
  endtask

  // Due wait entries moved by checks that ride on the closing step. No
  // select of these cases walks, so each costs its moves, its set-asides and
  // one step after its START.
  localparam int RidingPort = 5;
  localparam tag_t RidingTime = 32'h6400_0000;

  // Three due entries of the wait base bucket behind an occupied ready
  // calendar, each moved by the check riding on the POP, and a fourth not
  // yet due, whose check rides on the closing POP
  task automatic test_riding_bucket();
    int   port = RidingPort;
    tag_t vtime = RidingTime;
    int   first_step;
    insert(port, 10, 620, vtime - 32'h20, vtime + 32'h10, vtime);
    for (int node = 0; node < 4; node++) begin
      insert(port, 10, 621 + node, vtime + 32'h100 * (node + 1) + 32'h100 * (node / 3) * 4,
             vtime + Bucket + node, vtime);
    end
    first_step = planned_steps[port];
    expect_select(port, 10, vtime + 32'h400, 1'b0, 1'b1, 620, vtime + 32'h400);
    check_steps(port, first_step, 4, "three riding moves");
    for (int node = 0; node < 3; node++) begin
      expect_select(port, 10, vtime + 32'h400, 1'b0, 1'b1, 621 + node, vtime + 32'h400);
    end
    expect_select(port, 10, vtime + 32'h400, 1'b1, 1'b1, 624, vtime + 32'h800);
  endtask

  // Ready calendar empty and no raise, so the check rides on the EMPTY,
  // which moves 625 and sets the ready base. 626 is then filed against that
  // base by the check riding on the POP, and the POP after it answers 625.
  task automatic test_riding_empty();
    int   port = RidingPort;
    tag_t vtime = RidingTime;
    int   first_step;
    insert(port, 11, 625, vtime + 32'h100, vtime + Bucket, vtime);
    insert(port, 11, 626, vtime + 32'h180, vtime + Bucket + 32'h10, vtime);
    first_step = planned_steps[port];
    expect_select(port, 11, vtime + 32'h200, 1'b0, 1'b1, 625, vtime + 32'h200);
    check_steps(port, first_step, 3, "moves on an empty answer");
    expect_select(port, 11, vtime + 32'h200, 1'b0, 1'b1, 626, vtime + 32'h200);
  endtask

  // Due head of the wait late list while v[t] is behind the wait base. The
  // entry of the base bucket is then left without a check.
  task automatic test_riding_late();
    int   port = RidingPort;
    tag_t vtime = RidingTime;
    tag_t start = vtime + 3 * Bucket + 5;
    tag_t late_vtime = vtime + Bucket + 32'h10;
    int   first_step;
    insert(port, 12, 630, start, start + Bucket, vtime);
    insert(port, 12, 631, vtime + Bucket + 5, vtime + 2 * Bucket, vtime);
    insert(port, 12, 632, vtime - 32'h20, vtime + 32'h10, vtime);
    first_step = planned_steps[port];
    expect_select(port, 12, late_vtime, 1'b0, 1'b1, 632, late_vtime);
    check_steps(port, first_step, 2, "move of a late wait head");
    expect_select(port, 12, late_vtime, 1'b0, 1'b1, 631, late_vtime);
    expect_select(port, 12, late_vtime, 1'b1, 1'b1, 630, start);
  endtask

  // Spent select: the first pass sets 635 aside, the second raises v[t] to
  // 636 by a MOVE and moves 637, due at that v[t], by the riding check
  task automatic test_riding_chain();
    int   port = RidingPort;
    tag_t vtime = RidingTime;
    tag_t start = vtime + 3 * Bucket + 5;
    int   first_step;
    insert(port, 13, 635, vtime - 32'h20, vtime + 32'h10, vtime);
    insert(port, 13, 636, start, start + 32'h100, vtime);
    insert(port, 13, 637, start, start + 32'h200, vtime);
    set_allocated(port, 635, 1'b0);
    set_allocated(port, 636, 1'b1);
    set_allocated(port, 637, 1'b1);
    first_step = planned_steps[port];
    spent_select(port, 13, vtime, 1'b1, '{635, 636}, 1'b1, '{vtime, start}, 1'b0,
                 "riding move in a second pass");
    check_steps(port, first_step, 4, "riding move in a second pass");
    expect_select(port, 13, start, 1'b0, 1'b1, 637, start);
  endtask

  // Keys of the next span, filed out of order into its span list, are
  // walked into their buckets and taken in bucket order
  task automatic test_span_order();
    tag_t vtime = 32'h6800_0000;
    tag_t start = vtime - 32'h20;
    insert(3, 5, 460, start, vtime + 32'h10, vtime);
    insert(3, 5, 461, start, vtime + 100 * Bucket, vtime);
    insert(3, 5, 462, start, vtime + 80 * Bucket, vtime);
    insert(3, 5, 463, start, vtime + 90 * Bucket, vtime);
    expect_select(3, 5, vtime, 1, 1, 460, vtime);
    expect_select(3, 5, vtime, 1, 1, 462, vtime);
    expect_select(3, 5, vtime, 1, 1, 463, vtime);
    expect_select(3, 5, vtime, 1, 1, 461, vtime);
    expect_select(3, 5, vtime, 1, 0, 0, vtime);
  endtask

  // A span walk leaves the base bucket of the new span empty, so the lookup
  // goes on to the first occupied bucket. In the wait calendar the walk
  // comes with a MOVE that finds its entry not due, and a key filed behind
  // the moved wait base is late.
  task automatic test_span_walk();
    int   port = 0;
    tag_t vtime = 32'h2400_0000;
    tag_t start = vtime - 32'h20;
    tag_t span = vtime + Horizon;

    insert(port, 1, 200, start, vtime + 32'h10, vtime);
    insert(port, 1, 201, start, span + 5 * Bucket + 32'h20, vtime);
    insert(port, 1, 202, start, span + 9 * Bucket, vtime);
    insert(port, 1, 203, start, span + 5 * Bucket + 32'h30, vtime);
    insert(port, 1, 204, start, span + Horizon + 32'h40, vtime);
    check_registers(port, 1, "span walk, filed");
    expect_select(port, 1, vtime, 1'b0, 1'b1, 200, vtime);
    expect_select(port, 1, vtime, 1'b0, 1'b1, 201, vtime);
    check_registers(port, 1, "span walk, walked");
    expect_order(port, 1, vtime, '{203, 202, 204});

    insert(port, 2, 210, vtime + 32'h100, vtime + Bucket, vtime);
    insert(port, 2, 211, span + 3 * Bucket + 5, span + 6 * Bucket, vtime);
    insert(port, 2, 212, start, vtime + 32'h10, vtime);
    remove(port, 210, 1'b1);
    expect_select(port, 2, span + Bucket, 1'b0, 1'b1, 212, span + Bucket);
    check_registers(port, 2, "wait span walk, not due");
    insert(port, 2, 213, span + 2 * Bucket + 5, span + 4 * Bucket, span + Bucket);
    check_registers(port, 2, "wait span walk, late filing");
    expect_order(port, 2, span + 3 * Bucket + 32'h10, '{213, 211});
  endtask

  // Base at bucket 60 of span 5 with no bucket occupied and span list 6
  // holding one entry. The select takes it from bucket 3 of span 6, where
  // the base stays, so a key of bucket 2 of span 6 filed after it is late.
  // A key in span list 9 keeps the calendar from emptying.
  task automatic test_span_walk_base();
    int   port = 0;
    int   tenant = 4;
    tag_t vtime = 32'h0200_0000;
    tag_t start = 32'h0100_0000;
    insert(port, tenant, 227, start, 5 * Horizon + 60 * Bucket + 32'h10, vtime);
    insert(port, tenant, 228, start, 6 * Horizon + 3 * Bucket + 7, vtime);
    insert(port, tenant, 229, start, 9 * Horizon + 32'h80, vtime);
    remove(port, 227, 1'b1);
    check_registers(port, tenant, "span walk from bucket 60, filed");
    expect_select(port, tenant, vtime, 1'b0, 1'b1, 228, vtime);
    check_registers(port, tenant, "span walk from bucket 60, walked");
    checks++;
    if (model.base[port][tenant][Ready] != 6 * Horizon + 3 * Bucket) begin
      error($sformatf("span walk from bucket 60: the model's base is %h",
                      model.base[port][tenant][Ready]));
    end
    insert(port, tenant, 227, start, 6 * Horizon + 2 * Bucket + 32'h40, vtime);
    check_registers(port, tenant, "span walk from bucket 60, late filing");
    checks++;
    if (model.late_list[port][tenant][Ready].size() != 1) error("span walk from bucket 60: no late entry");
    expect_order(port, tenant, vtime, '{227, 229});
  endtask

  // Base at 0x0001_0000 with keys 0x8000_0000, in block list 0, which is the
  // base block's own index, and 0x1000_0000, in block list 2
  task automatic test_own_block_low();
    int   port = 0;
    int   tenant = 7;
    tag_t vtime = 32'h0001_0000;
    tag_t start = 32'h0000_FF00;
    insert(port, tenant, 232, start, 32'h0001_0020, vtime);
    insert(port, tenant, 233, start, 32'h8000_0000, vtime);
    insert(port, tenant, 234, start, 32'h1000_0000, vtime);
    check_registers(port, tenant, "own block index from 0x0001_0000");
    expect_order(port, tenant, vtime, '{232, 234, 233});

    // Alone in the list of the base block's own index, the key is reached
    // by a base move of 16 blocks, in the ready and in the wait calendar
    insert(port, tenant, 232, start, 32'h0001_0020, vtime);
    insert(port, tenant, 233, start, 32'h8000_0010, vtime);
    check_registers(port, tenant, "own block index alone");
    expect_order(port, tenant, vtime, '{232, 233});
    insert(port, tenant, 235, 32'h0001_0040, 32'h0002_0000, vtime - 32'h100);
    insert(port, tenant, 236, 32'h8000_0020, 32'h8001_0000, vtime - 32'h100);
    check_registers(port, tenant, "own block index alone, wait");
    expect_select(port, tenant, vtime - 32'h100, 1'b1, 1'b1, 235, 32'h0001_0040);
    expect_select(port, tenant, 32'h0001_0040, 1'b1, 1'b1, 236, 32'h8000_0020);
  endtask

  // A key exactly 16 blocks ahead has the block index of the base, and is
  // found after the keys of every other block list
  task automatic test_own_block();
    int   port = 0;
    int   tenant = 3;
    tag_t vtime = 32'h5700_0000;
    tag_t start = vtime - 32'h20;
    tag_t block = vtime & ~tag_t'(Block - 1);
    int   order[5] = '{220, 224, 223, 225, 222};

    insert(port, tenant, 220, start, vtime + 32'h10, vtime);
    insert(port, tenant, 221, start, block + 16 * Block + 32'h10, vtime);
    insert(port, tenant, 222, start, block + 15 * Block + 32'h20, vtime);
    insert(port, tenant, 223, start, block + Block + 32'h30, vtime);
    insert(port, tenant, 224, start, vtime + Horizon + 32'h40, vtime);
    insert(port, tenant, 225, start, block + 5 * Block + 32'h50, vtime);
    check_registers(port, tenant, "own block index, filed");
    foreach (order[index]) expect_select(port, tenant, vtime, 1'b0, 1'b1, order[index], vtime);

    // With the base in the block before, the same list is one block ahead
    insert(port, tenant, 226, start, block + 16 * Block + 5, vtime);
    check_registers(port, tenant, "own block index, base moved");
    expect_order(port, tenant, vtime, '{221, 226});
  endtask

  // A thousand equal keys in one span list, or in one block list, which the
  // block walk files into one span list, so that one select walks them all
  // once or twice. In the wait case the keys are start keys, the ready
  // calendar is empty, and the same select raises v[t] to them and moves
  // them all. The walking select must come within the turn limit of its
  // cost, and the rest are taken in filing order.
  typedef enum int {
    SPIKE_SPAN,
    SPIKE_BLOCK,
    SPIKE_WAIT
  } spike_e;

  task automatic test_walk_spike(spike_e kind, output int turns, output int limit);
    int    port = 4;
    int    tenant = 11;
    tag_t  vtime = 32'h1C00_0000;
    tag_t  start = vtime - 32'h20;
    tag_t  key = (kind == SPIKE_SPAN) ? vtime + Horizon + 32'h40 :
        vtime + 2 * Block + 3 * Horizon + 32'h40;
    tag_t  taken_vtime = (kind == SPIKE_WAIT) ? key : vtime;
    int    first;
    string label = kind.name();

    offer_gaps = 1'b0;
    if (kind == SPIKE_WAIT) begin
      pending[port].push_back(make(CAL_INSERT, port, tenant, 1, vtime + 32'h100, vtime + Bucket,
                                   vtime, 1'b0));
      for (int node = 0; node < SpikeNodes; node++) begin
        pending[port].push_back(make(CAL_INSERT, port, tenant, 2 + node, key, key + 32'h100,
                                     vtime, 1'b0));
      end
      pending[port].push_back(make(CAL_REMOVE, port, tenant, 1, '0, '0, '0, 1'b0));
    end else begin
      pending[port].push_back(make(CAL_INSERT, port, tenant, 1, start, vtime + 32'h10, vtime,
                                   1'b0));
      for (int node = 0; node < SpikeNodes; node++) begin
        pending[port].push_back(make(CAL_INSERT, port, tenant, 2 + node, start, key, vtime, 1'b0));
      end
    end
    drain();
    check_registers(port, tenant, {label, ", filed"});
    if (kind != SPIKE_WAIT) expect_select(port, tenant, vtime, 1'b0, 1'b1, 1, vtime);
    drain();

    expect_select(port, tenant, vtime, kind == SPIKE_WAIT, 1'b1, 2, taken_vtime);
    turns = last_turns[port];
    limit = last_limit[port];
    checks++;
    if (last_walked[port] != ((kind == SPIKE_SPAN) ? 1 : 2) * SpikeNodes) begin
      error($sformatf("%s: the model walked %0d entries", label, last_walked[port]));
    end
    check_registers(port, tenant, {label, ", walked"});

    first = answers[port].size();
    for (int node = 1; node <= SpikeNodes; node++) begin
      pending[port].push_back(make(CAL_SELECT, port, tenant, 0, '0, '0, taken_vtime, 1'b0));
    end
    drain();
    offer_gaps = 1'b1;
    checks++;
    if (answers[port].size() - first != SpikeNodes) begin
      error($sformatf("%s: %0d answers to %0d selects", label, answers[port].size() - first,
                      SpikeNodes));
    end else begin
      for (int node = 1; node < SpikeNodes; node++) begin
        checks++;
        if (!answers[port][first+node-1].response.found ||
            int'(answers[port][first+node-1].response.tcont) != 2 + node) begin
          error($sformatf("%s: select %0d took %0d, wanted %0d", label, node,
                          answers[port][first+node-1].response.tcont, 2 + node));
        end
      end
      checks++;
      if (answers[port][first+SpikeNodes-1].response.found) begin
        error($sformatf("%s: a select too many found an entry", label));
      end
    end
  endtask

  // A block walk files its entries into two span lists, and the same lookup
  // walks the first of them into buckets
  task automatic test_block_then_span();
    int   port = 0;
    int   tenant = 8;
    tag_t vtime = 32'h0800_0000;
    tag_t start = vtime - 32'h20;
    tag_t block = vtime + 2 * Block;

    insert(port, tenant, 235, start, vtime + 32'h10, vtime);
    insert(port, tenant, 236, start, block + Horizon + 5 * Bucket, vtime);
    insert(port, tenant, 237, start, block + 2 * Horizon, vtime);
    insert(port, tenant, 238, start, block + Horizon + 2 * Bucket, vtime);
    check_registers(port, tenant, "block then span walk, filed");
    expect_select(port, tenant, vtime, 1'b0, 1'b1, 235, vtime);
    expect_select(port, tenant, vtime, 1'b0, 1'b1, 238, vtime);
    checks++;
    if (last_walked[port] != 5) begin
      error($sformatf("block then span walk: the model walked %0d entries", last_walked[port]));
    end
    check_registers(port, tenant, "block then span walk, walked");
    expect_order(port, tenant, vtime, '{236, 237});
  endtask

  // A key filed into a bucket after a span walk comes behind the walked
  // entries of that bucket, whatever its key
  task automatic test_walk_filing_order();
    int   port = 0;
    int   tenant = 9;
    tag_t vtime = 32'h0C00_0000;
    tag_t start = vtime - 32'h20;
    tag_t span = vtime + Horizon;

    insert(port, tenant, 290, start, vtime + 32'h10, vtime);
    insert(port, tenant, 291, start, span + 3 * Bucket + 32'h50, vtime);
    insert(port, tenant, 292, start, span + 3 * Bucket + 32'h60, vtime);
    insert(port, tenant, 293, start, span + 5 * Bucket, vtime);
    expect_select(port, tenant, vtime, 1'b0, 1'b1, 290, vtime);
    expect_select(port, tenant, vtime, 1'b0, 1'b1, 291, vtime);
    insert(port, tenant, 294, start, span + 3 * Bucket + 32'h10, vtime);
    check_registers(port, tenant, "filing after a walk");
    expect_order(port, tenant, vtime, '{292, 294, 293});
  endtask

  // A spent select whose passes walk a span list and a block list between
  // its set-asides
  task automatic test_chain_walk();
    int   port = 7;
    int   tenant = 12;
    tag_t vtime = 32'h6000_0000;
    tag_t start = vtime - 32'h20;
    int   nodes[4] = '{770, 771, 772, 773};
    tag_t keys[4] = '{vtime + 32'h10, vtime + Horizon + 2 * Bucket, vtime + Block + 32'h20,
                      vtime + Block + Horizon + 32'h30};
    foreach (nodes[index]) begin
      insert(port, tenant, nodes[index], start, keys[index], vtime);
      set_allocated(port, nodes[index], index == 3);
    end
    check_registers(port, tenant, "walks in a chain, filed");
    spent_select(port, tenant, vtime, 1'b0, '{770, 771, 772, 773}, 1'b1,
                 '{vtime, vtime, vtime, vtime}, 1'b0, "walks in a chain");
    check_registers(port, tenant, "walks in a chain, taken");
  endtask

  // Keys on both sides of a span boundary and of a block boundary
  task automatic test_boundaries();
    int   port = 1;
    tag_t vtime = 32'h0A7E_0000;
    tag_t start = vtime - 32'h20;

    insert(port, 3, 240, start, 32'h0A7E_0010, vtime);
    insert(port, 3, 244, start, 32'h0AC0_0000, vtime);
    insert(port, 3, 241, start, 32'h0A80_0000, vtime);
    insert(port, 3, 243, start, 32'h0ABF_FFFF, vtime);
    insert(port, 3, 242, start, 32'h0A7F_FFFF, vtime);
    insert(port, 3, 246, start, 32'h0A7E_0000, vtime);
    insert(port, 3, 245, start, 32'h0A80_FFFF, vtime);
    check_registers(port, 3, "span boundary, filed");
    expect_order(port, 3, vtime, '{240, 246, 242, 241, 245, 243, 244});

    vtime = 32'h0FFE_0000;
    start = vtime - 32'h20;
    insert(port, 4, 250, start, 32'h0FFE_0010, vtime);
    insert(port, 4, 256, start, 32'h1800_0000, vtime);
    insert(port, 4, 255, start, 32'h17FF_FFFF, vtime);
    insert(port, 4, 251, start, 32'h1000_0000, vtime);
    insert(port, 4, 254, start, 32'h1040_0000, vtime);
    insert(port, 4, 253, start, 32'h103F_FFFF, vtime);
    insert(port, 4, 257, start, 32'h1000_FFFF, vtime);
    insert(port, 4, 252, start, 32'h0FFF_FFFF, vtime);
    check_registers(port, 4, "block boundary, filed");
    expect_select(port, 4, vtime, 1'b0, 1'b1, 250, vtime);
    expect_select(port, 4, vtime, 1'b0, 1'b1, 252, vtime);
    expect_select(port, 4, vtime, 1'b0, 1'b1, 251, vtime);
    check_registers(port, 4, "block boundary, walked");
    expect_order(port, 4, vtime, '{257, 253, 254, 255, 256});
  endtask

  // A base just below 2^32 with keys in the blocks after the wrap, the last
  // of them 16 blocks ahead under the base's own block index. Then wait keys
  // across the wrap, taken by raising the virtual time.
  task automatic test_wrap_blocks();
    int   port = 1;
    tag_t vtime = 32'hFFFE_0000;
    tag_t start = vtime - 32'h20;

    insert(port, 5, 260, start, 32'hFFFE_0010, vtime);
    insert(port, 5, 261, start, 32'h7FF0_0000, vtime);
    insert(port, 5, 262, start, 32'h0000_0010, vtime);
    insert(port, 5, 263, start, 32'hFFFF_FFF0, vtime);
    insert(port, 5, 264, start, 32'h0800_0000, vtime);
    insert(port, 5, 265, start, 32'h003F_0000, vtime);
    insert(port, 5, 266, start, 32'h0040_0000, vtime);
    insert(port, 5, 267, start, 32'h7000_0000, vtime);
    check_registers(port, 5, "wrap, filed");
    expect_order(port, 5, vtime, '{260, 263, 262, 265, 266, 264, 267, 261});

    vtime = 32'hFFF8_0000;
    insert(port, 6, 270, 32'hFFFA_0000, 32'hFFFA_0100, vtime);
    insert(port, 6, 271, 32'h0100_0000, 32'h0100_0100, vtime);
    insert(port, 6, 272, 32'h0900_0000, 32'h0900_0100, vtime);
    insert(port, 6, 273, 32'hFFFF_0000, 32'hFFFF_0100, vtime);
    check_registers(port, 6, "wrap, wait filed");
    expect_select(port, 6, vtime, 1'b1, 1'b1, 270, 32'hFFFA_0000);
    expect_select(port, 6, 32'hFFFA_0000, 1'b1, 1'b1, 273, 32'hFFFF_0000);
    expect_select(port, 6, 32'hFFFF_0000, 1'b1, 1'b1, 271, 32'h0100_0000);
    expect_select(port, 6, 32'h0100_0000, 1'b1, 1'b1, 272, 32'h0900_0000);
    expect_select(port, 6, 32'h0900_0000, 1'b1, 1'b0, 0, 32'h0900_0000);
  endtask

  // Removal of the head, a middle node, the tail and the only node of a span
  // list and of a block list, with an entry in a bucket holding the base
  task automatic test_far_removals();
    int   port = 0;
    int   tenant = 5;
    tag_t vtime = 32'h3000_0000;
    tag_t start = vtime - 32'h20;
    tag_t keys[2] = '{vtime + Horizon + 3 * Bucket, vtime + 2 * Block + 3 * Bucket};
    int   order[$];
    int   removed;
    foreach (keys[kind]) begin
      for (int position = 0; position < 4; position++) begin
        removed = 281 + ((position == 3) ? 0 : position);
        insert(port, tenant, 280, start, vtime + 32'h10, vtime);
        for (int node = 0; node < ((position == 3) ? 1 : 3); node++) begin
          insert(port, tenant, 281 + node, start, keys[kind] + tag_t'(32'h10 * node), vtime);
        end
        remove(port, removed, 1'b1);
        check_registers(port, tenant, $sformatf("far removal %0d of list %0d", position, kind));
        order = '{280};
        for (int node = 0; node < ((position == 3) ? 1 : 3); node++) begin
          if (281 + node != removed) order.push_back(281 + node);
        end
        expect_order(port, tenant, vtime, order);
      end
    end
  endtask

  // Keys on both sides of the tag wrap and of the horizon
  task automatic test_wrap();
    tag_t vtime = 32'hFFF0_0000;
    tag_t keys[7] = '{
        32'hFFF2_0010,
        32'hFFFF_8000,
        32'h0000_4000,
        32'h0031_0000,
        32'h0040_0020,
        32'h0060_0000,
        32'h0120_0000
    };
    int order[7] = '{0, 1, 2, 3, 4, 5, 6};
    int filing[7] = '{0, 6, 3, 5, 1, 4, 2};

    // The first key sets the base in the last span of the tag range, so the
    // keys after the wrap go to the block list of block 0. Its walk files two
    // into buckets and three into span lists.
    foreach (filing[index]) begin
      insert(5, 3, 500 + filing[index], vtime, keys[filing[index]], vtime);
    end
    foreach (order[index]) begin
      expect_select(5, 3, vtime, 1, 1, 500 + order[index], vtime);
    end
    expect_select(5, 3, vtime, 1, 0, 0, vtime);

    // Wait keys across the wrap, selected by raising the virtual time
    insert(5, 4, 521, 32'hFFFE_0000, 32'hFFFF_0000, vtime);
    insert(5, 4, 520, 32'h0002_0000, 32'h0003_0000, vtime);
    insert(5, 4, 522, 32'h00C0_0000, 32'h00C1_0000, vtime);
    expect_select(5, 4, vtime, 1, 1, 521, 32'hFFFE_0000);
    expect_select(5, 4, 32'hFFFE_0000, 1, 1, 520, 32'h0002_0000);
    expect_select(5, 4, 32'h0002_0000, 1, 1, 522, 32'h00C0_0000);
  endtask

  // One insert per port and turn on every port at once
  task automatic test_throughput();
    int       turns = 24;
    int       limit = (turns + 8) * TurnCycles;
    longint   first_cycle;
    cal_op_e  phases                           [3] = '{CAL_INSERT, CAL_REINSERT, CAL_REMOVE};
    request_t request;
    offer_gaps = 1'b0;
    foreach (phases[phase]) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int node = 0; node < turns; node++) begin
          request = make(
              phases[phase],
              port,
              11 + phase,
              600 + node,
              32'h10 * node,
              32'h5000_0000 + node * 32'h3_0000 - phase * 32'h10_0000,
              32'h0
          );
          pending[port].push_back(request);
        end
      end
      first_cycle = cycle;
      drain();
      checks++;
      if (cycle - first_cycle > longint'(limit)) begin
        error($sformatf("%0d operations per port took %0d cycles", turns, cycle - first_cycle));
      end
    end
    offer_gaps = 1'b1;
  endtask

  // Inserts and selects of one node, alternating, one port at a time. Each
  // pair must take two turns of the port. A far wait entry checks that a
  // select whose wait calendar holds nothing due takes no move step.
  task automatic test_select_rate(bit with_wait);
    int       pairs = 24;
    int       limit = (2 * pairs + 4) * TurnCycles;
    longint   first_cycle;
    longint   slowest;
    string    label;
    tag_t     vtime;
    request_t request;
    slowest = 0;
    offer_gaps = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      vtime = 32'h2000_0000 + tag_t'(port) * 32'h0100_0000;
      if (with_wait) begin
        insert(port, 12, 900, vtime + 4 * Bucket, vtime + 5 * Bucket, vtime);
      end
      drain();
      for (int pair = 0; pair < pairs; pair++) begin
        request = make(
            CAL_INSERT,
            port,
            12,
            910 + pair % 3,
            vtime - 32'h100,
            vtime + tag_t'(pair) * 32'h40,
            vtime,
            1'b0
        );
        pending[port].push_back(request);
        request = make(CAL_SELECT, port, 12, 0, '0, '0, vtime, 1'b0);
        pending[port].push_back(request);
      end
      first_cycle = cycle;
      while (completed[port] < issued[port] + pending[port].size()) @(posedge clk);
      if (cycle - first_cycle > slowest) slowest = cycle - first_cycle;
      checks++;
      if (cycle - first_cycle > longint'(limit)) begin
        error($sformatf(
              "port %0d took %0d cycles for %0d insert and select pairs",
              port,
              cycle - first_cycle,
              pairs
              ));
      end
      remove(port, 900, with_wait);
    end
    label = with_wait ? "select rate with a wait entry" : "select rate";
    $display("%s: %0d pairs in at most %0d cycles a port (limit %0d)", label, pairs, slowest,
             limit);
    offer_gaps = 1'b1;
  endtask

  // A select of port 3 walks a long span list while every other port runs
  // insert and select pairs. The pairs must keep their rate of two turns.
  task automatic test_independent_ports();
    int       pairs = 12;
    int       walked = 30;
    int       limit = (2 * pairs + 4) * TurnCycles;
    int       slow_port = 3;
    tag_t     vtime = 32'h4000_0000;
    longint   first_cycle;
    longint   finished                             [PORTS];
    request_t request;
    bit       busy;

    insert(slow_port, 13, 800, vtime, vtime + 32'h10, vtime);
    for (int node = 0; node < walked; node++) begin
      insert(slow_port, 13, 801 + node, vtime, vtime + 2 * Horizon + tag_t'(node) * Bucket, vtime);
    end
    drain();

    offer_gaps = 1'b0;
    for (int select = 0; select < 3; select++) begin
      pending[slow_port].push_back(make(CAL_SELECT, slow_port, 13, 0, '0, '0, vtime, 1'b0));
    end
    for (int port = 0; port < PORTS; port++) begin
      if (port == slow_port) continue;
      for (int pair = 0; pair < pairs; pair++) begin
        request = make(
            CAL_INSERT,
            port,
            14,
            820 + pair % 3,
            vtime - 32'h100,
            vtime + tag_t'(pair) * 32'h40,
            vtime,
            1'b0
        );
        pending[port].push_back(request);
        pending[port].push_back(make(CAL_SELECT, port, 14, 0, '0, '0, vtime, 1'b0));
      end
    end
    first_cycle = cycle;
    foreach (finished[port]) finished[port] = 0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (finished[port] == 0 && pending[port].size() == 0 && !offer_valid[port] &&
            expected[port].size() == 0) begin
          finished[port] = cycle - first_cycle;
        end
        busy |= (finished[port] == 0);
      end
    end while (busy);
    for (int port = 0; port < PORTS; port++) begin
      if (port == slow_port) continue;
      checks++;
      if (finished[port] > longint'(limit)) begin
        error($sformatf(
              "port %0d took %0d cycles for %0d pairs beside a walking select",
              port,
              finished[port],
              pairs
              ));
      end
    end
    checks++;
    if (finished[slow_port] < finished[0] + longint'(TurnCycles)) begin
      error($sformatf(
            "the walking select of port %0d ended after %0d cycles, before the pairs",
            slow_port,
            finished[slow_port]
            ));
    end
    $display("independent ports: pairs done in %0d cycles (limit %0d), walking select in %0d",
             finished[0], limit, finished[slow_port]);
    offer_gaps = 1'b1;
  endtask

  // Several set-asides in a row, then an entry that holds an allocation, and
  // a chain that ends empty. Each link needs only its pop, so each answer
  // comes one turn after the one before.
  task automatic test_chain_asides();
    tag_t vtime = 32'h7000_0000;
    for (int node = 0; node < 5; node++) begin
      insert(7, 10, 740 + node, vtime - 32'h20, vtime + 32'h10 * node, vtime);
      set_allocated(7, 740 + node, node == 3);
    end
    spent_select(7, 10, vtime, 1'b0, '{740, 741, 742, 743}, 1'b1, '{vtime, vtime, vtime, vtime},
                 1'b1, "asides in a row");
    spent_select(7, 10, vtime, 1'b0, '{744}, 1'b0, '{vtime, vtime}, 1'b1, "chain to empty");
    for (int node = 0; node < 3; node++) begin
      insert(7, 10, 745 + node, vtime - 32'h20, vtime + 2 * Bucket + 32'h10 * node, vtime);
    end
    spent_select(7, 10, vtime, 1'b1, '{745, 746, 747}, 1'b0, '{vtime, vtime, vtime, vtime}, 1'b1,
                 "longer chain to empty");
    // A select without the spent flag takes an entry whatever its flag
    insert(7, 10, 748, vtime - 32'h20, vtime + 32'h10, vtime);
    expect_select(7, 10, vtime, 1'b0, 1'b1, 748, vtime);
  endtask

  // Ready calendar empty, so each link raises the virtual time to the next
  // wait entry
  task automatic test_chain_raise();
    tag_t vtime = 32'h7400_0000;
    tag_t start[3];
    foreach (start[node]) begin
      start[node] = vtime + (10 + 10 * node) * Bucket + 5;
      insert(7, 15, 750 + node, start[node], start[node] + Bucket, vtime);
      set_allocated(7, 750 + node, node == 2);
    end
    spent_select(7, 15, vtime, 1'b1, '{750, 751, 752}, 1'b1, '{start[0], start[1], start[2]},
                 1'b0, "chain with raises");
    // Without a raise the entry that is due is set aside and the rest wait
    insert(7, 15, 753, vtime + 32'h100, vtime + Bucket, vtime);
    insert(7, 15, 754, vtime + 5 * Bucket, vtime + 6 * Bucket, vtime);
    set_allocated(7, 754, 1'b1);
    spent_select(7, 15, vtime + 32'h200, 1'b0, '{753}, 1'b0, '{vtime + 32'h200, vtime + 32'h200},
                 1'b0, "chain ends before a wait entry");
    expect_select(7, 15, vtime + 5 * Bucket, 1'b0, 1'b1, 754, vtime + 5 * Bucket);
  endtask

  // An insert of the tenant and a spent select queued together. The select
  // is planned in the turn of the insert, and the inserted entry, filed
  // behind the base, is the first one set aside.
  task automatic test_chain_behind_insert();
    tag_t     vtime = 32'h7800_0000;
    int       first;
    request_t request;
    insert(7, 6, 760, vtime - 32'h20, vtime + Bucket + 32'h40, vtime);
    insert(7, 6, 761, vtime - 32'h20, vtime + Bucket + 32'h50, vtime);
    set_allocated(7, 760, 1'b0);
    set_allocated(7, 761, 1'b1);
    set_allocated(7, 762, 1'b0);
    drain();
    offer_gaps = 1'b0;
    first = answers[7].size();
    request = make(CAL_INSERT, 7, 6, 762, vtime - 32'h20, vtime + 32'h10, vtime);
    pending[7].push_back(request);
    request = make(CAL_SELECT, 7, 6, 0, '0, '0, vtime, 1'b0, 1'b1);
    pending[7].push_back(request);
    drain();
    offer_gaps = 1'b1;
    checks++;
    if (answers[7].size() - first != 4 || answers[7][first].response.op != CAL_INSERT) begin
      error("insert and chain gave the wrong answers");
    end else begin
      check_chain(7, first + 1, '{762, 760, 761}, 1'b1, '{vtime, vtime, vtime}, 1'b1,
                  "chain behind an insert");
      checks++;
      if (answers[7][first+1].cycle - answers[7][first].cycle != longint'(TurnCycles)) begin
        error($sformatf("first set-aside came %0d cycles after the insert",
                        answers[7][first+1].cycle - answers[7][first].cycle));
      end
    end
  endtask

  // Selects of one tenant that must take the T-CONTs in the order given
  // and then find the ready calendar empty
  task automatic expect_order(int port, int tenant, tag_t vtime, int order[$]);
    foreach (order[index]) begin
      expect_select(port, tenant, vtime, 1'b0, 1'b1, order[index], vtime);
    end
    expect_select(port, tenant, vtime, 1'b0, 1'b0, 0, vtime);
  endtask

  // Late inserts put the node at the head of the ready late list whatever
  // its keys: into an empty calendar, which takes its base from the key,
  // ahead of entries filed behind the base, with keys ahead of the base and
  // beyond the horizon, several in a row, and beside occupied buckets, span
  // lists and block lists
  task automatic test_late_insert();
    int   port = 6;
    tag_t vtime = 32'h4800_0000;
    tag_t ahead = vtime + 3 * Bucket;
    tag_t start = vtime - 32'h20;
    ccd_calendar_pkg::cal_state_t state;

    late_insert(port, 0, 980, ahead, vtime + 2 * Bucket + 32'h10, vtime);
    check_registers(port, 0, "late insert into an empty calendar");
    state = u_dut.u_state.tenant_state[port][0][ccd_calendar_pkg::CAL_SEL_READY];
    checks++;
    if (!state.late || state.map != '0 || state.spans != '0 || state.blocks != '0 ||
        state.base != ccd_calendar_pkg::BASE_W'((vtime + 2 * Bucket) >> BUCKET_SHIFT)) begin
      error($sformatf("late insert into an empty calendar left late %0d map %h base %h",
                      state.late, state.map, state.base));
    end
    expect_order(port, 0, vtime, '{980});

    insert(port, 1, 984, start, vtime + 2 * Bucket, vtime);
    insert(port, 1, 985, start, vtime, vtime);
    insert(port, 1, 986, start, vtime + Bucket, vtime);
    late_insert(port, 1, 987, start, vtime + Bucket + 32'h40, vtime);
    check_registers(port, 1, "late insert ahead of late entries");
    expect_order(port, 1, vtime, '{987, 985, 986, 984});

    insert(port, 2, 988, start, vtime + 32'h10, vtime);
    late_insert(port, 2, 989, ahead, vtime + 3 * Horizon, vtime);
    late_insert(port, 2, 990, start, vtime + 3 * Bucket, vtime);
    check_registers(port, 2, "late inserts ahead of the base");
    expect_order(port, 2, vtime, '{990, 989, 988});

    for (int node = 0; node < 4; node++) begin
      late_insert(port, 3, 991 + node, start, vtime + tag_t'(node) * Bucket, vtime);
    end
    expect_order(port, 3, vtime, '{994, 993, 992, 991});

    insert(port, 4, 995, start, vtime + 32'h10, vtime);
    insert(port, 4, 996, start, vtime + 2 * Bucket, vtime);
    insert(port, 4, 997, start, vtime + Horizon + 3 * Bucket, vtime);
    insert(port, 4, 998, start, vtime - 2 * Bucket, vtime);
    late_insert(port, 4, 999, start, vtime + 4 * Bucket, vtime);
    check_registers(port, 4, "late insert beside buckets and a span list");
    expect_order(port, 4, vtime, '{999, 998, 995, 996, 997});

    insert(port, 6, 1005, start, vtime + 32'h10, vtime);
    insert(port, 6, 1006, start, vtime + Horizon + 32'h20, vtime);
    insert(port, 6, 1007, start, vtime + 2 * Block, vtime);
    late_insert(port, 6, 1008, start, vtime + 3 * Block, vtime);
    check_registers(port, 6, "late insert beside span and block lists");
    expect_order(port, 6, vtime, '{1008, 1005, 1006, 1007});

    // Buckets empty, span and block lists occupied
    insert(port, 7, 1009, start, vtime + 32'h10, vtime);
    insert(port, 7, 1010, start, vtime + Horizon + 5 * Bucket, vtime);
    insert(port, 7, 1011, start, vtime + Block + 32'h30, vtime);
    remove(port, 1009, 1'b1);
    late_insert(port, 7, 1012, start, vtime + 5 * Bucket, vtime);
    late_insert(port, 7, 1013, start, vtime - 3 * Bucket, vtime);
    check_registers(port, 7, "late inserts beside span and block lists alone");
    expect_order(port, 7, vtime, '{1013, 1012, 1010, 1011});
  endtask

  // Reinserts of the head, a middle node and the tail of a late list keep
  // their places whatever their new finish keys, and take the new keys. A
  // late node whose new start key is after v[t] moves to the wait calendar.
  task automatic test_late_keep();
    int   port = 6;
    int   tenant = 5;
    tag_t vtime = 32'h4C00_0000;
    tag_t start = vtime - 32'h20;
    tag_t later = vtime + 3 * Bucket;

    insert(port, tenant, 1000, start, vtime + 32'h10, vtime);
    insert(port, tenant, 1001, start, vtime - Bucket, vtime);
    insert(port, tenant, 1002, start, vtime - 2 * Bucket, vtime);
    insert(port, tenant, 1003, start, vtime - 3 * Bucket, vtime);
    late_insert(port, tenant, 1004, start, vtime + Bucket, vtime);
    reinsert(port, tenant, 1004, start - 1, vtime + 5 * Bucket, vtime);
    reinsert(port, tenant, 1002, start - 2, vtime + 2 * Horizon, vtime);
    reinsert(port, tenant, 1003, start - 3, vtime - 10 * Bucket, vtime);
    check_registers(port, tenant, "late reinserts kept");
    reinsert(port, tenant, 1001, later, later + Bucket, vtime);
    check_registers(port, tenant, "late node moved to wait");
    expect_order(port, tenant, vtime, '{1004, 1002, 1003, 1000});
    expect_select(port, tenant, later, 1'b0, 1'b1, 1001, later);
  endtask

  // Calendar registers of both calendars of a tenant against the model. The
  // base of an empty calendar is not compared, because it is set again by the
  // next insert.
  function automatic void check_registers(int port, int tenant, string label);
    ccd_calendar_pkg::cal_state_t state;
    string                        name;
    for (int calendar = 0; calendar < 2; calendar++) begin
      state = u_dut.u_state.tenant_state[port][tenant][calendar];
      name  = $sformatf("%s tenant %0d calendar %0d", label, tenant, calendar);
      check_field({name, " map"}, port, longint'(state.map),
                  longint'(model.bucket_map(port, tenant, calendar)));
      check_field({name, " spans"}, port, longint'(state.spans),
                  longint'(model.span_map(port, tenant, calendar)));
      check_field({name, " blocks"}, port, longint'(state.blocks),
                  longint'(model.block_map(port, tenant, calendar)));
      check_field({name, " late"}, port, longint'(state.late),
                  longint'(model.late_list[port][tenant][calendar].size() != 0));
      if (!model.empty(port, tenant, calendar)) begin
        check_field({name, " base"}, port, longint'(state.base),
                    longint'(model.base[port][tenant][calendar][TAG_W-1:BUCKET_SHIFT]));
      end
    end
    check_field($sformatf("%s tenant %0d occupied", label, tenant), port,
                longint'(cal_tcs_occupied[port][tenant]), longint'(model.occupied(port, tenant)));
  endfunction

  // Lists of a move case
  typedef enum int {
    MOVE_BUCKET,
    MOVE_LATE,
    MOVE_SPAN,
    MOVE_BLOCK
  } move_list_e;

  // Position of the moved node in its list. Alone means that the node is
  // the only entry of its whole calendar, which the move leaves empty.
  typedef enum int {
    MOVE_HEAD,
    MOVE_MIDDLE,
    MOVE_TAIL,
    MOVE_ONLY,
    MOVE_ALONE
  } move_position_e;

  // A node of tenant 14 moves to tenant 15 with one insert. Tenant 14 holds
  // the node in a bucket, its late list, a span list or a block list, with
  // or without neighbours there. Tenant 15 is empty, or holds one entry Y in
  // the list that has the same list number as the old one, and the node is
  // keyed to follow Y there. With into_wait set the node goes to the wait
  // calendar of tenant 15, which holds Y in the same bucket in both
  // calendars. Both tenants are then emptied by selects whose order is
  // worked out here and compared on top of the model.
  task automatic test_move_case(move_list_e kind, move_position_e position, bit target_empty,
                                bit into_wait = 1'b0);
    int   port = 5;
    int   from = 14;
    int   to = 15;
    int   first_node = 960;
    int   anchor = 970;
    int   other = 971;
    int   blocker = 972;
    int   other_wait = 973;
    tag_t vtime = 32'h3800_0000;
    tag_t start = vtime - 32'h20;
    tag_t base_key = vtime + 5 * Bucket;
    tag_t late_key = vtime + 2 * Bucket;
    tag_t span_key = base_key + Horizon + 3 * Bucket;
    tag_t block_key = base_key + 2 * Block;
    tag_t list_key;
    tag_t new_start;
    tag_t new_finish;
    int   nodes;
    int   moved;
    int   left_order[$];
    int   to_order[$];
    cal_resp_t response;
    string label;

    label = $sformatf("move %s %s into %s%s", kind.name(), position.name(),
                      target_empty ? "an empty calendar" : "the same list",
                      into_wait ? ", wait" : "");
    nodes = (position inside {MOVE_ONLY, MOVE_ALONE}) ? 1 : 3;
    moved = first_node + ((position == MOVE_MIDDLE) ? 1 : (position == MOVE_TAIL) ? 2 : 0);
    unique case (kind)
      MOVE_LATE:     list_key = late_key;
      MOVE_SPAN:     list_key = span_key;
      MOVE_BLOCK:    list_key = block_key;
      default:       list_key = base_key;
    endcase

    // Old tenant. A late, span or block list needs an entry in a bucket to
    // hold the base, and a bucket list gets one in bucket 7 unless the node is
    // alone.
    if (kind != MOVE_BUCKET) begin
      insert(port, from, anchor, start, base_key + 32'h10, vtime);
    end
    for (int node = 0; node < nodes; node++) begin
      insert(port, from, first_node + node, start, list_key + tag_t'(32'h10 * node), vtime);
    end
    if (kind == MOVE_BUCKET && position != MOVE_ALONE) begin
      insert(port, from, anchor, start, vtime + 7 * Bucket + 32'h10, vtime);
    end

    // New tenant, holding Y alone in the list that matches the old one. A
    // late, span or block list is left alone by removing the entry that set
    // the base.
    if (!target_empty) begin
      unique case (kind)
        MOVE_LATE: begin
          insert(port, to, blocker, start, vtime + 8 * Bucket, vtime);
          insert(port, to, other, start, late_key + 32'h80, vtime);
          remove(port, blocker, 1'b1);
        end
        MOVE_SPAN, MOVE_BLOCK: begin
          insert(port, to, blocker, start, base_key, vtime);
          insert(port, to, other, start, list_key + 32'h80, vtime);
          remove(port, blocker, 1'b1);
        end
        default: begin
          insert(port, to, other, start, base_key + 32'h80, vtime);
          if (into_wait) begin
            insert(port, to, other_wait, vtime + 5 * Bucket + 32'h40, base_key + 32'h200, vtime);
          end
        end
      endcase
    end
    check_registers(port, from, {label, ", before"});
    check_registers(port, to, {label, ", before"});

    // The move
    if (into_wait) begin
      new_start  = vtime + 5 * Bucket + 32'h50;
      new_finish = base_key + 32'h300;
    end else begin
      new_start  = start;
      new_finish = target_empty ? vtime + 9 * Bucket + 32'h40 : list_key + 32'h90;
    end
    run(make(CAL_INSERT, port, to, moved, new_start, new_finish, vtime), response);
    checks++;
    if (!response.found || int'(response.tenant) != to) begin
      error($sformatf("%s: insert answered found %0d tenant %0d", label, response.found,
                      response.tenant));
    end
    check_registers(port, from, {label, ", after"});
    check_registers(port, to, {label, ", after"});

    // Old tenant: late entries first, then the buckets from the base, then the
    // span and block lists, each list in filing order
    if (kind inside {MOVE_SPAN, MOVE_BLOCK}) left_order.push_back(anchor);
    for (int node = 0; node < nodes; node++) begin
      if (first_node + node != moved) left_order.push_back(first_node + node);
    end
    if (!(kind inside {MOVE_SPAN, MOVE_BLOCK}) && position != MOVE_ALONE) begin
      left_order.push_back(anchor);
    end
    foreach (left_order[index]) begin
      expect_select(port, from, vtime, 1'b1, 1'b1, left_order[index], vtime);
    end
    expect_select(port, from, vtime, 1'b1, 1'b0, 0, vtime);
    check_registers(port, from, {label, ", drained"});

    // New tenant: Y ahead of the node. In the wait case the node and the
    // wait Y come to the ready calendar when v[t] reaches them.
    if (into_wait) begin
      expect_select(port, to, vtime, 1'b0, 1'b1, other, vtime);
      to_order = '{other_wait, moved};
      foreach (to_order[index]) begin
        expect_select(port, to, vtime + 6 * Bucket, 1'b0, 1'b1, to_order[index],
                      vtime + 6 * Bucket);
      end
      expect_select(port, to, vtime + 6 * Bucket, 1'b1, 1'b0, 0, vtime + 6 * Bucket);
    end else begin
      if (!target_empty) to_order.push_back(other);
      to_order.push_back(moved);
      foreach (to_order[index]) begin
        expect_select(port, to, vtime, 1'b1, 1'b1, to_order[index], vtime);
      end
      expect_select(port, to, vtime, 1'b1, 1'b0, 0, vtime);
    end
    check_registers(port, to, {label, ", drained"});
  endtask

  // Every position of every list into both kinds of target calendar
  task automatic test_moves();
    int first_checks = checks;
    int first_errors = errors;
    move_list_e     kinds[4] = '{MOVE_BUCKET, MOVE_LATE, MOVE_SPAN, MOVE_BLOCK};
    move_position_e positions[4] = '{MOVE_HEAD, MOVE_MIDDLE, MOVE_TAIL, MOVE_ONLY};
    foreach (kinds[kind]) begin
      foreach (positions[position]) begin
        test_move_case(kinds[kind], positions[position], 1'b1);
        test_move_case(kinds[kind], positions[position], 1'b0);
      end
    end
    test_move_case(MOVE_BUCKET, MOVE_ALONE, 1'b1);
    test_move_case(MOVE_BUCKET, MOVE_ALONE, 1'b0);
    test_move_case(MOVE_BUCKET, MOVE_MIDDLE, 1'b0, 1'b1);
    test_move_case(MOVE_BUCKET, MOVE_ALONE, 1'b0, 1'b1);
    $display("tenant moves: 36 cases, %0d checks, %0d errors", checks - first_checks,
             errors - first_errors);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int          operations;
    longint      init_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operations)) operations = OPERATIONS;
    void'($urandom(seed));
    $display("ccd_calendar_tb seed=%0d operations=%0d", seed, operations);

    model = new();
    watchdog_cycles = 250_000 + 20 * longint'(operations);
    random_left = 0;
    tcs_cal_req_valid = '0;
    tcs_cal_req = '0;
    tcs_cal_req_may_raise = '0;
    pck_cal_tcont_has = '0;
    foreach (allocated_percent[port]) allocated_percent[port] = 40;
    most_queued_ports = 0;
    least_margin = 1 << 30;
    foreach (final_wheel[port]) final_wheel[port] = -1;
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < PoolSize; index++) begin
        pool[port][index] = (index == 0) ?
            0 : (index == 1) ? TCONTS - 1 : $urandom_range(TCONTS - 1, 0);
      end
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        tenant_vtime[port][tenant] = (port < 4) ? 32'hFF80_0000 + tag_t'(port) * Horizon :
            $urandom();
      end
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    init_cycles = cycle;
    while (!cal_seq_init_done) @(posedge clk);
    init_cycles = cycle - init_cycles;
    checks++;
    if (init_cycles > longint'(InitCyclesMax))
      error($sformatf("initialization took %0d cycles", init_cycles));

    test_empty();
    test_remove_positions();
    test_wait_bucket();
    test_wait_partial();
    test_raise();
    test_behind();
    test_same_list();
    test_late_reinsert();
    test_late_insert();
    test_late_keep();
    test_moved_base();
    test_wait_late();
    test_riding_bucket();
    test_riding_empty();
    test_riding_late();
    test_riding_chain();
    test_span_order();
    test_span_walk();
    test_span_walk_base();
    test_own_block();
    test_own_block_low();
    test_block_then_span();
    test_walk_filing_order();
    test_boundaries();
    test_wrap();
    test_wrap_blocks();
    test_far_removals();
    test_throughput();
    test_select_rate(1'b0);
    test_select_rate(1'b1);
    test_independent_ports();
    test_chain_asides();
    test_chain_raise();
    test_chain_behind_insert();
    test_chain_walk();
    test_moves();
    foreach (spike_turns[kind]) test_walk_spike(spike_e'(kind), spike_turns[kind], spike_limit[kind]);
    drain();
    $display("directed cases done in %0d cycles, %0d checks, %0d errors, %0d base moves of 16 blocks",
             cycle, checks, errors, model.own_block_walks);
    foreach (spike_turns[kind]) begin
      $display("walk spike: %0d equal keys, %s, the walking select answered in turn %0d, limit %0d",
               SpikeNodes, spike_e'(kind), spike_turns[kind], spike_limit[kind]);
    end

    // Keys of the random stream stay well inside half the tag range of every
    // base, so that a key wrapped past it would show as one too far away
    directed_span_walks   = model.span_walks;
    directed_block_walks  = model.block_walks;
    directed_block_filed  = model.block_filed;
    model.farthest_key    = 0;
    flags_random = 1'b1;
    random_left = operations;
    drain();
    checks++;
    if (model.farthest_key >= RandomReach) begin
      error($sformatf("a random key was filed %h from its base, at or beyond %h",
                      model.farthest_key, RandomReach));
    end

    for (int port = 0; port < PORTS; port++) begin
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        check_field("final occupied", port, longint'(cal_tcs_occupied[port][tenant]),
                    longint'(model.occupied(port, tenant)));
      end
    end

    $display("offers refused while not ready: %0d", refused_offers);
    $display("most ports with two requests queued at once: %0d", most_queued_ports);
    $display("responses: insert %0d remove %0d reinsert %0d select %0d (%0d found, %0d empty)",
             responses_by_op[CAL_INSERT], responses_by_op[CAL_REMOVE],
             responses_by_op[CAL_REINSERT], responses_by_op[CAL_SELECT], found_selects,
             empty_selects);
    $display("model: %0d span list filings, %0d block list filings, %0d late filings",
             model.span_filed, model.block_filed, model.late_filed);
    $display("model: %0d span walks and %0d block walks in the random stream, %0d entries walked",
             model.span_walks - directed_span_walks, model.block_walks - directed_block_walks,
             model.walked_entries);
    $display("model: farthest random key %h from its base", model.farthest_key);
    $display("model: %0d wait moves, %0d raises", model.wait_moves, model.vtime_raises);
    $display("steps: %0d with a base move, %0d with a wait check, %0d moves by a riding check",
             based_steps, checked_steps, riding_moves);
    $display("late lists: %0d heads taken, %0d checks of a late wait head, %0d reinserts kept",
             late_heads, late_checks, late_keeps);
    $display("late lists: %0d late inserts (%0d ahead of an entry, %0d in the random stream)",
             late_inserts, late_prepends, late_random);
    $display("set-asides: %0d answers, %0d chains with one or more, %0d of them ended empty, longest %0d",
             aside_answers, chains_aside, chains_empty, longest_chain);
    $display("tenant moves: %0d unlinked from another tenant, %0d into a list of that number,",
             cross_moves, cross_same_lists);
    $display("tenant moves: %0d in the random stream", random_moves);
    $display("turn limits: %0d answers checked, least margin %0d, most turns %0d (%0d with a walk)",
             bound_checks, least_margin, most_turns, most_walked_turns);
    $display("registers: %0d tenants compared after a final answer", register_checks);
    if (errors == 0 && model.rule_errors == 0 && checks > 8 * operations &&
        model.walked_entries > 0 && refused_offers > 0 && model.own_block_walks > 1 &&
        model.span_walks > directed_span_walks && model.block_walks > directed_block_walks &&
        model.block_filed > directed_block_filed && bound_checks > 0 && register_checks > 0 &&
        model.late_filed > 0 && late_heads > 0 && late_checks > 0 &&
        late_keeps > 0 && late_prepends > 0 && late_random > 0 && model.vtime_raises > 0 && most_queued_ports > 1 &&
        based_steps > 0 && checked_steps > 0 && riding_moves > 0 && chains_aside > 0 &&
        chains_empty > 0 && chains_aside > chains_empty && longest_chain > 2 &&
        cross_same_lists > 0 && random_moves > 0) begin
      $display("TEST PASSED: %0d checks in %0d cycles", checks, cycle);
    end else begin
      $display("ERROR: %0d errors, %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
