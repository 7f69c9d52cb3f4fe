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

  // Words of each T-CONT in each map as the model predicted it, by the same
  // key, and the allocation budget of the build that made the map. The
  // set-asides and holds of tenant 0 since reset, and the T-CONTs it kept at
  // its last hold, are sampled with the budget, by frame.
  int review_model_words[PORTS][int];
  int review_budget     [PORTS][int];
  int review_asides     [PORTS][int];
  int review_holds      [PORTS][int];
  int review_kept       [PORTS][int];

  // Tenant 0's T-CONTs put back at the head of its late list by the close of
  // each build, in the order they then stand, by frame of the map
  typedef int review_list_t[$];
  review_list_t review_filed[PORTS][int];

  function automatic int review_model_tcont_words(int p, int frame, int i);
    int key;
    key = frame * TCONTS + i;
    return review_model_words[p].exists(key) ? review_model_words[p][key] : 0;
  endfunction

  // The checker queues the model's map half a cycle after the sync, and the
  // model's budget is then that of the same build
  task automatic review_model_watch();
    fork
      forever begin
        @(posedge ccd_tb_top.clk);
        for (int p = 0; p < PORTS; p++) begin
          ccd_expect e;
          if (ccd_tb_top.u_checker.expq[p].size() == 0) continue;
          e = ccd_tb_top.u_checker.expq[p][$];
          if (review_budget[p].exists(e.frame)) continue;
          review_budget[p][e.frame] = model.budget(p);
          review_asides[p][e.frame] = model.tenant_events(p, 0, "aside");
          review_holds[p][e.frame]  = model.tenant_events(p, 0, "hold");
          review_kept[p][e.frame]   = model.tenant_events(p, 0, "held");
          begin
            int filed[$];
            int filed_asides;
            model.tenant_filed(p, 0, filed, filed_asides);
            review_filed[p][e.frame] = filed;
          end
          foreach (e.recs[n])
          if (e.recs[n].kind == GRANT_ALLOC) begin
            int key;
            key = e.frame * TCONTS + int'(e.recs[n].tcont);
            if (review_model_words[p].exists(key))
              review_model_words[p][key] += int'(e.recs[n].size);
            else review_model_words[p][key] = int'(e.recs[n].size);
          end
        end
      end
    join_none
  endtask

  // Set-asides and holds of tenant 0 in the build of one map, and the T-CONTs
  // kept at its hold. The build before must have been sampled as well.
  function automatic bit review_build_events(int p, int frame, output int asides,
                                             output int holds, output int kept);
    asides = 0;
    holds  = 0;
    kept   = 0;
    if (!review_asides[p].exists(frame) || !review_asides[p].exists(frame - 1)) return 1'b0;
    asides = review_asides[p][frame] - review_asides[p][frame-1];
    holds  = review_holds[p][frame] - review_holds[p][frame-1];
    if (holds > 0) kept = review_kept[p][frame];
    return 1'b1;
  endfunction

  // Words of T-CONT i in one map, as sent or as predicted
  function automatic int review_map_words(int p, int frame, int i, bit predicted);
    return predicted ? review_model_tcont_words(p, frame, i) : review_tcont_words(p, frame, i);
  endfunction

  // Queues of port p that start empty, grow by low to high words a frame and
  // report after every map
  function automatic void review_fill(int p, ccd_port_cfg c, int low, int high);
    ccd_plan::populate(p, c, 1'b0);
    for (int i = 0; i < TCONTS; i++) begin
      if (!c.tcont[i].enable) continue;
      population.mode[p][i]  = QUEUE_FILL;
      population.rate[p][i]  = $urandom_range(high, low);
      population.queue[p][i] = 0;
    end
    ccd_tb_top.u_framer.every_frame[p] = 1'b1;
  endfunction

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
  // review_late_drain
  // ==========================================================================

  localparam int ReviewWaitMaps = 8;

  // Every T-CONT of the port is in tenant 0, at weight 64 with 32
  // non-assured words a frame and a round of 32 words. With no guaranteed
  // allocation and no poll the budget of 256 records serves a quarter of them
  // in a frame. A T-CONT that saved up two rates keeps 32 words after its
  // first round and goes back to the calendar holding an allocation, so the
  // take sets aside every T-CONT ahead of it. Once none of those is left the
  // tenant sits out and keeps the rest in place. The close puts the
  // set-aside T-CONTs back at the head of the late list in set-aside order.
  // In the reverse order a quarter to a half of them would go eight maps or
  // more without a grant.
  function automatic ccd_port_cfg review_late_drain_plan();
    ccd_port_cfg c;
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    c.port.grain       = 16'd32;
    c.port.max_alloc   = 16'd32;
    c.port.poll_budget = 8'd0;
    foreach (c.tcont[i]) begin
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'd0;
      c.tcont[i].weight_na  = 6'd63;
      c.tcont[i].nonassured = 16'd32;
      c.tcont[i].besteffort = 16'd0;
    end
    return c;
  endfunction

  // Longest run of maps from first to last in which T-CONT i got no words
  function automatic int review_longest_wait(int p, int i, int first, int last, bit predicted);
    int run, longest;
    run     = 0;
    longest = 0;
    for (int f = first; f <= last; f++) begin
      run = (review_map_words(p, f, i, predicted) > 0) ? 0 : run + 1;
      if (run > longest) longest = run;
    end
    return longest;
  endfunction

  task automatic review_late_drain(output int min_maps);
    int n, checked, late, wait_max, model_wait_max, model_late, asides, cut;
    int hold_builds, kept_max, unaccounted, unsampled;
    int first[PORTS];
    n = frames(8, ReviewWaitMaps);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(review_late_drain_plan());
    review_watch();
    review_model_watch();
    for (int p = 0; p < PORTS; p++) first[p] = count(p) + 2;
    for (int p = 0; p < PORTS; p++)
      while (frame_diff(count(p), first[p] + n) < 0) @(posedge ccd_tb_top.clk);
    quiesce();

    // Every T-CONT the budget did not reach is set aside or kept at the hold.
    // The map before the first measured one may have left before the watch
    // started, so the counts are judged from the second measured build on.
    asides      = 0;
    hold_builds = 0;
    kept_max    = 0;
    unaccounted = 0;
    unsampled   = 0;
    for (int p = 0; p < PORTS; p++)
    for (int f = first[p] + 1; f < first[p] + n; f++) begin
      int build_asides, holds, kept, left;
      if (!review_build_events(p, f, build_asides, holds, kept)) begin
        unsampled++;
        continue;
      end
      asides += build_asides;
      if (holds > 0) hold_builds++;
      if (kept > kept_max) kept_max = kept;
      left = TCONTS - review_budget[p][f];
      if (holds > 1 || build_asides + kept != left) begin
        unaccounted++;
        if (unaccounted <= 10)
          $display(
              "review_late_drain: port %0d build of frame %0d: model set aside %0d and kept %0d T-CONTs in %0d holds, %0d had no budget",
              p, f, build_asides, kept, holds, left);
      end
    end

    // Waits in the maps sent, and in the model's maps for the same frames
    checked        = 0;
    late           = 0;
    wait_max       = 0;
    model_wait_max = 0;
    model_late     = 0;
    cut            = 0;
    for (int p = 0; p < PORTS; p++) begin
      int last;
      last = first[p] + n - 1;
      for (int f = first[p]; f <= last; f++) if (review_aborted[p].exists(f)) cut++;
      for (int i = 0; i < TCONTS; i++) begin
        int got_wait, model_wait;
        if (!mirror.active[p].serves(i) || population.mode[p][i] != QUEUE_BACKLOG) continue;
        checked++;
        got_wait   = review_longest_wait(p, i, first[p], last, 1'b0);
        model_wait = review_longest_wait(p, i, first[p], last, 1'b1);
        if (got_wait > wait_max) wait_max = got_wait;
        if (model_wait > model_wait_max) model_wait_max = model_wait;
        if (model_wait >= ReviewWaitMaps) model_late++;
        if (got_wait < ReviewWaitMaps) continue;
        late++;
        if (late <= 10)
          fail($sformatf("port %0d T-CONT %0d not granted in %0d maps from frame %0d", p, i,
                         got_wait, first[p]));
      end
    end
    $display(
        "FIGURE review_late_drain: %0d of %0d backlogged T-CONTs granted in every %0d maps running over %0d measured maps a port, longest wait %0d maps (model's maps: %0d late, longest wait %0d), %0d maps cut",
        checked - late, checked, ReviewWaitMaps, n, wait_max, model_late, model_wait_max, cut);
    $display(
        "FIGURE review_late_drain_holds: model's tenant sat out with no allocation left in %0d of %0d measured builds, keeping up to %0d T-CONTs, and set aside %0d T-CONTs",
        hold_builds, PORTS * (n - 1), kept_max, asides);
    if (late > 0)
      fail($sformatf("%0d backlogged T-CONTs waited %0d maps or more", late, ReviewWaitMaps));
    if (checked != PORTS * TCONTS)
      fail($sformatf("%0d backlogged T-CONTs checked, %0d planned", checked, PORTS * TCONTS));
    if (cut > 0) fail($sformatf("%0d measured maps were cut", cut));
    if (unsampled > 0) fail($sformatf("%0d measured builds without the model's events", unsampled));
    if (unaccounted > 0)
      fail($sformatf("%0d measured builds whose set-asides and kept T-CONTs miss the budget",
                     unaccounted));
    if (hold_builds == 0) fail("the model's tenant never sat out with no allocation left");
    void'(build_figure("review_late_drain_last_record", MAX_ALLOC_MIN));
    final_checks();
    min_maps = PORTS * (n + 4);
  endtask

  // ==========================================================================
  // review_spent_hold
  // ==========================================================================

  localparam int ReviewHoldAssured = 4;
  localparam int ReviewHoldMembers = 28;
  localparam int ReviewHoldFirstFixed = 256;
  localparam int ReviewHoldFixed = MAX_RECORDS - 2 - ReviewHoldAssured;
  localparam int ReviewHoldBudget = 2;

  // Tenant 0 holds four T-CONTs with 16 assured and 128 non-assured words at
  // weight 64, and 24 without assured words and with 64 non-assured words,
  // at weight 64 and weight 1 in turn, each on its own ONU. Tenant 1 holds
  // 250 T-CONTs with 16 fixed words, so the guaranteed allocations leave a
  // budget of 2 records. Every surplus round drains its T-CONT. The two
  // takes that spend the budget drain two weight-64 T-CONTs, and the four
  // assured T-CONTs then sit behind the other weight-64 ones, which the
  // takes set aside, and ahead of the weight-one ones, whose finish tags are
  // 64 times further out. Once the last assured T-CONT has drained the
  // tenant has no entry with an allocation left and sits out, keeping the
  // rest in its calendars.
  function automatic ccd_port_cfg review_spent_hold_plan();
    ccd_port_cfg c;
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    c.port.grain       = 16'd64;
    c.port.max_alloc   = 16'd1024;
    c.port.poll_budget = 8'd0;
    for (int m = 0; m < ReviewHoldMembers; m++) begin
      c.tcont[m].enable     = 1'b1;
      c.tcont[m].reporting  = 1'b1;
      c.tcont[m].tenant     = 4'd0;
      c.tcont[m].onu        = 8'(m);
      c.tcont[m].besteffort = 16'd0;
      if (m < ReviewHoldAssured) begin
        c.tcont[m].assured    = 16'(MIN_GRANT);
        c.tcont[m].nonassured = 16'd128;
        c.tcont[m].weight_na  = 6'd63;
      end else begin
        c.tcont[m].assured    = 16'd0;
        c.tcont[m].nonassured = 16'd64;
        c.tcont[m].weight_na  = (m % 2 == 0) ? 6'd63 : 6'd0;
      end
    end
    for (int n = 0; n < ReviewHoldFixed; n++) begin
      int i;
      i                    = ReviewHoldFirstFixed + n;
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].tenant    = 4'd1;
      c.tcont[i].onu       = 8'(ReviewHoldMembers + n / 4);
      c.tcont[i].fixed     = 16'(MIN_GRANT);
    end
    return c;
  endfunction

  // In every measured build the model must spend the budget of 2, set some
  // T-CONTs aside, and then sit tenant 0 out once with T-CONTs kept, and
  // each T-CONT without an allocation must be served, set aside or kept.
  // The maps sent must give every assured T-CONT surplus words and exactly
  // two others words, and the checker holds every map to the model's.
  // Each pair of measured maps is then checked for the close order.
  task automatic review_spent_hold(output int min_maps);
    int n, builds, wrong, asides, asides_min, kept_min, kept_max, unserved;
    int pairs, out_of_order, repeated, short_filed;
    string first_why;
    int first[PORTS];
    n = frames(6, 4);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(review_spent_hold_plan());
    review_watch();
    review_model_watch();

    // The map before the first measured one must still be awaited when the
    // watch starts, so that its build's counts are sampled
    for (int p = 0; p < PORTS; p++) first[p] = count(p) + 3;
    for (int p = 0; p < PORTS; p++)
      while (frame_diff(count(p), first[p] + n) < 0) @(posedge ccd_tb_top.clk);
    quiesce();

    builds     = 0;
    wrong      = 0;
    asides     = 0;
    asides_min = TCONTS;
    kept_min   = TCONTS;
    kept_max   = 0;
    unserved   = 0;
    for (int p = 0; p < PORTS; p++)
    for (int f = first[p]; f < first[p] + n; f++) begin
      int build_asides, holds, kept, budget, others;
      string why;
      why = "";
      if (!review_build_events(p, f, build_asides, holds, kept)) why = "no model events sampled";
      else begin
        budget = review_budget[p][f];
        if (budget != ReviewHoldBudget) why = $sformatf("budget %0d", budget);
        else if (build_asides == 0) why = "nothing set aside";
        else if (holds != 1 || kept == 0) why = $sformatf("%0d holds keeping %0d", holds, kept);
        else if (build_asides + kept + budget != ReviewHoldMembers - ReviewHoldAssured)
          why = $sformatf("%0d set aside and %0d kept", build_asides, kept);
      end
      if (review_aborted[p].exists(f)) why = "map cut";

      // Maps sent
      for (int i = 0; i < ReviewHoldAssured; i++)
      if (review_tcont_words(p, f, i) <= MIN_GRANT) unserved++;
      others = 0;
      for (int i = ReviewHoldAssured; i < ReviewHoldMembers; i++)
      if (review_tcont_words(p, f, i) > 0) others++;
      if (why == "" && others != ReviewHoldBudget)
        why = $sformatf("%0d T-CONTs without an allocation granted", others);

      builds++;
      if (why != "") begin
        wrong++;
        if (wrong <= 10)
          $display("review_spent_hold: port %0d build of frame %0d: %s", p, f, why);
        continue;
      end
      asides += build_asides;
      if (build_asides < asides_min) asides_min = build_asides;
      if (kept < kept_min) kept_min = kept;
      if (kept > kept_max) kept_max = kept;
    end
    $display(
        "FIGURE review_spent_hold: %0d of %0d measured builds held tenant 0 after set-asides, %0d set-asides (at least %0d a build), %0d to %0d T-CONTs kept at the hold, %0d assured T-CONTs without surplus words",
        builds - wrong, builds, asides, asides_min, kept_min, kept_max, unserved);
    if (builds != PORTS * n) fail($sformatf("%0d builds checked, %0d planned", builds, PORTS * n));
    if (wrong > 0) fail($sformatf("%0d builds did not hold tenant 0 as planned", wrong));
    if (unserved > 0)
      fail($sformatf("%0d maps left an assured T-CONT without surplus words", unserved));

    // Close order
    pairs        = 0;
    out_of_order = 0;
    repeated     = 0;
    short_filed  = 0;
    first_why    = "";
    for (int p = 0; p < PORTS; p++)
    for (int f = first[p]; f < first[p] + n - 1; f++) begin
      int filed[$];
      int granted[$];
      int owed;
      string why;
      why = "";
      pairs++;

      // A map gives its bursts in ONU order, so it cannot show which T-CONTs
      // a build set aside or in what order. The T-CONTs the close put back
      // at the head of the late list are taken from the model, and the next
      // map sent must grant the first of them with the two records of its
      // budget, ahead of every entry that stayed.
      if (!review_filed[p].exists(f) || !review_budget[p].exists(f + 1)) begin
        out_of_order++;
        if (out_of_order <= 10)
          fail($sformatf("review_spent_hold: port %0d build of frame %0d: no filings sampled", p, f));
        continue;
      end
      foreach (review_filed[p][f][k])
      if (review_filed[p][f][k] >= ReviewHoldAssured) filed.push_back(review_filed[p][f][k]);
      for (int i = ReviewHoldAssured; i < ReviewHoldMembers; i++)
      if (review_tcont_words(p, f + 1, i) > 0) granted.push_back(i);
      owed = review_budget[p][f+1];
      if (filed.size() == 0) why = "nothing filed at the close";
      else
        for (int k = 0; k < owed && k < filed.size(); k++) begin
          int hits[$];
          hits = granted.find_first_index(x) with (x == filed[k]);
          if (hits.size() == 0) begin
            why = $sformatf("T-CONT %0d, filed at %0d of %0d, not granted in the next map (granted %p)",
                            filed[k], k, filed.size(), granted);
            break;
          end
        end
      if (why != "") begin
        out_of_order++;
        if (first_why == "") first_why = $sformatf("port %0d map of frame %0d: %s", p, f + 1, why);
        if (out_of_order <= 10)
          fail($sformatf("review_spent_hold: port %0d map of frame %0d: %s", p, f + 1, why));
      end

      // Without the model: a T-CONT served drains its surplus in one round and
      // leaves, and the filed T-CONTs come first, so with enough of them filed
      // no T-CONT without assured words is granted in two maps in a row.
      if (filed.size() < owed) begin
        short_filed++;
        continue;
      end
      foreach (granted[k])
      if (review_tcont_words(p, f, granted[k]) > 0) begin
        repeated++;
        if (repeated <= 10)
          fail($sformatf("review_spent_hold: port %0d T-CONT %0d granted in the maps of frames %0d and %0d",
                         p, granted[k], f, f + 1));
      end
    end
    $display(
        "FIGURE review_spent_hold_order: %0d of %0d map pairs granted the first T-CONTs filed at the close before, %0d T-CONTs granted in two maps in a row, %0d pairs with fewer filed than the budget",
        pairs - out_of_order, pairs, repeated, short_filed);
    if (first_why != "") $display("review_spent_hold_order: first out of order at %s", first_why);
    if (pairs != PORTS * (n - 1)) fail($sformatf("%0d map pairs checked, %0d planned", pairs, PORTS * (n - 1)));
    if (out_of_order > 0)
      fail($sformatf("%0d maps did not grant the T-CONTs filed first at the close", out_of_order));
    if (repeated > 0) fail($sformatf("%0d T-CONTs granted in two maps in a row", repeated));

    final_checks();
    min_maps = PORTS * (n + 5);
  endtask

  // ==========================================================================
  // review_late_owed
  // ==========================================================================

  localparam int ReviewOwedMembers = 8;
  localparam int ReviewOwedFirstFixed = 16;
  localparam int ReviewOwedFixed = MAX_RECORDS - 2;
  localparam int ReviewOwedServed = 2;

  // Tenant 0 holds eight weight-64 T-CONTs, each on its own ONU with far
  // more demand than the frame holds. Tenant 1 holds 254 T-CONTs with 16
  // fixed words, enabled in both plans so that admission counts them
  // (254 + 2 records of 256, with no poll). With squeeze the tenant is
  // enabled and their allocations leave a budget of 2 records, and without
  // it they get no grant and the budget is 256.
  function automatic ccd_port_cfg review_late_owed_plan(bit squeeze);
    ccd_port_cfg c;
    c = ccd_plan::common();
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
    c.port.poll_budget = 8'd0;
    for (int m = 0; m < ReviewOwedMembers; m++) begin
      c.tcont[m].enable     = 1'b1;
      c.tcont[m].reporting  = 1'b1;
      c.tcont[m].tenant     = 4'd0;
      c.tcont[m].onu        = 8'(m);
      c.tcont[m].weight_na  = 6'd63;
      c.tcont[m].nonassured = 16'd8192;
      c.tcont[m].besteffort = 16'd0;
    end
    for (int n = 0; n < ReviewOwedFixed; n++) begin
      int i;
      i                    = ReviewOwedFirstFixed + n;
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].tenant    = 4'd1;
      c.tcont[i].onu       = 8'(ReviewOwedMembers + n / 4);
      c.tcont[i].fixed     = 16'(MIN_GRANT);
    end
    c.tenant[1].enable = squeeze;
    return c;
  endfunction

  // Map of each port built with the budget of 2
  int review_squeeze_map[PORTS];

  task automatic review_owed_commit(input int p, input bit squeeze, output int stamp);
    int writes;
    bit admits;
    host_take();
    host.program_port(p, review_late_owed_plan(squeeze), writes);
    host.commit(p, admits, stamp);
    host_give();
    if (!admits) fail($sformatf("port %0d plan with squeeze %0d fails admission", p, squeeze));
  endtask

  // The squeeze flips at the next sync and governs one build. The release is
  // committed once that sync has flipped it, so that it governs the build
  // after, and the copy-forward of the flip must end first.
  task automatic review_owed_squeeze(input int p);
    int squeeze_stamp, release_stamp;
    wait_frames(p, 1);
    host.settle(p);
    review_owed_commit(p, 1'b1, squeeze_stamp);
    review_squeeze_map[p] = squeeze_stamp + 2;
    while (frame_diff(count(p), squeeze_stamp + 1) < 0) @(posedge ccd_tb_top.clk);
    host.settle(p);
    review_owed_commit(p, 1'b0, release_stamp);
    if (release_stamp != squeeze_stamp + 1)
      fail($sformatf(
           "port %0d release committed in frame %0d, squeeze in frame %0d",
           p,
           release_stamp,
           squeeze_stamp
           ));
  endtask

  // Words of each set-aside T-CONT in the map after the squeeze, and their
  // largest distance from the mean of the six
  function automatic void review_owed_shares(int p, bit predicted, output int least,
                                             output int most, output real distance,
                                             output int served);
    int  aside[$], total, squeeze;
    real mean;
    squeeze = review_squeeze_map[p];
    served  = 0;
    for (int m = 0; m < ReviewOwedMembers; m++)
    if (review_map_words(p, squeeze, m, predicted) > 0) served++;
    else aside.push_back(m);
    least    = FRAME_WORDS;
    most     = 0;
    total    = 0;
    distance = 0.0;
    foreach (aside[n]) begin
      int w;
      w = review_map_words(p, squeeze + 1, aside[n], predicted);
      total += w;
      if (w < least) least = w;
      if (w > most) most = w;
    end
    if (aside.size() == 0) return;
    mean = real'(total) / real'(aside.size());
    if (real'(most) - mean > distance) distance = real'(most) - mean;
    if (mean - real'(least) > distance) distance = mean - real'(least);
  endfunction

  // The six set aside in the squeeze are owed far more than the next frame
  // holds, so each stays backlogged through that phase. Their keys are behind
  // the ready base, which the two served T-CONTs moved, so every round end
  // files the T-CONT at the end of the late list and the six take rounds of
  // at most max_alloc + 15 words in filing order. A T-CONT goes on to a second
  // round only while its finish tag is before the next T-CONT's. Their finish
  // tags were within about one round of each other when they were set aside,
  // and the phase ends part way through a turn of the six, so each share
  // should be within two rounds, 2 * (max_alloc + 15) words, of their mean.
  // Filing them at the head of the base bucket instead serves two of the six
  // in turn and leaves the others a whole mean short.
  task automatic review_late_owed(output int min_maps);
    int n, tolerance, first, last, least, most, served, model_least, model_most, model_served, over;
    int squeezed, released, served_right;
    real distance, model_distance, worst, model_worst;
    n = frames(4, 2);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(review_late_owed_plan(1'b0));
    review_watch();
    review_model_watch();

    // The watches above run on, so the squeezes are awaited in a block of their own
    fork
      begin
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          fork
            review_owed_squeeze(port);
          join_none
        end
        wait fork;
      end
    join
    first = review_squeeze_map[0];
    last  = review_squeeze_map[0];
    foreach (review_squeeze_map[p]) begin
      if (frame_diff(review_squeeze_map[p], first) < 0) first = review_squeeze_map[p];
      if (frame_diff(review_squeeze_map[p], last) > 0) last = review_squeeze_map[p];
    end
    wait_all_frames(last + n, '1);
    quiesce();

    tolerance    = 2 * (int'(mirror.active[0].port.max_alloc) + MIN_GRANT - 1);
    least        = FRAME_WORDS;
    most         = 0;
    model_least  = FRAME_WORDS;
    model_most   = 0;
    worst        = 0.0;
    model_worst  = 0.0;
    over         = 0;
    squeezed     = 0;
    released     = 0;
    served_right = 0;
    for (int p = 0; p < PORTS; p++) begin
      int f, low, high, model_low, model_high;
      f = review_squeeze_map[p];
      if (review_budget[p].exists(f) && review_budget[p][f] == ReviewOwedServed) squeezed++;
      else
        fail($sformatf("port %0d map of frame %0d built with a budget of %0d, not %0d", p, f,
                       review_budget[p].exists(f) ? review_budget[p][f] : -1, ReviewOwedServed));
      if (review_budget[p].exists(f + 1) && review_budget[p][f+1] == MAX_RECORDS) released++;
      else
        fail($sformatf("port %0d map of frame %0d built with a budget of %0d, not %0d", p, f + 1,
                       review_budget[p].exists(f + 1) ? review_budget[p][f+1] : -1, MAX_RECORDS));
      if (review_aborted[p].exists(f) || review_aborted[p].exists(f + 1))
        fail($sformatf("port %0d map of frame %0d or %0d was cut", p, f, f + 1));
      review_owed_shares(p, 1'b1, model_low, model_high, model_distance, model_served);
      review_owed_shares(p, 1'b0, low, high, distance, served);
      if (served == ReviewOwedServed) served_right++;
      else
        fail($sformatf("port %0d served %0d T-CONTs of tenant 0 in the map of frame %0d, not %0d",
                       p, served, f, ReviewOwedServed));
      if (distance > real'(tolerance)) begin
        over++;
        fail($sformatf(
             "port %0d map of frame %0d gave the set-aside T-CONTs %0d to %0d words, %0.1f from their mean (tolerance %0d)",
             p, f + 1, low, high, distance, tolerance));
      end
      if (low < least) least = low;
      if (high > most) most = high;
      if (distance > worst) worst = distance;
      if (model_low < model_least) model_least = model_low;
      if (model_high > model_most) model_most = model_high;
      if (model_distance > model_worst) model_worst = model_distance;
    end
    $display(
        "FIGURE review_late_owed_squeeze: maps of frames %0d to %0d, budget 2 on %0d of %0d ports and 256 in the next map on %0d, two T-CONTs of tenant 0 served on %0d",
        first, last, squeezed, PORTS, released, served_right);
    $display(
        "FIGURE review_late_owed: in the map after the budget-2 map the six set-aside T-CONTs of each port got %0d to %0d words, largest distance from their mean %0.1f words (tolerance %0d), %0d of %0d ports over (model's maps: %0d to %0d words, largest distance %0.1f)",
        least, most, worst, tolerance, over, PORTS, model_least, model_most, model_worst);
    final_checks();
    min_maps = PORTS * (n + 6);
  endtask

  // ==========================================================================
  // review_move_all
  // ==========================================================================

  localparam int ReviewPassEnd = 8450;

  // Pass phase of every build, by port and map frame: its end in cycles after
  // the sync, and whether the phase went on to the capacity phase. The build
  // is the checker's newest predicted map when the pass starts. The phase is
  // seen inside the block, which a netlist does not keep.
  longint review_pass_end [PORTS][int];
  bit     review_pass_cut [PORTS][int];

  task automatic review_pass_watch();
`ifndef CCD_NETLIST
    fork
      begin
        bit     in_pass   [PORTS];
        int     pass_frame[PORTS];
        longint pass_sync [PORTS];
        foreach (in_pass[p]) begin
          in_pass[p]   = 1'b0;
          pass_sync[p] = -1;
        end
        forever begin
          @(posedge ccd_tb_top.clk);
          for (int p = 0; p < PORTS; p++) begin
            bit now;
            now = ccd_tb_top.u_dut.seq_all_phase[p] == PHASE_PASS;
            if (now && !in_pass[p]) begin
              ccd_expect e;
              pass_sync[p] = -1;
              if (ccd_tb_top.u_checker.expq[p].size() > 0) begin
                e = ccd_tb_top.u_checker.expq[p][$];
                if (e.sync_cycle == ccd_tb_top.u_checker.sync_cycle[p]) begin
                  pass_frame[p] = e.frame;
                  pass_sync[p]  = e.sync_cycle;
                end
              end
            end
            if (!now && in_pass[p] && pass_sync[p] >= 0) begin
              review_pass_end[p][pass_frame[p]] = cycle_now - pass_sync[p];
              review_pass_cut[p][pass_frame[p]] =
                  ccd_tb_top.u_dut.seq_all_phase[p] != PHASE_CAPACITY;
            end
            in_pass[p] = now;
          end
        end
      end
    join_none
`endif
  endtask

  // Map frames of port 0 built right after a move
  int review_move_frames[$];

  // Every T-CONT of the port moves one tenant up, or back down
  task automatic review_move_commit(input int p, input bit back, output int stamp);
    ccd_port_cfg plan;
    int writes;
    bit admits;
    plan = mirror.shadow[p].copy();
    foreach (plan.tcont[i])
      plan.tcont[i].tenant = 4'((int'(plan.tcont[i].tenant) + (back ? TENANTS - 1 : 1)) % TENANTS);
    host_take();
    host.program_port(p, plan, writes);
    host.commit(p, admits, stamp);
    host_give();
    if (!admits) fail($sformatf("port %0d move plan fails admission", p));
  endtask

  // Port 0 moves its T-CONTs at every other commit, out and back in turn,
  // and takes a profile commit in between, which moves nothing
  task automatic review_move_every_frame(input int p, input int n);
    for (int step = 0; step < n; step++) begin
      int stamp;
      wait_frames(p, 1);
      host.settle(p);
      if (p == 0 && step % 2 == 0) begin
        review_move_commit(p, step % 4 == 2, stamp);
        review_move_frames.push_back(int'(16'(stamp + 2)));
      end else profile_commit(p, step, stamp);
      commit_stamps[p].push_back(stamp);
    end
  endtask

  // The full-load plan on every port, with a commit in every frame as in the
  // sweep, while port 0 moves all 1,024 backlogged T-CONTs to the next tenant
  // and back. The syncs are aligned so that every port's pass runs alongside
  // the pass that carries the moves, and every measured pass is held to the
  // budget of the pass phase.
  task automatic review_move_all(output int min_maps);
    int n, from, gaps, commits, moves, judged, over, missing;
    longint move_end[PORTS], other_end[PORTS], move_latest, other_latest;
    string ends;
    n = frames(4, 3);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + p;
    full_load_start(ccd_plan::full());
    review_pass_watch();
    from         = count(0) + 2;
    measure_from = from;
    measure_to   = from + n;
    measure_on   = 1'b1;
    review_move_frames.delete();

    // The pass watch runs on, so the commits are awaited in a block of their own
    fork
      begin
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          ccd_tb_top.u_checker.max_build_cycles[p] = -1;
          commit_stamps[p].delete();
          fork
            review_move_every_frame(port, n + 2);
          join_none
        end
        wait fork;
      end
    join
    fork
      flip_last_commits();
    join
    wait_all_frames(from + n, '1);
    measure_on = 1'b0;
    quiesce();

    // Pass ends of the measured builds
    moves   = 0;
    judged  = 0;
    over    = 0;
    missing = 0;
    foreach (review_move_frames[m])
    if (ccd_tb_pkg::frame_le(from, review_move_frames[m]) && frame_diff(review_move_frames[m], from + n) < 0)
      moves++;
    for (int p = 0; p < PORTS; p++) begin
      move_end[p]  = -1;
      other_end[p] = -1;
      for (int f = from; f < from + n; f++) begin
        bit moved;
        moved = 1'b0;
        foreach (review_move_frames[m]) if (review_move_frames[m] == f) moved = 1'b1;
        if (!review_pass_end[p].exists(f) || review_pass_cut[p][f]) begin
          missing++;
          fail($sformatf("port %0d map of frame %0d: no pass phase ended in the capacity phase",
                         p, f));
          continue;
        end
        judged++;
        if (moved && review_pass_end[p][f] > move_end[p]) move_end[p] = review_pass_end[p][f];
        if (!moved && review_pass_end[p][f] > other_end[p]) other_end[p] = review_pass_end[p][f];
        if (review_pass_end[p][f] > ReviewPassEnd) begin
          over++;
          if (over <= 10)
            fail($sformatf("port %0d map of frame %0d%s: pass ended %0d cycles after the sync",
                           p, f, moved ? ", built with the moves" : "",
                           review_pass_end[p][f]));
        end
      end
    end
    move_latest  = -1;
    other_latest = -1;
    ends         = "";
    for (int p = 0; p < PORTS; p++) begin
      if (move_end[p] > move_latest) move_latest = move_end[p];
      if (other_end[p] > other_latest) other_latest = other_end[p];
      if (p > 0) ends = {ends, ", "};
      ends = {ends, $sformatf("%0d", move_end[p])};
    end

    gaps    = 0;
    commits = 0;
    for (int p = 0; p < PORTS; p++) begin
      commits += commit_stamps[p].size();
      for (int m = 1; m < commit_stamps[p].size(); m++)
      gaps += frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]) - 1;
    end

    $display(
        "FIGURE review_move_all_pass: latest pass end %0d cycles after the sync in the %0d measured builds with the moves (ports 0 to 7: %s), %0d in the others, %0d of %0d measured passes over (budget %0d)",
        move_latest, moves, ends, other_latest, over, judged, ReviewPassEnd);
    if (build_figure("review_move_all_last_record", int'(mirror.active[0].port.max_alloc)) > DEADLINE)
      fail("a map of the run missed the deadline");
    $display(
        "FIGURE review_move_all_load: %0d commits, %0d of them moves of all 1,024 T-CONTs of port 0, %0d frames without a commit, %0d records in the smallest predicted map",
        commits, review_move_frames.size(), gaps, ccd_tb_top.u_checker.predicted_records_min);
    if (moves == 0) fail("no measured build carried the moves");
    if (missing > 0) fail($sformatf("%0d measured builds without a pass end", missing));
    if (over > 0)
      fail($sformatf("%0d measured passes ended after %0d cycles", over, ReviewPassEnd));
    final_checks();
    min_maps = PORTS * n;
  endtask

  // ==========================================================================
  // review_weight_toggle
  // ==========================================================================

  localparam int ToggleMembers = ccd_plan::TOGGLE_MEMBERS;
  localparam int ToggleFixed = ccd_plan::TOGGLE_FIXED;
  localparam int ToggleRound = ccd_plan::TOGGLE_ROUND;

  // Both weights of every T-CONT of tenant 0 go to 2 at even steps and back
  // to 1 at odd ones
  task automatic review_toggle_commit(input int p, input int step, output int stamp);
    ccd_port_cfg plan;
    int writes;
    bit admits;
    plan = mirror.shadow[p].copy();
    for (int m = 0; m < ToggleMembers; m++) begin
      plan.tcont[m].weight_na = 6'((step + 1) % 2);
      plan.tcont[m].weight_be = plan.tcont[m].weight_na;
    end
    host_take();
    host.program_port(p, plan, writes);
    host.commit(p, admits, stamp);
    host_give();
    if (!admits) fail($sformatf("port %0d toggle step %0d fails admission", p, step));
    if (writes != ToggleMembers)
      fail($sformatf("port %0d toggle step %0d wrote %0d entries, not %0d", p, step, writes,
                     ToggleMembers));
  endtask

  task automatic review_toggle_every_frame(input int p, input int n);
    for (int step = 0; step < n; step++) begin
      int stamp;
      wait_frames(p, 1);
      host.settle(p);
      review_toggle_commit(p, step, stamp);
      commit_stamps[p].push_back(stamp);
    end
  endtask

  // Weights of T-CONT 0 in force for each map, by port and frame, read from
  // the mirror when the checker queues the map, because the mirror keeps only
  // its last eight generations
  logic [5:0] review_toggle_na[PORTS][int];
  logic [5:0] review_toggle_be[PORTS][int];

  task automatic review_toggle_watch();
    fork
      forever begin
        @(posedge ccd_tb_top.clk);
        for (int p = 0; p < PORTS; p++) begin
          ccd_expect   e;
          ccd_port_cfg c;
          if (ccd_tb_top.u_checker.expq[p].size() == 0) continue;
          e = ccd_tb_top.u_checker.expq[p][$];
          if (review_toggle_na[p].exists(e.frame)) continue;
          c                            = mirror.at_frame(p, e.frame);
          review_toggle_na[p][e.frame] = c.tcont[0].weight_na;
          review_toggle_be[p][e.frame] = c.tcont[0].weight_be;
        end
      end
    join_none
  endtask

  // Longest run of maps from first to last in which T-CONT i got no words,
  // and the first map of that run
  function automatic int review_toggle_wait(int p, int i, int first, int last, bit predicted,
                                            output int from);
    int run, longest;
    run     = 0;
    longest = 0;
    from    = first;
    for (int f = first; f <= last; f++) begin
      run = (review_map_words(p, f, i, predicted) > 0) ? 0 : run + 1;
      if (run > longest) begin
        longest = run;
        from    = f - run + 1;
      end
    end
    return longest;
  endfunction

  // Longest wait of the T-CONTs of one tenant over a group of ports, with
  // where it was seen
  function automatic int review_toggle_longest(int first_port, int tenant, int first[PORTS], int n,
                                               bit predicted, output string where);
    int longest;
    longest = -1;
    where   = "";
    for (int p = first_port; p < first_port + PORTS / 2; p++)
    for (int m = tenant * ToggleMembers; m < (tenant + 1) * ToggleMembers; m++) begin
      int wait_maps, from;
      wait_maps = review_toggle_wait(p, m, first[p], first[p] + n - 1, predicted, from);
      if (wait_maps > longest) begin
        longest = wait_maps;
        where   = $sformatf("port %0d T-CONT %0d from frame %0d", p, m, from);
      end
    end
    return longest;
  endfunction

  // Every pass refiles the 32 T-CONTs of tenant 0 because both of their
  // weights changed at the flip before it. The longest run of maps without
  // a grant is printed for the toggled and the steady tenant, from the maps
  // sent and from the model's, on the open and on the spent ports.
  task automatic review_weight_toggle(output int min_maps);
    int n, gaps, commits, cut, toggled, untoggled, backlogged;
    int open_asides, spent_asides, spent_holds, budget_min, budget_max;
    int first[PORTS], aside_base[PORTS], hold_base[PORTS];
    string where, model_where, steady_where, steady_model_where;
    int longest, model_longest, steady, steady_model;
    n = frames(40, 3);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::weight_toggle(p);
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(8, '1);
    review_watch();
    review_model_watch();
    review_toggle_watch();

    // The first commit is made in the next frame and governs the map two
    // frames after it
    for (int p = 0; p < PORTS; p++) begin
      first[p]                                 = count(p) + 3;
      aside_base[p]                            = model.events(p, "aside");
      hold_base[p]                             = model.events(p, "hold");
      ccd_tb_top.u_checker.max_build_cycles[p] = -1;
    end
    fork
      begin
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          commit_stamps[p].delete();
          fork
            review_toggle_every_frame(port, n + 2);
          join_none
        end
        wait fork;
      end
    join
    fork
      flip_last_commits();
    join
    for (int p = 0; p < PORTS; p++) wait_all_frames(first[p] + n, 8'(1 << p));
    quiesce();

    // Commits, and the weights in force at every measured map
    gaps    = 0;
    commits = 0;
    for (int p = 0; p < PORTS; p++) begin
      commits += commit_stamps[p].size();
      for (int m = 1; m < commit_stamps[p].size(); m++)
      gaps += frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]) - 1;
    end
    toggled    = 0;
    untoggled  = 0;
    cut        = 0;
    backlogged = 0;
    budget_min = MAX_RECORDS;
    budget_max = 0;
    for (int p = 0; p < PORTS; p++)
    for (int f = first[p]; f < first[p] + n; f++) begin
      if (review_toggle_na[p].exists(f) && review_toggle_na[p].exists(f - 1) &&
          review_toggle_na[p][f] != review_toggle_na[p][f-1] &&
          review_toggle_be[p][f] != review_toggle_be[p][f-1])
        toggled++;
      else untoggled++;
      if (review_aborted[p].exists(f)) cut++;
      if (p >= PORTS / 2 && review_budget[p].exists(f)) begin
        if (review_budget[p][f] < budget_min) budget_min = review_budget[p][f];
        if (review_budget[p][f] > budget_max) budget_max = review_budget[p][f];
      end
    end
    for (int p = 0; p < PORTS; p++)
    for (int m = 0; m < 2 * ToggleMembers; m++)
    if (mirror.active[p].serves(m) && population.mode[p][m] == QUEUE_BACKLOG) backlogged++;

    // Set-asides and holds of the model over the run
    open_asides  = 0;
    spent_asides = 0;
    spent_holds  = 0;
    for (int p = 0; p < PORTS; p++)
    if (p < PORTS / 2) open_asides += model.events(p, "aside") - aside_base[p];
    else begin
      spent_asides += model.events(p, "aside") - aside_base[p];
      spent_holds += model.events(p, "hold") - hold_base[p];
    end

    // Longest waits, budget open on ports 0 to 3 and spent on ports 4 to 7
    for (int half = 0; half < 2; half++) begin
      int    first_port;
      string budget;
      first_port    = half * PORTS / 2;
      budget        = "open";
      if (half > 0) budget = "spent";
      longest       = review_toggle_longest(first_port, 0, first, n, 1'b0, where);
      model_longest = review_toggle_longest(first_port, 0, first, n, 1'b1, model_where);
      steady        = review_toggle_longest(first_port, 1, first, n, 1'b0, steady_where);
      steady_model  = review_toggle_longest(first_port, 1, first, n, 1'b1, steady_model_where);
      $display(
          "FIGURE review_weight_toggle_%s: toggled tenant longest wait %0d maps at %s (model's maps: %0d at %s), steady tenant %0d maps at %s (model's maps: %0d at %s), %0d maps measured a port",
          budget, longest, where, model_longest, model_where, steady,
          steady_where, steady_model, steady_model_where, n);
    end
    $display(
        "FIGURE review_weight_toggle_load: %0d commits, %0d frames without a commit, %0d of %0d measured maps under toggled weights, %0d set-asides on the open ports, budget %0d to %0d with %0d set-asides and %0d holds on the spent ports, %0d maps cut",
        commits, gaps, toggled, toggled + untoggled, open_asides, budget_min, budget_max,
        spent_asides, spent_holds, cut);
    if (build_figure("review_weight_toggle_last_record", ToggleRound) > DEADLINE)
      fail("a map of the run missed the deadline");
    if (gaps > 0) fail($sformatf("%0d frames passed without a commit", gaps));
    if (untoggled > 0) fail($sformatf("%0d measured maps without toggled weights", untoggled));
    if (cut > 0) fail($sformatf("%0d measured maps were cut", cut));
    if (backlogged != PORTS * 2 * ToggleMembers)
      fail($sformatf("%0d backlogged surplus T-CONTs, %0d planned", backlogged,
                     PORTS * 2 * ToggleMembers));
    if (open_asides > 0) fail($sformatf("%0d set-asides on the ports with an open budget", open_asides));
    if (budget_max != MAX_RECORDS - ToggleFixed || budget_min != budget_max)
      fail($sformatf("spent ports built with budgets of %0d to %0d, planned %0d", budget_min,
                     budget_max, MAX_RECORDS - ToggleFixed));
    final_checks();
    min_maps = PORTS * n;
  endtask

  // ==========================================================================
  // review_overflow_walk
  // ==========================================================================

  localparam int WalkLongest = 1000;
  localparam int WalkFilings = 500;

  // Walks of the model in the build of each map of port 0, sampled when the
  // checker queues the map, with the overflow lists of tenant 0's ready and
  // wait calendars at the end of that build
  int review_walk_moves   [int];
  int review_walk_steps   [int];
  int review_walk_select  [int];
  int review_walk_ready   [int];
  int review_walk_wait    [int];

  task automatic review_walk_watch(string figure);
    fork
      forever begin
        ccd_expect e;
        int moves, steps, most;
        @(posedge ccd_tb_top.clk);
        if (ccd_tb_top.u_checker.expq[0].size() == 0) continue;
        e = ccd_tb_top.u_checker.expq[0][$];
        if (review_walk_moves.exists(e.frame)) continue;
        model.build_walks(0, moves, steps, most);
        review_walk_moves[e.frame]  = moves;
        review_walk_steps[e.frame]  = steps;
        review_walk_select[e.frame] = most;
        review_walk_ready[e.frame]  = model.overflow_entries(0, 0, CalReady);
        review_walk_wait[e.frame]   = model.overflow_entries(0, 0, CalWait);
        $display(
            "FIGURE %s_build: model's build of the port 0 map of frame %0d walked %0d entries in %0d lists, at most %0d in one select, overflow lists %0d ready and %0d wait at its end",
            figure, e.frame, steps, moves, most, review_walk_ready[e.frame],
            review_walk_wait[e.frame]);
      end
    join_none
  endtask

  // Last record of every map of port 0 as it ends, printed at once because a
  // map past the deadline stops the run
  task automatic review_walk_record_watch(string figure);
    fork
      begin
        int done, cut;
        done = ccd_tb_top.u_checker.maps_done[0];
        cut  = ccd_tb_top.u_checker.aborts[0];
        forever begin
          int f;
          @(posedge ccd_tb_top.clk);
          if (ccd_tb_top.u_checker.maps_done[0] == done) continue;
          done = ccd_tb_top.u_checker.maps_done[0];
          f    = ccd_tb_top.u_checker.last_done_frame[0];
          if (ccd_tb_top.u_checker.aborts[0] != cut)
            $display("FIGURE %s_map: port 0 map of frame %0d cut by the next sync", figure, f);
          else
            $display("FIGURE %s_map: port 0 map of frame %0d, last record %0d cycles after its sync",
                     figure, f, ccd_tb_top.u_checker.last_build_cycles[0]);
          cut = ccd_tb_top.u_checker.aborts[0];
        end
      end
    join_none
  endtask

  // Port 0 runs the spread plan with queues that grow by up to 4,000 words a
  // frame and report after every map, and its syncs are a frame apart. Every
  // map is held to the deadline by the checker, so a design that walks the
  // overflow list at every base move stops the run at the first late map.
  task automatic review_overflow_walk(output int min_maps);
    ccd_port_cfg c;
    int n, round, from, longest, moves, steps, big, walk_builds, filings;
    n = frames(8, 3);
    if (!$value$plusargs("round=%d", round)) round = FRAME_WORDS;
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::overflow_walk_spread(round);
    review_fill(0, c, 0, 4000);
    configure(0, c);
    review_watch();
    review_walk_watch("review_overflow_walk");
    review_walk_record_watch("review_overflow_walk");
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    from = count(0);
    ccd_tb_top.u_checker.max_build_cycles[0] = -1;
    wait_all_frames(from + n, 8'h01);
    quiesce();

    // What the model's builds walked, from its maps that matched the design's
    moves       = 0;
    steps       = 0;
    big         = 0;
    walk_builds = 0;
    foreach (review_walk_moves[f]) begin
      moves += review_walk_moves[f];
      steps += review_walk_steps[f];
      if (review_walk_steps[f] > big) big = review_walk_steps[f];
      if (review_walk_moves[f] > 0) walk_builds++;
    end
    longest = model.events(0, "walk_longest");
    filings = model.events(0, "overflow");
    $display(
        "FIGURE review_overflow_walk: model walked %0d entries in %0d lists over %0d builds, at most %0d in one build and %0d in one select, longest list walked %0d entries, %0d insertions into the overflow lists, %0d builds with a walk (round %0d words)",
        steps, moves, review_walk_moves.size(), big, model.events(0, "walk_select"), longest,
        filings, walk_builds, round);
    if (build_figure("review_overflow_walk_last_record", round) > DEADLINE)
      fail("a map of the run missed the deadline");
    if (filings < WalkFilings)
      fail($sformatf("%0d keys filed into span and block lists, fewer than %0d", filings,
                     WalkFilings));
    if (walk_builds == 0) fail("no build walked a span or block list");
    final_checks();
    min_maps = n;
  endtask

  // ==========================================================================
  // review_overflow_spike
  // ==========================================================================

  localparam int SpikeRound = 2048;

  // Port 0 runs the backlogged plan of the review at a round of 2,048 words,
  // with every weight-1 T-CONT at 8,192 words a frame. Their finish keys are
  // then equal and 2^23 past their start tags, so the pass files all 1,020
  // into one span or block list and a single select walks them. Every map is
  // held to the deadline and compared with the model.
  task automatic review_overflow_spike(output int min_maps);
    ccd_port_cfg c;
    int n, from, most, most_frame;
    n = frames(6, 3);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::overflow_walk(SpikeRound, 0);
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    review_walk_watch("review_overflow_spike");
    review_walk_record_watch("review_overflow_spike");
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    from = count(0);
    ccd_tb_top.u_checker.max_build_cycles[0] = -1;
    wait_all_frames(from + n, 8'h01);
    quiesce();

    most       = 0;
    most_frame = -1;
    foreach (review_walk_select[f])
    if (review_walk_select[f] > most) begin
      most       = review_walk_select[f];
      most_frame = f;
    end
    $display(
        "FIGURE review_overflow_spike_walk: longest walk of one select %0d entries, in the build of the port 0 map of frame %0d, %0d insertions into the overflow lists over %0d builds",
        most, most_frame, model.events(0, "overflow"), review_walk_select.size());
    if (build_figure("review_overflow_spike_last_record", SpikeRound) > DEADLINE)
      fail("a map of the run missed the deadline");
    if (most < WalkLongest)
      fail($sformatf("no select walked %0d entries or more, the longest walked %0d", WalkLongest,
                     most));
    final_checks();
    min_maps = n;
  endtask

  // ==========================================================================
  // review_overflow_mass
  // ==========================================================================

  localparam int MassWalk = 2000;
  localparam int MassMoves = 1000;

  // Wait-to-ready moves of the model in the build of each map of port 0,
  // sampled when the checker queues the map: the most entries one select
  // moved and the entries that select walked. They are printed at once
  // because the map of the mass move can stop the run.
  int review_mass_moves [int];
  int review_mass_walked[int];

  task automatic review_mass_watch();
    fork
      forever begin
        ccd_expect e;
        int moved, walked, moves, steps, most;
        @(posedge ccd_tb_top.clk);
        if (ccd_tb_top.u_checker.expq[0].size() == 0) continue;
        e = ccd_tb_top.u_checker.expq[0][$];
        if (review_mass_moves.exists(e.frame)) continue;
        model.build_moves(0, moved, walked);
        model.build_walks(0, moves, steps, most);
        review_mass_moves[e.frame]  = moved;
        review_mass_walked[e.frame] = walked;
        $display(
            "FIGURE review_overflow_mass_select: model's build of the port 0 map of frame %0d, the select that moved most moved %0d entries to the ready calendar and walked %0d, the build walked %0d entries in %0d lists, at most %0d in one select, overflow lists %0d ready and %0d wait at its end",
            e.frame, moved, walked, steps, moves, most, model.overflow_entries(0, 0, CalReady),
            model.overflow_entries(0, 0, CalWait));
      end
    join_none
  endtask

  // Occupancy reports of one step of the mass move, sent at the start of a
  // frame so that all are stamped with it and read by the next build
  task automatic review_mass_reports(input int step);
    int frame, stamp, last;
    frame = count(0);
    last  = -1;
    stamp = frame;
    for (int i = 0; i < TCONTS; i++) if (ccd_plan::overflow_mass_report(step, i) >= 0) last = i;
    for (int i = 0; i < TCONTS; i++) begin
      int words;
      words = ccd_plan::overflow_mass_report(step, i);
      if (words < 0) continue;
      if (i == last)
        ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(frame, i, words), stamp);
      else void'(ccd_tb_top.u_framer.post(0, ccd_tb_top.u_framer.occupancy(frame, i, words)));
    end
    if (stamp != frame)
      fail($sformatf("reports of step %0d of the mass move stamped up to %0d, not in frame %0d",
                     step, stamp, frame));
  endtask

  // Port 0 runs the mass move plan and no queue of the framer answers a map.
  // The reports of four builds leave T-CONTs 0 to 1,019 with equal start
  // tags in block list 1 of the wait calendar, whose base T-CONT 1,023 set
  // in block 0 and then left, and a commit before the fourth build raises
  // max_rate. The first take of that build walks the block list and then the
  // span list and moves all 1,020 to the ready calendar in one select. Every
  // map is held to the deadline and compared with the model.
  task automatic review_overflow_mass(output int min_maps);
    ccd_port_cfg c, raised;
    int n, from, stamp, writes, most, most_frame, most_walked;
    bit admits;
    n = frames(7, ccd_plan::MASS_STEPS + 2);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::overflow_mass();
    ccd_plan::populate(0, c, 1'b0);
    for (int i = 0; i < TCONTS; i++) begin
      population.mode[0][i]    = QUEUE_IDLE;
      population.respond[0][i] = 1'b0;
    end
    configure(0, c);
    review_mass_watch();
    review_walk_record_watch("review_overflow_mass");
    start(8'h01, 1'b0);
    check_guaranteed = 1'b1;
    from = count(0);
    ccd_tb_top.u_checker.max_build_cycles[0] = -1;

    // One step a frame, the raise committed in the frame of the last
    for (int step = 0; step < ccd_plan::MASS_STEPS; step++) begin
      if (step == ccd_plan::MASS_STEPS - 1) begin
        host.settle(0);
        raised = c.copy();
        raised.tenant[0].max_rate = 16'hFFFF;
        host.program_port(0, raised, writes);
        host.commit(0, admits, stamp);
        if (!admits) fail("the plan with max_rate raised fails admission");
        if (stamp != from + step)
          fail($sformatf("max_rate commit stamped %0d, not in frame %0d", stamp, from + step));
      end
      review_mass_reports(step);
      if (count(0) != from + step)
        fail($sformatf("step %0d of the mass move ran into frame %0d", step, count(0)));
      wait_frames(0, 1);
    end
    note($sformatf("mass move planned in the build of the port 0 map of frame %0d",
                   from + ccd_plan::MASS_STEPS + 1));
    wait_all_frames(from + n, 8'h01);
    quiesce();

    most        = -1;
    most_frame  = -1;
    most_walked = 0;
    foreach (review_mass_moves[f])
    if (review_mass_moves[f] > most) begin
      most        = review_mass_moves[f];
      most_frame  = f;
      most_walked = review_mass_walked[f];
    end
    if (build_figure("review_overflow_mass_last_record", int'(c.port.max_alloc)) > DEADLINE)
      fail("a map of the run missed the deadline");
    if (most_walked < MassWalk || most < MassMoves)
      fail($sformatf(
           "no select walked %0d entries or more and moved %0d or more, the select that moved most (map of frame %0d) walked %0d and moved %0d",
           MassWalk, MassMoves, most_frame, most_walked, most));
    final_checks();
    min_maps = n;
  endtask

  // ==========================================================================
  // review_r32_tenants
  // ==========================================================================

  localparam int R32SyncStagger = 4200;

  // 30 to 60 reporting T-CONTs in 2 to 8 tenants at a round and grain of 32
  // words, a fifth of them with assured words, at random weights and rates
  function automatic ccd_port_cfg review_r32_tenants_plan();
    ccd_port_cfg c;
    do begin
      int tconts;
      int tenants;
      c                = ccd_plan::common();
      c.port.grain     = 16'd32;
      c.port.max_alloc = 16'd32;
      tconts           = $urandom_range(60, 30);
      tenants          = $urandom_range(8, 2);
      foreach (c.tenant[t]) c.tenant[t].weight = 6'($urandom_range(63, 0));
      for (int m = 0; m < tconts; m++) begin
        int i;
        do i = $urandom_range(TCONTS - 1, 0); while (c.tcont[i].enable);
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = 1'b1;
        c.tcont[i].tenant     = 4'((m < tenants) ? m : $urandom_range(tenants - 1, 0));
        c.tcont[i].onu        = 8'($urandom_range(ONUS - 1, 0));
        c.tcont[i].assured    = (m % 5 == 0) ? 16'($urandom_range(160, 8)) : 16'd0;
        c.tcont[i].nonassured = 16'($urandom_range(3000, 0));
        c.tcont[i].besteffort = 16'($urandom_range(3000, 0));
        c.tcont[i].weight_na  = 6'($urandom_range(63, 0));
        c.tcont[i].weight_be  = 6'($urandom_range(63, 0));
      end
    end while (!c.admits());
    return c;
  endfunction

  // Every port runs its own plan with queues that grow by 2,000 to 4,000
  // words a frame and report after every map. The syncs are a frame apart,
  // the first syncs of the ports 4,200 cycles apart, and every map is held to
  // the deadline and compared with the model.
  task automatic review_r32_tenants(output int min_maps);
    int n;
    n = frames(12, 4);
    watchdog(longint'(n + 20) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + R32SyncStagger * p;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      int tconts, tenants, assured;
      bit used[TENANTS];
      c = review_r32_tenants_plan();
      review_fill(p, c, 2000, 4000);
      configure(p, c);
      tconts  = 0;
      tenants = 0;
      assured = 0;
      foreach (used[t]) used[t] = 1'b0;
      foreach (c.tcont[i]) begin
        if (!c.tcont[i].enable) continue;
        tconts++;
        if (c.tcont[i].assured > 0) assured++;
        if (!used[c.tcont[i].tenant]) tenants++;
        used[c.tcont[i].tenant] = 1'b1;
      end
      note($sformatf("port %0d: %0d T-CONTs in %0d tenants, %0d with assured words", p, tconts,
                     tenants, assured));
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(n, '1);
    quiesce();
    for (int p = 0; p < PORTS; p++)
      $display(
          "FIGURE review_r32_tenants_port: port %0d latest finished map %0d cycles after its sync, %0d maps, %0d late or cut",
          p, ccd_tb_top.u_checker.max_build_cycles[p], ccd_tb_top.u_checker.maps_done[p],
          ccd_tb_top.u_checker.maps_late[p]);
    if (build_figure("review_r32_tenants_last_record", MAX_ALLOC_MIN) > DEADLINE)
      fail("a map of the run missed the deadline");
    final_checks();
    min_maps = PORTS * (n - 4);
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
      "review_late_drain":   review_late_drain(min_maps);
      "review_spent_hold":   review_spent_hold(min_maps);
      "review_late_owed":    review_late_owed(min_maps);
      "review_move_all":     review_move_all(min_maps);
      "review_weight_toggle": review_weight_toggle(min_maps);
      "review_overflow_walk": review_overflow_walk(min_maps);
      "review_overflow_spike": review_overflow_spike(min_maps);
      "review_overflow_mass": review_overflow_mass(min_maps);
      "review_r32_tenants":  review_r32_tenants(min_maps);
      default:               fail($sformatf("no test named %s", name));
    endcase
  endtask
