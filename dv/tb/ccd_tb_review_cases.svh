// ============================================================================
// ccd_tb_review_cases.svh  Directed scheduler cases from the design review
// ============================================================================

  // ==========================================================================
  // Common tasks
  // ==========================================================================

  // Words of each T-CONT in each map as transferred, by frame * TCONTS + T-CONT,
  // and the frames of the maps that ended in an abort record
  int review_words  [PORTS][int];
  bit review_aborted[PORTS][int];

  function automatic int review_tcont_words(int p, int frame, int i);
    int key;
    key = frame * TCONTS + i;
    return review_words[p].exists(key) ? review_words[p][key] : 0;
  endfunction

  task automatic review_watch();
    fork
      forever begin
        @(posedge ccd_tb_top.clk);
        if (ccd_tb_top.rst_n && ccd_tb_top.m_axis_grant_tvalid && ccd_tb_top.m_axis_grant_tready)
        begin
          grant_rec_t rec;
          int p, key;
          rec = grant_rec_t'(ccd_tb_top.m_axis_grant_tdata);
          p   = int'(ccd_tb_top.m_axis_grant_tid);
          if (rec.kind == GRANT_ALLOC) begin
            key = int'(ccd_tb_top.m_axis_grant_tuser) * TCONTS + int'(rec.tcont);
            if (review_words[p].exists(key)) review_words[p][key] += int'(rec.size);
            else review_words[p][key] = int'(rec.size);
          end
          if (rec.kind == GRANT_ABORT) review_aborted[p][int'(ccd_tb_top.m_axis_grant_tuser)] = 1'b1;
        end
      end
    join_none
  endtask

  // Every surplus T-CONT of a lightly loaded port gets its whole non-assured
  // rate in every map from frame first on. With total demand under the room
  // of the frame the surplus phase ends only when no tenant is a candidate,
  // so each T-CONT is served until it leaves the scheduler, and with a
  // backlogged queue its bucket holds exactly one rate at every build once
  // the first served map has drained the two rates it saved up.
  function automatic void review_full_service(int p, int first, output int maps, output int short);
    ccd_port_cfg c;
    int          last;
    maps  = 0;
    short = 0;
    last  = ccd_tb_top.u_checker.last_done_frame[p];
    for (int f = first; frame_diff(f, last) <= 0; f++) begin
      c = mirror.at_frame(p, f);
      maps++;
      for (int i = 0; i < TCONTS; i++) begin
        int want, got;
        if (!c.serves(i) || c.tcont[i].nonassured < MIN_GRANT) continue;
        want = int'(c.tcont[i].nonassured);
        got  = review_tcont_words(p, f, i);
        if (got != want) begin
          short++;
          if (short <= 10)
            fail($sformatf(
                 "port %0d frame %0d T-CONT %0d granted %0d words, its whole non-assured rate %0d expected",
                 p,
                 f,
                 i,
                 got,
                 want
                 ));
        end
      end
    end
  endfunction

  // ==========================================================================
  // review_select_wait
  // ==========================================================================

  localparam int ReviewTenants = 5;
  localparam int ReviewMembers = 8;
  localparam int ReviewRoom = 6000;
  localparam int ReviewFixedFirst = 200;
  localparam int ReviewFixed = 8;

  // Fixed grants on T-CONTs of their own that leave about room words to the
  // surplus phase. Rounds far shorter than 1,024 words over a whole frame
  // make builds miss the deadline, which would stop the model comparison.
  function automatic void review_fixed_load(ccd_port_cfg c, int room);
    int fixed;
    fixed = (FRAME_WORDS - room) / ReviewFixed / MIN_GRANT * MIN_GRANT;
    for (int n = 0; n < ReviewFixed; n++) begin
      int i;
      i                    = ReviewFixedFirst + n;
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].tenant    = 4'(TENANTS - 1);
      c.tcont[i].onu       = 8'(i);
      c.tcont[i].fixed     = 16'(fixed);
    end
  endfunction

  // Ports 0 to 3: each of five tenants holds a weight-one T-CONT A and a
  // heavy T-CONT B. B's first round sends it to the wait calendar just ahead
  // of v[t], A's round at the shared weight files A a whole horizon ahead of
  // v[t], and B runs out of words a round or two later. The take after B
  // leaves the scheduler has no current T-CONT, so v[t] must be raised to
  // A's start tag and A served the rest of its rate. Ports 4 to 7 mix five
  // weights in a tenant, where the same raise is made when the heavier
  // T-CONTs have drained. Every port is loaded below half the frame, which
  // the full-service check relies on.
  function automatic ccd_port_cfg review_select_wait_plan(int p);
    int a_weight[4], a_words[4], b_weight[4], b_words[4], round[4], mix_round[4], mix_weight[5];
    ccd_port_cfg c;
    a_weight   = '{1, 1, 2, 1};
    a_words    = '{1100, 1500, 1100, 600};
    b_weight   = '{64, 64, 48, 64};
    b_words    = '{2100, 2000, 2100, 1800};
    round      = '{1024, 1024, 1024, 512};
    mix_round  = '{256, 128, 512, 192};
    mix_weight = '{1, 2, 5, 16, 64};
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    for (int t = 0; t < ReviewTenants; t++) begin
      for (int m = 0; m < ((p < 4) ? 2 : 5); m++) begin
        int i;
        i                     = ReviewMembers * t + m;
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = 1'b1;
        c.tcont[i].tenant     = 4'(t);
        c.tcont[i].onu        = 8'(i);
        c.tcont[i].besteffort = 16'd0;
        if (p < 4) begin
          c.tcont[i].weight_na  = 6'(((m == 0) ? a_weight[p] : b_weight[p]) - 1);
          c.tcont[i].nonassured = 16'((m == 0) ? a_words[p] : b_words[p]);
        end else begin
          c.tcont[i].weight_na  = 6'(mix_weight[m] - 1);
          c.tcont[i].nonassured = 16'(500 + 100 * m);
        end
      end
    end
    c.port.max_alloc = 16'((p < 4) ? round[p] : mix_round[p-4]);
    return c;
  endfunction

  task automatic review_select_wait(output int min_maps);
    int n, maps, short, total_maps, total_short, a_maps;
    int first[PORTS];
    longint a_words;
    n = frames(12, 10);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = review_select_wait_plan(p);
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    review_watch();
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    for (int p = 0; p < PORTS; p++) first[p] = count(p) + 4;
    wait_all_frames(n, '1);
    quiesce();

    // Model comparison is made by the map checker. Here, independently, the
    // whole rate of every T-CONT in every map, and A's words on ports 0 to 3.
    total_maps  = 0;
    total_short = 0;
    a_maps      = 0;
    a_words     = 0;
    for (int p = 0; p < PORTS; p++) begin
      review_full_service(p, first[p], maps, short);
      total_maps += maps;
      total_short += short;
      if (p >= 4) continue;
      for (int f = first[p]; frame_diff(f, ccd_tb_top.u_checker.last_done_frame[p]) <= 0; f++)
      for (int t = 0; t < ReviewTenants; t++) begin
        int w;
        w = review_tcont_words(p, f, ReviewMembers * t);
        a_words += w;
        if (w > 0) a_maps++;
      end
    end
    $display(
        "FIGURE review_select_wait: %0d maps judged, %0d T-CONT maps short of the whole rate, weight-one T-CONTs served in %0d tenant maps with %0d words",
        total_maps, total_short, a_maps, a_words);
    if (total_maps < PORTS * (n - 8)) fail($sformatf("only %0d maps judged", total_maps));
    if (total_short > 0)
      fail($sformatf("%0d T-CONT maps short of the whole non-assured rate", total_short));
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // review_select_order
  // ==========================================================================

  // Heavy T-CONTs among light ones, all backlogged past the room that fixed
  // grants leave. A light T-CONT just served sits far ahead in the wait
  // calendar and holds its base, so a heavy T-CONT ending its round just
  // ahead of v[t] is filed at the head of that base, while other light
  // T-CONTs wait in the ready calendar with late finish tags. Once v[t]
  // passes the heavy T-CONT's start tag, the next select must move it to
  // the ready calendar, where its early finish tag puts it first.
  function automatic ccd_port_cfg review_select_order_plan(int p);
    int round[PORTS], tenants[PORTS], members[PORTS], weight[PORTS][ReviewMembers];
    ccd_port_cfg c;
    round   = '{128, 256, 256, 128, 192, 256, 128, 512};
    tenants = '{4, 4, 4, 8, 4, 4, 4, 4};
    members = '{8, 8, 8, 6, 8, 8, 8, 8};
    weight  = '{
        '{64, 64, 1, 1, 2, 2, 3, 4},
        '{64, 32, 1, 2, 3, 5, 8, 12},
        '{64, 64, 1, 1, 2, 2, 3, 4},
        '{64, 1, 1, 2, 2, 4, 0, 0},
        '{64, 48, 1, 2, 2, 3, 4, 6},
        '{64, 64, 1, 1, 2, 2, 3, 4},
        '{64, 16, 1, 1, 2, 3, 4, 8},
        '{64, 64, 1, 1, 2, 2, 3, 4}
    };
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    for (int t = 0; t < tenants[p]; t++)
    for (int m = 0; m < members[p]; m++) begin
      int i;
      i                     = ReviewMembers * t + m;
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'(t);
      c.tcont[i].onu        = 8'(i);
      c.tcont[i].weight_na  = 6'(weight[p][m] - 1);
      c.tcont[i].nonassured = 16'd8192;
    end
    c.port.max_alloc = 16'(round[p]);
    review_fixed_load(c, ReviewRoom);
    return c;
  endfunction

  task automatic review_select_order(output int min_maps);
    int n;
    n = frames(12, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = review_select_order_plan(p);
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(n, '1);
    quiesce();
    $display("FIGURE review_select_order: %0d maps compared with the model",
             ccd_tb_top.u_checker.maps_compared);
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // review_close_take
  // ==========================================================================

  // Rounds as long as the grain, so that every full dispatch ends a round,
  // and the dispatch that ends the surplus phase often does too. Each
  // tenant holds two to eight backlogged T-CONTs whose weights sum to a
  // power of two, so that v[t] keeps exact step with their tags and a next
  // T-CONT is often chosen at a round start. Fixed grants leave room for
  // about 150 rounds. Four non-reporting T-CONTs with assured words take a
  // share of it that changes from frame to frame, so the phase ends on a
  // different tenant and round each time.
  localparam int ReviewVaryFirst = 220;

  function automatic ccd_port_cfg review_close_take_plan(int p);
    int round[PORTS], members[PORTS], weight[PORTS][4];
    ccd_port_cfg c;
    round   = '{32, 48, 64, 96, 32, 64, 128, 48};
    members = '{2, 4, 2, 4, 4, 3, 2, 8};
    weight  = '{
        '{64, 64, 0, 0},
        '{32, 32, 32, 32},
        '{64, 64, 0, 0},
        '{32, 32, 32, 32},
        '{32, 32, 32, 32},
        '{64, 32, 32, 0},
        '{64, 64, 0, 0},
        '{16, 16, 16, 16}
    };
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    for (int t = 0; t < TENANTS; t++)
    for (int m = 0; m < members[p]; m++) begin
      int i;
      i                     = members[p] * t + m;
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'(t);
      c.tcont[i].onu        = 8'(i);
      c.tcont[i].weight_na  = 6'(weight[p][m%4] - 1);
      c.tcont[i].nonassured = 16'd8192;
    end
    review_fixed_load(c, 150 * round[p] + 2500);
    for (int n = 0; n < 4; n++) begin
      int i;
      i                    = ReviewVaryFirst + n;
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].tenant    = 4'(TENANTS - 1);
      c.tcont[i].onu       = 8'(i);
      c.tcont[i].assured   = 16'd1000;
    end
    c.port.grain     = 16'(round[p]);
    c.port.max_alloc = 16'(round[p]);
    return c;
  endfunction

  // Queues of the varying T-CONTs, filled at rates under their assured words
  function automatic void review_close_take_queues(int p);
    for (int n = 0; n < 4; n++) begin
      population.mode[p][ReviewVaryFirst+n]  = QUEUE_FILL;
      population.rate[p][ReviewVaryFirst+n]  = 300 + 150 * n;
      population.queue[p][ReviewVaryFirst+n] = 0;
    end
  endfunction

  // Build phase of each port at each of its syncs, by the frame the sync
  // starts. The phase is seen inside the block, which a netlist does not keep.
  int review_sync_phase[PORTS][int];

  task automatic review_sync_watch();
`ifndef CCD_NETLIST
    fork
      forever begin
        @(posedge ccd_tb_top.clk);
        for (int p = 0; p < PORTS; p++)
        if (ccd_tb_top.rst_n && ccd_tb_top.frame_sync[p])
          review_sync_phase[p][count(p)+1] = int'(ccd_tb_top.u_dut.seq_all_phase[p]);
      end
    join_none
`endif
  endtask

  // The stall is the one of backpressure_overrun: every port's next sync
  // falls inside it and cuts that port's map. The specification puts such a
  // cut in the packing phase with the scheduler as if the map had been sent
  // whole, so the model comparison goes on through it.
  task automatic review_close_take(output int min_maps);
    int n, stall_end, cut, dispatches, cut_in_surplus;
    logic [31:0] row[4];
    n = frames(16, 14);
    watchdog(longint'(n + 50) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + 400 * p;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = review_close_take_plan(p);
      ccd_plan::populate(p, c, 1'b1);
      review_close_take_queues(p);
      configure(p, c);
    end
    review_watch();
    review_sync_watch();
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_frames(PORTS - 1, 6);

    // One sync of every port inside the stall
    cycles(100);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
    wait_frames(PORTS - 1, 1);
    cycles(1000);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_RANDOM;
    wait_frames(PORTS - 1, 2);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;
    stall_end = count(PORTS - 1);
    wait_all_frames(stall_end + n - 10, '1);
    quiesce();

    cut = 0;
    dispatches = 0;
    cut_in_surplus = 0;
    for (int p = 0; p < PORTS; p++) begin
      foreach (review_aborted[p][f])
      if (review_sync_phase[p].exists(f) && review_sync_phase[p][f] == int'(PHASE_SURPLUS))
        cut_in_surplus++;
      host.stats_row(p, 1'b0, TENANTS, row);
      cut += ccd_tb_top.u_checker.aborts[p];
      dispatches += model.events(p, "dispatch");
      if (ccd_tb_top.u_checker.aborts[p] == 0) fail($sformatf("port %0d sent no abort record", p));
      if (fget(row[1], "STATS_PORT_D1_OVERRUNS") != ccd_tb_top.u_checker.aborts[p])
        fail($sformatf(
             "port %0d counts %0d overruns, %0d maps were aborted",
             p,
             fget(
                 row[1], "STATS_PORT_D1_OVERRUNS"
             ),
             ccd_tb_top.u_checker.aborts[p]
             ));
    end
    $display(
        "FIGURE review_close_take: %0d maps compared with the model, %0d surplus dispatches in the model, each a whole round, %0d maps cut by a stalled stream, %0d of them by a sync in the surplus phase",
        ccd_tb_top.u_checker.maps_compared, dispatches, cut, cut_in_surplus);
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // review_chain_budget
  // ==========================================================================

  // Latest end of the surplus phase after its sync, over the ports. The
  // phase is seen inside the block, which a netlist does not keep.
  longint review_surplus_end[PORTS];

  task automatic review_phase_watch();
`ifndef CCD_NETLIST
    fork
      begin
        longint sync_at    [PORTS];
        bit     in_surplus [PORTS];
        foreach (sync_at[p]) begin
          sync_at[p]            = -1;
          in_surplus[p]         = 1'b0;
          review_surplus_end[p] = -1;
        end
        forever begin
          @(posedge ccd_tb_top.clk);
          for (int p = 0; p < PORTS; p++) begin
            bit now;
            if (ccd_tb_top.frame_sync[p]) sync_at[p] = cycle_now;
            now = ccd_tb_top.u_dut.seq_all_phase[p] == PHASE_SURPLUS;
            if (in_surplus[p] && !now && sync_at[p] >= 0 &&
                cycle_now - sync_at[p] > review_surplus_end[p])
              review_surplus_end[p] = cycle_now - sync_at[p];
            in_surplus[p] = now;
          end
        end
      end
    join_none
`endif
  endtask

  // Each tenant holds 15 T-CONTs with 16 assured words at weight 1, each on
  // its own ONU, and 49 T-CONTs without assured words at weight 64 on one
  // shared ONU, all backlogged. The assured grants leave a budget of 16
  // records, which the tenants' first takes spend, so every later take sets
  // aside the tenant's 48 other weight-64 T-CONTs one select at a time
  // before a weight-one T-CONT, which holds an allocation, can be taken.
  // With +aligned the eight syncs fall within eight cycles.
  function automatic ccd_port_cfg review_chain_budget_plan();
    localparam int Assured = 15;
    localparam int Members = 64;
    ccd_port_cfg c;
    c = ccd_plan::common();
    foreach (c.profile[j]) c.profile[j].overhead = 8'd32;
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    c.port.grain       = 16'd64;
    c.port.max_alloc   = 16'd1024;
    c.port.poll_budget = 8'd0;
    for (int t = 0; t < TENANTS; t++)
    for (int m = 0; m < Members; m++) begin
      int i;
      i                     = Members * t + m;
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'(t);
      c.tcont[i].nonassured = 16'd8192;
      c.tcont[i].besteffort = 16'd0;
      if (m < Assured) begin
        c.tcont[i].assured   = 16'd16;
        c.tcont[i].weight_na = 6'd0;
        c.tcont[i].onu       = 8'(Assured * t + m);
      end else begin
        c.tcont[i].assured   = 16'd0;
        c.tcont[i].weight_na = 6'd63;
        c.tcont[i].onu       = 8'(Assured * TENANTS + t);
      end
    end
    return c;
  endfunction

  task automatic review_chain_budget(output int min_maps);
    int n, from, asides, overflows, budget_min, capacity_max;
    longint surplus_end;
    n = frames(8, 4);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    if ($test$plusargs("aligned")) for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + p;
    full_load_start(review_chain_budget_plan());
    review_phase_watch();
    from         = count(0) + 2;
    measure_from = from;
    measure_to   = from + n;
    measure_on   = 1'b1;
    for (int p = 0; p < PORTS; p++) ccd_tb_top.u_checker.max_build_cycles[p] = -1;
    asides    = 0;
    overflows = 0;
    for (int p = 0; p < PORTS; p++) begin
      asides -= model.events(p, "aside");
      overflows -= model.events(p, "overflow");
    end
    wait_all_frames(from + n, '1);
    measure_on = 1'b0;
    quiesce();

    // The situation of the plan, from the model whose maps matched
    budget_min   = MAX_RECORDS;
    capacity_max = 0;
    for (int p = 0; p < PORTS; p++) begin
      asides += model.events(p, "aside");
      overflows += model.events(p, "overflow");
      if (model.budget(p) < budget_min) budget_min = model.budget(p);
      if (model.capacity(p) > capacity_max) capacity_max = model.capacity(p);
    end
    surplus_end = -1;
    foreach (review_surplus_end[p])
    if (review_surplus_end[p] > surplus_end) surplus_end = review_surplus_end[p];
    if (build_figure("review_chain_budget_last_record", 1024) > DEADLINE)
      fail("a map of the run missed the deadline");
    $display(
        "FIGURE review_chain_budget_load: %0d set-asides and %0d overflow filings in the builds of %0d measured frames on %0d ports, budget %0d and capacity %0d after the last pass, latest surplus end %0d cycles after its sync",
        asides, overflows, n, PORTS, budget_min, capacity_max, surplus_end);
    if (asides == 0) fail("no T-CONT was set aside");
    final_checks();
    min_maps = PORTS * n;
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_review_case(input string name, output int min_maps);
    min_maps = 0;
    case (name)
      "review_select_wait":  review_select_wait(min_maps);
      "review_select_order": review_select_order(min_maps);
      "review_close_take":   review_close_take(min_maps);
      "review_chain_budget": review_chain_budget(min_maps);
      default:               fail($sformatf("no test named %s", name));
    endcase
  endtask
