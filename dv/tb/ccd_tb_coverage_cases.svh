// ============================================================================
// ccd_tb_coverage_cases.svh  Directed cases for the coverage plan
// ============================================================================

  // These cases time their stimulus from signals inside the block, which a
  // netlist does not keep
`ifndef CCD_NETLIST

  // ==========================================================================
  // Common tasks
  // ==========================================================================

  function automatic void expect_result(string what, result_e got, result_e want);
    if (got != want) fail($sformatf("%s gave %s, %s expected", what, got.name(), want.name()));
  endfunction

  // Stop at the falling edge before the clock edge that raises port p's sync,
  // so that a transfer started here is accepted in the sync cycle
  task automatic before_sync(input int p);
    do @(negedge ccd_tb_top.clk);
    while (!(ccd_tb_top.sync_run && ccd_tb_top.sync_armed && ccd_tb_top.sync_count_down[p] == 0));
  endtask

  // Cycle in which frame_sync[p] is next seen high
  task automatic sync_cycle(input int p, output longint cycle);
    do @(negedge ccd_tb_top.clk); while (!ccd_tb_top.frame_sync[p]);
    #0.1;
    cycle = cycle_now;
  endtask

  // The framer holds no record to offer now. Reports that wait for a later
  // frame are left out, because the population keeps some in every frame.
  task automatic wait_framer_idle();
    longint limit;
    limit = cycle_now + FRAME_CYCLES;
    forever begin
      bit busy;
      busy = ccd_tb_top.u_framer.current_valid || ccd_tb_top.u_framer.queued() > 0;
      for (int p = 0; p < PORTS; p++) if (ccd_tb_top.u_framer.ready_q[p].size() > 0) busy = 1'b1;
      if (!busy) break;
      if (cycle_now >= limit) begin
        fail("the framer still had reports to offer after a frame");
        break;
      end
      @(posedge ccd_tb_top.clk);
    end
  endtask

  // Pass of port 0 reading the demand of T-CONT i in this cycle
  function automatic bit demand_read(int i);
    return ccd_tb_top.u_dut.sla_ing_dem_req_valid && ccd_tb_top.u_dut.sla_ing_dem_req_port == 0 &&
        ccd_tb_top.u_dut.sla_ing_dem_req_tcont == TCONT_W'(i);
  endfunction

  function automatic bit port_in_phase(phase_e phase);
    for (int p = 0; p < PORTS; p++) if (ccd_tb_top.u_dut.seq_all_phase[p] == phase) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // cover_host
  // ==========================================================================

  // Result codes, accesses during the sweep and during the snapshot copy, a
  // commit, a hint and a report in the cycle of their port's sync, a repeated
  // report and a report that meets the pass
  task automatic cover_host(output int min_maps);
    localparam int HINTED = 903;
    localparam int REPORTED = 16;
    localparam int TRIES = 3;
    ccd_port_cfg        c;
    logic        [31:0] data [4];
    result_e            res;
    longint             seen;
    int n, stamp, writes, hits;
    bit admits;

    n = frames(8, 8);
    watchdog(longint'(n + 30) * FRAME_CYCLES);

    // Indirect read while the tables are swept
    assert_reset();
    cycles(8);
    release_reset();
    host.ind_read(0, TABLE_TENANT, 0, 1'b0, 1'b1, data, res);
    expect_result("indirect read during the sweep", res, RESULT_BUSY);
    wait_init();

    c = ccd_plan::guaranteed();
    c.tcont[HINTED].enable = 1'b1;
    c.tcont[HINTED].onu = 8'd241;
    c.placement[0] = '{
        phase: 8'd0,
        period_log: 3'd0,
        cooperative: 1'b1,
        enable: 1'b1,
        tcont: 10'(HINTED),
        words: 16'd1000,
        start: 16'd30000
    };
    ccd_plan::populate(0, c, 1'b0);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    check_placements = 1'b1;
    check_hints      = 1'b1;

    // Each refusal code, against the model in the host and the rule here,
    // once the commit of the start-up has been taken and copied forward so
    // that no BUSY comes first
    host.settle(0);
    host.ind_read(0, 7, 0, 1'b0, 1'b1, data, res);
    expect_result("read of table 7", res, RESULT_BAD_TABLE);
    encode_entry(c, TABLE_TENANT, 0, data);
    host.ind_write(0, TABLE_STATS_LIVE, 0, data, res);
    expect_result("write of the live statistics", res, RESULT_BAD_TABLE);
    host.ind_read(0, TABLE_TENANT, TENANTS + 4, 1'b0, 1'b1, data, res);
    expect_result("read of tenant 20", res, RESULT_BAD_INDEX);
    encode_entry(c, TABLE_TCONT, 0, data);
    data[0] = fput(data[0], "TCONT_D0_FIXED", 5);
    host.ind_write(0, TABLE_TCONT, 0, data, res);
    expect_result("T-CONT with 5 fixed words", res, RESULT_BAD_VALUE);
    host.command(0, CMD_NONE, res, stamp);
    expect_result("CMD operation 0", res, RESULT_BAD_VALUE);
    host.reg_expect_slverr(12'h04C);

    // Statistics read while the accepting sync copies the snapshot
    host.settle(0);
    c = mirror.shadow[0].copy();
    c.tcont[8].fixed = 16'd48;
    host.program_port(0, c, writes);
    host.commit(0, admits, stamp);
    if (!admits) fail("plan of the snapshot case fails admission");
    wait_frames(0, 1);
    for (int row = 0; row < 4; row++) begin
      logic [31:0] snapshot_row[4];
      host.stats_row(0, 1'b1, row, snapshot_row);
    end

    // Commit written in the cycle of the sync, so it flips at that sync
    hits = 0;
    for (int attempt = 0; attempt < TRIES && hits == 0; attempt++) begin
      host.settle(0);
      c = mirror.shadow[0].copy();
      c.tcont[16].fixed = 16'(c.tcont[16].fixed + 16);
      host.program_port(0, c, writes);
      before_sync(0);
      fork
        sync_cycle(0, seen);
      join_none
      host.commit(0, admits, stamp);
      wait fork;
      if (!admits) fail("plan of the commit case fails admission");
      if (host.last_write_cycle == seen) hits++;
    end
    if (hits == 0) fail($sformatf("no commit met its sync in %0d tries", TRIES));

    // Hint in the cycle of the sync that starts its build, two frames ahead
    hits = 0;
    ccd_tb_top.u_hint.gap_max = 0;
    for (int attempt = 0; attempt < TRIES && hits == 0; attempt++) begin
      while (ccd_tb_top.u_hint.pending() > 0) @(posedge ccd_tb_top.clk);
      before_sync(0);
      fork
        sync_cycle(0, seen);
      join_none
      ccd_tb_top.u_hint.post(0, HINTED, 200 + 100 * attempt, 2);
      wait fork;
      while (ccd_tb_top.u_hint.pending() > 0) @(posedge ccd_tb_top.clk);
      if (ccd_tb_top.u_hint.last_transfer_cycle == seen) hits++;
    end
    if (hits == 0) fail($sformatf("no hint met its sync in %0d tries", TRIES));
    if (ccd_tb_top.u_hint.timely[0] < 1) fail("hint in the sync cycle was not timely");

    // Report in the cycle of its port's sync, stamped before the sync
    hits = 0;
    for (int attempt = 0; attempt < TRIES && hits == 0; attempt++) begin
      int id;
      wait_framer_idle();
      before_sync(0);
      fork
        sync_cycle(0, seen);
      join_none
      id = ccd_tb_top.u_framer.post(
          0, ccd_tb_top.u_framer.occupancy(count(0), REPORTED, 300 + attempt)
      );
      wait fork;
      while (ccd_tb_top.u_framer.manual_done_id < id) @(posedge ccd_tb_top.clk);
      if (ccd_tb_top.u_framer.manual_cycle == seen) hits++;
    end
    if (hits == 0) fail($sformatf("no report met its sync in %0d tries", TRIES));

    // Two reports of one T-CONT with one stamp, the later one used
    hits = 0;
    for (int attempt = 0; attempt < TRIES && hits == 0; attempt++) begin
      int first_stamp;
      ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0), REPORTED, 900),
                               first_stamp);
      ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0), REPORTED, 40), stamp);
      if (stamp == first_stamp) hits++;
    end
    if (hits == 0) fail($sformatf("no two reports shared a stamp in %0d tries", TRIES));

    // Report accepted while the pass reads the demand of its T-CONT
    hits = 0;
    for (int attempt = 0; attempt < TRIES && hits == 0; attempt++) begin
      longint visit, limit;
      int id;
      visit = -1;
      wait_framer_idle();
      limit = cycle_now + 2 * FRAME_CYCLES;
      do @(negedge ccd_tb_top.clk);
      while (!demand_read(REPORTED - 2) && cycle_now < limit);
      if (cycle_now >= limit) begin
        fail($sformatf("the pass read no demand of T-CONT %0d in two frames", REPORTED - 2));
        break;
      end
      id = ccd_tb_top.u_framer.post(
          0, ccd_tb_top.u_framer.occupancy(count(0), REPORTED, 500 + attempt)
      );
      for (int wait_cycles = 0; wait_cycles < 64 && visit < 0; wait_cycles++) begin
        @(negedge ccd_tb_top.clk);
        if (demand_read(REPORTED)) visit = cycle_now;
      end
      while (ccd_tb_top.u_framer.manual_done_id < id) @(posedge ccd_tb_top.clk);
      if (visit >= 0 && ccd_tb_top.u_framer.manual_cycle - visit <= 16 &&
          visit - ccd_tb_top.u_framer.manual_cycle <= 16)
        hits++;
    end
    if (hits == 0) fail($sformatf("no report met the visit of its T-CONT in %0d tries", TRIES));

    wait_all_frames(n, 8'h01);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // cover_reset_phases
  // ==========================================================================

  // Reset asserted while a port is in each build phase in turn, then normal
  // service. The tables are empty between resets, so every phase is short
  // except the pass, and each one is waited for cycle by cycle.
  task automatic cover_reset_phases(output int min_maps);
    localparam int Phases = 5;
    ccd_port_cfg c;
    phase_e      wanted[Phases];
    bit          cut   [Phases];
    longint limit;
    int     n;

    wanted = '{PHASE_BOUNDARY, PHASE_PASS, PHASE_CAPACITY, PHASE_SURPLUS, PHASE_PACKING};
    n = frames(6, 6);
    watchdog(longint'(n + 30) * FRAME_CYCLES);
    bring_up();

    for (int round = 0; round < Phases; round++) begin
      int target;
      target = -1;
      for (int w = Phases - 1; w >= 0; w--) if (!cut[w]) target = w;
      if (target < 0) break;
      ccd_tb_top.sync_run = 1'b1;
      limit = cycle_now + 2 * FRAME_CYCLES;
      do settled_edge(); while (!port_in_phase(wanted[target]) && cycle_now < limit);
      if (cycle_now >= limit) begin
        fail($sformatf("no port reached phase %s in two frames", wanted[target].name()));
        break;
      end
      for (int w = 0; w < Phases; w++) if (port_in_phase(wanted[w])) cut[w] = 1'b1;
      note($sformatf("reset with a port in phase %s", wanted[target].name()));
      reset_now();
      cycles(10);
      release_reset();
      wait_init();
    end
    foreach (cut[w]) if (!cut[w]) fail($sformatf("no reset in phase %s", wanted[w].name()));

    // Normal service after the last reset
    c = ccd_plan::guaranteed();
    ccd_plan::populate(0, c, 1'b0);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(n, 8'h01);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // cover_set_aside
  // ==========================================================================

  // Fixed grants take all but a few records of the budget, so most of the
  // surplus T-CONTs are set aside in every frame. Each surplus T-CONT has a
  // tenant of its own, so the words of a tenant in a map are the words of
  // its T-CONT.
  task automatic cover_set_aside(output int min_maps);
    localparam int FIXED_TCONTS = 250;
    localparam int SURPLUS_FIRST = 1000;
    localparam int SURPLUS_TCONTS = 12;
    ccd_port_cfg c;
    int n, budget, from, last, served, served_min, served_max, judged;

    n = frames(6, 5);
    watchdog(longint'(n + 30) * FRAME_CYCLES);
    bring_up();

    c = ccd_plan::common();
    for (int i = 0; i < FIXED_TCONTS; i++) begin
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].fixed     = 16'(MIN_GRANT);
      c.tcont[i].tenant    = 4'(TENANTS - 1);
    end
    for (int m = 0; m < SURPLUS_TCONTS; m++) begin
      c.tcont[SURPLUS_FIRST+m].enable     = 1'b1;
      c.tcont[SURPLUS_FIRST+m].reporting  = 1'b1;
      c.tcont[SURPLUS_FIRST+m].nonassured = 16'd8192;
      c.tcont[SURPLUS_FIRST+m].tenant     = 4'(m);
    end
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    from = count(0) + 2;
    wait_all_frames(n, 8'h01);
    quiesce();

    // Budget of the surplus phase: the records left by the fixed grants, as
    // no region is placed and no T-CONT is polled
    budget = MAX_RECORDS - FIXED_TCONTS;
    last   = ccd_tb_top.u_checker.last_done_frame[0];
    judged = 0;
    served_min = SURPLUS_TCONTS;
    served_max = 0;
    for (int f = from; frame_diff(f, last) <= 0; f++) begin
      served = 0;
      for (int m = 0; m < SURPLUS_TCONTS; m++)
      if (ccd_tb_top.u_checker.map_words(0, f, m) > 0) served++;
      if (served < served_min) served_min = served;
      if (served > served_max) served_max = served;
      if (served != budget)
        fail($sformatf(
             "map of frame %0d served %0d of %0d surplus T-CONTs, a budget of %0d expected",
             f,
             served,
             SURPLUS_TCONTS,
             budget
             ));
      judged++;
    end
    $display(
        "FIGURE cover_set_aside: %0d maps, %0d to %0d of %0d surplus T-CONTs served, budget %0d",
        judged, served_min, served_max, SURPLUS_TCONTS, budget);
    if (judged < 3) fail($sformatf("%0d maps judged, at least 3 needed", judged));
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

`endif

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_coverage_case(input string name, output int min_maps);
    min_maps = 0;
`ifndef CCD_NETLIST
    case (name)
      "cover_host":         cover_host(min_maps);
      "cover_reset_phases": cover_reset_phases(min_maps);
      "cover_set_aside":    cover_set_aside(min_maps);
      default:              fail($sformatf("no test named %s", name));
    endcase
`else
    fail($sformatf("no test named %s in a netlist run", name));
`endif
  endtask
