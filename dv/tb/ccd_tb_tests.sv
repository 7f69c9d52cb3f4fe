// ============================================================================
// ccd_tb_tests.sv  Test scenarios of the top-level testbench
// ============================================================================

module ccd_tb_tests;

  import ccd_pkg::*;
  import ccd_model_pkg::*;
  import ccd_tb_pkg::*;
  import ccd_host_pkg::*;
  import ccd_tb_plan_pkg::*;

  localparam int FRAME_CYCLES = FRAME_WORDS;
  localparam int INIT_CYCLES = 1200;
  localparam int SHARE_FRAMES = 64;
  localparam int WRAP_FRAMES = 64;

  ccd_host host;
  int      frames_arg;
  int      ready_arg;
  longint  release_cycle;
  longint  init_low_ar_cycle;
  longint  forced_cycle;
  bit      reading;
  int      commits_accepted  [PORTS];
  int      commits_rejected  [PORTS];
  int      commit_stamps     [PORTS] [$];
  bit      host_busy = 1'b0;
  int      quiet_stamps      [PORTS] [$];
  int      init_frame        [PORTS];

  // ==========================================================================
  // Plumbing
  // ==========================================================================

  task automatic cycles(input int n);
    repeat (n) @(posedge ccd_tb_top.clk);
  endtask

  task automatic rd(input int unsigned addr, output logic [31:0] data);
    host.reg_read(12'(addr), data);
  endtask

  task automatic wr(input int unsigned addr, input logic [31:0] data);
    host.reg_write(12'(addr), data);
  endtask

  // A run too short to reach the events of its test fails
  function automatic int frames(int wanted, int least);
    int n;
    n = (frames_arg > 0) ? frames_arg : wanted;
    if (n < least)
      fail($sformatf("%0d frames are too few for this test, which needs %0d", n, least));
    return n;
  endfunction

  function automatic int count(int p);
    return int'(ccd_tb_top.tb_frame_count[p]);
  endfunction

  function automatic void watchdog(longint budget);
    ccd_tb_top.watchdog_cycles = cycle_now + budget;
  endfunction

  // Wait until port p has seen n more syncs
  task automatic wait_frames(input int p, input int n);
    int target;
    target = count(p) + n;
    while (frame_diff(count(p), target) < 0) @(posedge ccd_tb_top.clk);
  endtask

  // Wait until every port has reached frame count f
  task automatic wait_all_frames(input int f, input logic [PORTS-1:0] ports);
    for (int p = 0; p < PORTS; p++)
      if (ports[p]) while (frame_diff(count(p), f) < 0) @(posedge ccd_tb_top.clk);
  endtask

  // Indirect accesses and quiet requests are sequences of several register
  // writes through shared registers, so ports working in parallel take turns.
  task automatic host_take();
    while (host_busy) @(posedge ccd_tb_top.clk);
    host_busy = 1'b1;
  endtask

  function automatic void host_give();
    host_busy = 1'b0;
  endfunction

  // Wait for the next map of port p to end
  task automatic wait_map(input int p);
    int done;
    done = ccd_tb_top.u_checker.maps_done[p];
    while (ccd_tb_top.u_checker.maps_done[p] == done) @(posedge ccd_tb_top.clk);
  endtask

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  // Asserted between clock edges, as an asynchronous reset may be
  task automatic assert_reset();
    #0.7;
    reset_now();
  endtask

  // Asserted at once, by a caller already between clock edges
  function automatic void reset_now();
    ccd_tb_top.rst_n    = 1'b0;
    ccd_tb_top.sync_run = 1'b0;
    model.reset();
    mirror.reset();
    population.clear_queues();
  endfunction

  // Wait for a clock edge and for the values it assigns
  task automatic settled_edge();
    @(posedge ccd_tb_top.clk);
    #0.7;
  endtask

  task automatic release_reset();
    @(negedge ccd_tb_top.clk);
    ccd_tb_top.rst_n = 1'b1;
    release_cycle = cycle_now;
  endtask

  // The sweep ends within 1,200 cycles of the block leaving reset
  task automatic wait_init();
    logic [31:0] status;
    logic [31:0] caps;
    forever begin
      rd(rc("REG_STATUS"), status);
      if ((status & rc("STATUS_INIT_DONE")) != 0) break;
      init_low_ar_cycle = host.last_ar_cycle;
      if (init_low_ar_cycle - release_cycle > INIT_CYCLES + 2) begin
        fail(
            $sformatf(
            "initialization still running %0d cycles after reset", init_low_ar_cycle - release_cycle
            ));
        break;
      end
    end
    model.init_done();
    host.reg_expect(rc("REG_ID"), 32'hFFFF_FFFF, rc("ID_VALUE"), "ID");
    rd(rc("REG_CAPS"), caps);
    if (fget(
            caps, "CAPS_PORTS"
        ) != rc(
            "PORTS"
        ) || fget(
            caps, "CAPS_TENANTS"
        ) != rc(
            "TENANTS"
        ) || fget(
            caps, "CAPS_TCONTS"
        ) != rc(
            "TCONTS"
        ))
      fail($sformatf("CAPS reads 0x%08h", caps));
    host.irq_check(rc("IRQ_INIT_DONE"), 1'b1);
  endtask

  task automatic bring_up();
    assert_reset();
    cycles(8);
    release_reset();
    wait_init();
    for (int p = 0; p < PORTS; p++) init_frame[p] = count(p);
  endtask

  // ==========================================================================
  // Configuration plans
  // ==========================================================================






  // Write a plan and commit it; the flip follows at the next sync
  task automatic configure(input int p, input ccd_port_cfg plan);
    int writes, stamp;
    bit admits;
    host.program_port(p, plan, writes);
    host.commit(p, admits, stamp);
    if (!admits) fail($sformatf("plan of port %0d fails admission", p));
  endtask

  // First occupancy of every reporting queue, sent once the first builds have run
  task automatic prime(input logic [PORTS-1:0] ports);
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      if (!ports[p]) continue;
      c = mirror.active[p];
      for (int i = 0; i < TCONTS; i++)
      if (c.tcont[i].enable && c.tcont[i].reporting && population.mode[p][i] != QUEUE_IDLE)
        void'(ccd_tb_top.u_framer.post(
            p, ccd_tb_top.u_framer.occupancy(count(p), i, population.queue[p][i])
        ));
    end
  endtask

  task automatic start(input logic [PORTS-1:0] ports, input bit do_prime);
    note($sformatf(
         "traffic starts %0d cycles after reset, after %0d host accesses",
         cycle_now - release_cycle,
         host.accesses
         ));
    ccd_tb_top.u_framer.enable = 1'b1;
    ccd_tb_top.sync_run = 1'b1;
    wait_all_frames(2, '1);
    if (do_prime) prime(ports);
  endtask

  // ==========================================================================
  // End of a test
  // ==========================================================================

  // Stop the syncs and let every predicted map arrive
  task automatic quiesce();
    longint limit;
    ccd_tb_top.sync_run = 1'b0;
    limit = cycle_now + 2 * FRAME_CYCLES;
    forever begin
      bit outstanding;
      outstanding = 1'b0;
      for (int p = 0; p < PORTS; p++)
      if (ccd_tb_top.u_checker.expq[p].size() > 0) outstanding = 1'b1;
      if (!outstanding) break;
      if (cycle_now > limit) begin
        fail("maps still outstanding two frames after the last sync");
        break;
      end
      @(posedge ccd_tb_top.clk);
    end
    cycles(256);
  endtask

  // Registers and statistics of a quiet block against the model
  task automatic final_checks();
    logic [31:0] data;
    for (int p = 0; p < PORTS; p++) host.settle(p);
    for (int p = 0; p < PORTS; p++) begin
      rd(ccd_regs_port_frame(p), data);
      if (data[15:0] != 16'(count(p)) || int'(data[15:0]) != model.frame_count(p))
        fail($sformatf(
             "PORT_FRAME(%0d) reads %0d, testbench %0d, model %0d",
             p,
             data[15:0],
             count(
                 p
             ),
             model.frame_count(
                 p
             )
             ));
      // BUDGET_SHORT is not specified after a surplus phase cut by an overrun
      host.port_flags_check(p, (model.port_flags(p) & 8) != 0 ? 32'hF : 32'h1F);
      host.stats_check(p, 1'b0);
      host.stats_check(p, 1'b1);
    end
    rd(rc("REG_STATUS"), data);
    if (data != model.status())
      fail($sformatf("STATUS reads 0x%08h, model 0x%08h", data, model.status()));
    host.irq_check(rc("IRQ_ALL"), 1'b0);
  endtask

  // ==========================================================================
  // guaranteed
  // ==========================================================================

  task automatic test_guaranteed(output int min_maps);
    int n;
    n = frames(200, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::guaranteed();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(n, '1);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // occupancy_bound
  // ==========================================================================

  task automatic test_occupancy_bound(output int min_maps);
    int n;
    n = frames(100, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::load();
      ccd_plan::populate(p, c, 1'b0);
      for (int i = 0; i < TCONTS; i += 64) population.rate[p][i+4] = 0;

      // One queue each that no new words join, so their grants meet the bound
      for (int i = 8; i < TCONTS; i += 64) begin
        population.rate[p][i]  = 0;
        population.queue[p][i] = 300 + 50 * (i / 64);
      end
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    check_bound      = 1'b1;
    wait_all_frames(n, '1);
    quiesce();
    if (ccd_tb_top.u_checker.bound_checked == 0)
      fail("no grant was checked against the demand bound");
    $display("FIGURE occupancy_bound: %0d grants checked, %0d equal to the bound, %0d polls",
             ccd_tb_top.u_checker.bound_checked, ccd_tb_top.u_checker.bound_tight,
             ccd_tb_top.u_checker.polls_seen);
    if (ccd_tb_top.u_checker.bound_tight == 0)
      fail("no grant reached the demand bound, so the bound never limited a grant");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // stale_report
  // ==========================================================================

  task automatic test_stale_report(output int min_maps);
    localparam int A = 4;
    localparam int B = 8;
    localparam int C = 12;
    ccd_port_cfg c;
    int stamp, total, granted_frames, first, poll_frame, interval, n;
    logic [31:0] row[4];

    n = frames(60, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c                     = ccd_plan::common();
    c.port.poll_interval  = 8'd4;
    c.tcont[A].enable     = 1'b1;
    c.tcont[A].reporting  = 1'b1;
    c.tcont[A].nonassured = 16'd400;
    c.tcont[B].enable     = 1'b1;
    c.tcont[B].reporting  = 1'b1;
    c.tcont[C].enable     = 1'b1;
    c.tcont[C].reporting  = 1'b1;
    c.tcont[C].assured    = 16'd64;
    ccd_plan::populate(0, c, 1'b1);
    population.respond[0][A] = 1'b0;
    population.respond[0][B] = 1'b0;
    population.mode[0][A]    = QUEUE_IDLE;
    population.mode[0][B]    = QUEUE_IDLE;
    configure(0, c);
    interval = c.port.poll_interval;
    ccd_tb_top.u_checker.watch_port = 0;
    ccd_tb_top.u_checker.watch_tcont = '{A, B, C, 0};
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    wait_frames(0, 3);

    // Demand stays exact while the report ages past four frames
    ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0), A, 5000), stamp);
    wait_frames(0, 24);
    total = 0;
    granted_frames = 0;
    first = stamp + 2;
    foreach (ccd_tb_top.u_checker.watch_log[m]) begin
      int f, w;
      f = ccd_tb_top.u_checker.watch_log[m].frame;
      w = ccd_tb_top.u_checker.watch_log[m].words[0];
      if (frame_diff(f, first) < 0) begin
        if (w != 0 && w != MIN_GRANT)
          fail($sformatf("T-CONT %0d granted %0d words before its report", A, w));
        continue;
      end
      if (w == 0 && total > 0) break;
      if (w == MIN_GRANT && total == 0) continue;
      total += w;
      granted_frames++;
    end
    if (total > 5000 || total < 5000 - (MIN_GRANT - 1))
      fail($sformatf("report of 5000 words gave %0d words over %0d frames", total, granted_frames));
    if (granted_frames <= HISTORY)
      fail($sformatf("report served within %0d frames, so it never aged past four", granted_frames
           ));
    note($sformatf("report of 5000 words served %0d words over %0d frames", total, granted_frames));

    // A report older than four frames is stale and counted
    ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0) - 6, A, 3000), stamp);
    wait_frames(0, 2);
    wait_map(0);
    host.stats_row(0, 1'b0, TENANTS, row);
    if (fget(row[2], "STATS_PORT_D2_STALE") != 1)
      fail($sformatf(
           "stale counter reads %0d after one stale report", fget(row[2], "STATS_PORT_D2_STALE")));
    host.irq_check(rc("IRQ_STALE"), 1'b1);

    // A zero report, then a poll once the grant is poll_interval frames old
    ccd_tb_top.u_checker.watch_log.delete();
    poll_frame = -1;
    while (poll_frame < 0) begin
      wait_map(0);
      if (ccd_tb_top.u_checker.watch_log[$].words[1] != 0)
        poll_frame = ccd_tb_top.u_checker.watch_log[$].frame;
      if (ccd_tb_top.u_checker.watch_log.size() > 3 * interval) begin
        fail("T-CONT without demand never polled");
        break;
      end
    end
    if (poll_frame >= 0) begin
      int next;
      while (frame_diff(count(0), poll_frame) < 0) @(posedge ccd_tb_top.clk);
      ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(poll_frame, B, 0), stamp);
      ccd_tb_top.u_checker.watch_log.delete();
      next = -1;
      while (next < 0 && ccd_tb_top.u_checker.watch_log.size() <= interval + 3) begin
        wait_map(0);
        if (ccd_tb_top.u_checker.watch_log[$].words[1] != 0) begin
          next = ccd_tb_top.u_checker.watch_log[$].frame;
          if (ccd_tb_top.u_checker.watch_log[$].words[1] != MIN_GRANT)
            fail($sformatf("poll of %0d words", ccd_tb_top.u_checker.watch_log[$].words[1]));
        end
      end
      if (next < 0 || frame_diff(next, poll_frame) != interval + 1)
        fail($sformatf(
             "grant in frame %0d, poll of frame %0d expected after a zero report",
             next,
             poll_frame + interval + 1
             ));
    end

    wait_all_frames(n, 8'h01);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 6);
  endtask

  // ==========================================================================
  // backpressure_overrun
  // ==========================================================================

  task automatic test_backpressure_overrun(output int min_maps);
    int n, stall_end;
    logic [31:0] row  [4];
    logic [31:0] data;
    n = frames(20, 11);
    watchdog(longint'(n + 50) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + 400 * p;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::full();
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    start('1, 1'b1);
    wait_frames(PORTS - 1, 6);

    // One sync of every port falls inside the stall
    cycles(100);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
    wait_frames(PORTS - 1, 1);
    cycles(1000);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_RANDOM;
    wait_frames(PORTS - 1, 3);
    ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;
    stall_end = count(PORTS - 1);
    wait_all_frames(stall_end + n - 10, '1);
    quiesce();

    for (int p = 0; p < PORTS; p++) begin
      host.stats_row(p, 1'b0, TENANTS, row);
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
    rd(rc("REG_IRQ_STATUS"), data);
    if ((data & rc("IRQ_OVERRUN")) == 0) fail("OVERRUN cause not raised");
    final_checks();
    min_maps = PORTS * (n - 6);
  endtask

  // ==========================================================================
  // reset_traffic
  // ==========================================================================

  task automatic test_reset_traffic(output int min_maps);
    logic   [31:0] data;
    logic   [31:0] status;
    longint        limit;
    int            n;
    int            framer_gap;
    int            hint_gap;
    if ($test$plusargs("short")) begin
      test_reset_short(min_maps);
      return;
    end
    n = frames(10, 6);
    watchdog(longint'(2 * n + 60) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::guaranteed();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    ccd_tb_top.ready_mode = ccd_tb_top.READY_RANDOM;
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(4, '1);

    // Reset while a map, a report, a hint and a register read are in flight.
    // A map record waiting for TREADY is held by keeping TREADY low, as the
    // stream rules keep it valid. Reports, hints and reads are then offered
    // back to back, each counted by the model only when it is accepted.
    limit = cycle_now + 2 * FRAME_CYCLES;
    do begin
      settled_edge();
    end while (!(ccd_tb_top.m_axis_grant_tvalid && !ccd_tb_top.m_axis_grant_tready) &&
               cycle_now < limit);
    if (cycle_now >= limit) fail("no map record waited for TREADY in two frames");
    ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
    framer_gap = ccd_tb_top.u_framer.gap_max;
    hint_gap = ccd_tb_top.u_hint.gap_max;
    ccd_tb_top.u_framer.gap_max = 0;
    ccd_tb_top.u_hint.gap_max = 0;
    reading = 1'b1;
    fork
      while (reading) rd(rc("REG_STATUS"), status);
    join_none
    limit = cycle_now + 64;
    forever begin
      while (ccd_tb_top.u_framer.queued() < 2)
      void'(ccd_tb_top.u_framer.post(
          0, ccd_tb_top.u_framer.occupancy(count(0), 16, population.queue[0][16])
      ));
      while (ccd_tb_top.u_hint.queued() < 2) ccd_tb_top.u_hint.post(0, 5, 100, 3);
      if (ccd_tb_top.m_axis_grant_tvalid && ccd_tb_top.s_axis_report_tvalid &&
          ccd_tb_top.s_axis_hint_tvalid && host.read_open)
        break;
      if (cycle_now >= limit) begin
        fail("no moment with a map, a report, a hint and a read in flight");
        break;
      end
      settled_edge();
    end
    reading = 1'b0;
    reset_now();
    ccd_tb_top.ready_mode = ccd_tb_top.READY_RANDOM;
    ccd_tb_top.u_framer.gap_max = framer_gap;
    ccd_tb_top.u_hint.gap_max = hint_gap;
    cycles(10);

    // First cycle after reset: a read must answer, stream transfers must wait
    void'(ccd_tb_top.u_framer.post(0, ccd_tb_top.u_framer.occupancy(0, 16, 100)));
    ccd_tb_top.u_hint.post(0, 5, 100, 3);
    ccd_tb_top.u_framer.manual_cycle = -1;
    ccd_tb_top.u_hint.last_transfer_cycle = -1;
    release_reset();
    forced_cycle = -1;
    fork
      begin
        cycles(5);
        @(negedge ccd_tb_top.clk);
        ccd_tb_top.sync_force[3] = 1'b1;
        @(posedge ccd_tb_top.clk);
        forced_cycle = cycle_now + 1;
      end
    join_none
    host.reg_expect(rc("REG_ID"), 32'hFFFF_FFFF, rc("ID_VALUE"), "ID after reset");
    if (host.last_ar_cycle > release_cycle + 4)
      fail($sformatf("read after reset accepted %0d cycles late", host.last_ar_cycle - release_cycle
           ));
    init_low_ar_cycle = -1;
    wait_init();
    if (forced_cycle < 0 || init_low_ar_cycle <= forced_cycle)
      fail("initialization ended before the sync placed in it, so the case was not reached");
    cycles(64);
    if (ccd_tb_top.u_framer.manual_cycle < 0 || ccd_tb_top.u_hint.last_transfer_cycle < 0)
      fail("record offered after reset was never taken");
    if (ccd_tb_top.u_framer.manual_cycle <= init_low_ar_cycle ||
        ccd_tb_top.u_hint.last_transfer_cycle <= init_low_ar_cycle)
      fail("stream transfer accepted during initialization");
    rd(ccd_regs_port_frame(3), data);
    if (data[15:0] != 16'd1 || model.frame_count(3) != 1)
      fail($sformatf(
           "sync during initialization: PORT_FRAME(3) reads %0d, model %0d",
           data[15:0],
           model.frame_count(
               3
           )
           ));

    // Normal service again
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::guaranteed();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    start('1, 1'b1);
    wait_all_frames(n, '1);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // Fixed and assured service of 64 T-CONTs in four tenants, written over
  // the reset values, so that a port is programmed in about 130 writes
  function automatic ccd_port_cfg reset_short_plan();
    ccd_port_cfg c;
    c = new();
    foreach (c.profile[j]) c.profile[j].overhead = 8'(24 + 8 * j);
    for (int t = 0; t < 4; t++) begin
      c.tenant[t].enable   = 1'b1;
      c.tenant[t].weight   = 6'(2 * t);
      c.tenant[t].max_rate = 16'hFFFF;
    end
    for (int m = 0; m < 64; m++) begin
      int i;
      i                     = 16 * m;
      c.onu[m].profile      = 2'(m % PROFILES);
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = m % 2 == 0;
      c.tcont[i].alloc_id   = 14'(1024 + i);
      c.tcont[i].onu        = 8'(m);
      c.tcont[i].tenant     = 4'(m % 4);
      c.tcont[i].fixed      = (m % 3 == 0) ? 16'(32 + 16 * (m % 4)) : 16'd0;
      c.tcont[i].assured    = 16'(32 + 16 * (m % 6));
      c.tcont[i].nonassured = 16'(100 * (m % 5));
      c.tcont[i].weight_na  = 6'(m % 8);
    end
    return c;
  endfunction

  // Every port from empty tables, with a slow stream
  task automatic reset_short_service();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = reset_short_plan();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    ccd_tb_top.ready_mode = ccd_tb_top.READY_RANDOM;
    start('1, 1'b1);
  endtask

  // Resets of one to five cycles in turn, each 2,000 to 5,000 cycles after a
  // sync of one port while every port runs. After each the tables are
  // written and traffic starts again as after power-up, the frames asked for
  // are run, and every map, register and counter is compared with the model.
  //
  // Each reset is asserted just after an edge at which the pass asked for a
  // demand, so that a checker of that request's answer finds its request
  // sampled before the reset.
  task automatic test_reset_short(output int min_maps);
    localparam int DemandWait = 2000;
    int n;
    int resets;
    n = frames(3, 3);
    if (!$value$plusargs("resets=%d", resets)) resets = 5;
    watchdog(longint'(resets * (n + 3) + 10) * FRAME_CYCLES);
    bring_up();
    reset_short_service();
    check_guaranteed = 1'b1;

    for (int r = 0; r < resets; r++) begin
      int     p;
      int     delay;
      int     hold;
      longint sync_at;
      longint quiet_until;

      p     = $urandom_range(PORTS - 1, 0);
      delay = $urandom_range(5000, 2000);
      hold  = 1 + r % 5;
      next_sync(p, sync_at);
      until_cycle(sync_at + delay);
`ifndef CCD_NETLIST
      begin
        longint limit;
        limit = cycle_now + DemandWait;
        do @(posedge ccd_tb_top.clk);
        while (!ccd_tb_top.u_dut.sla_ing_dem_req_valid && cycle_now < limit);
        if (cycle_now >= limit) fail($sformatf("no demand asked for in %0d cycles", DemandWait));
        #0.7;
      end
`endif
      note($sformatf("reset of %0d cycles, %0d cycles after the sync of port %0d at frame %0d",
                     hold, cycle_now - sync_at, p, count(p)));
      reset_now();
      cycles(hold);
      release_reset();
      wait_init();
      reset_short_service();
      wait_all_frames(n, '1);
      quiesce();
      final_checks();
      if (r == resets - 1) break;

      // Traffic again, no sync closer than DEADLINE to the one before
      quiet_until = 0;
      for (int q = 0; q < PORTS; q++)
      if (ccd_tb_top.u_checker.sync_cycle[q] + DEADLINE > quiet_until)
        quiet_until = ccd_tb_top.u_checker.sync_cycle[q] + DEADLINE;
      until_cycle(quiet_until);
      ccd_tb_top.sync_run = 1'b1;
      wait_frames(0, 1);
    end
    min_maps = resets * PORTS * (n - 1);
  endtask

  // ==========================================================================
  // malformed
  // ==========================================================================

  task automatic test_malformed(output int min_maps);
    localparam int HINTED = 903;
    logic [31:0] row  [4];
    logic [31:0] data;
    int          n;
    n = frames(16, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < 2; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::guaranteed();
      if (p == 1) begin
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
      end
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    start(8'h03, 1'b1);
    check_guaranteed = 1'b1;
    check_placements = 1'b1;
    check_hints      = 1'b1;
    wait_frames(0, 3);

    for (int p = 0; p < 2; p++) begin
      for (int flavour = 0; flavour < 4; flavour++) begin
        ccd_tb_top.u_framer.inject(p, flavour, 16);
        ccd_tb_top.u_framer.inject(p, flavour, 24);
      end
      ccd_tb_top.u_hint.post_raw(p, 5, HINTED, 100, 3);
      ccd_tb_top.u_hint.post_raw(p, 0, HINTED, 100, 3);
      ccd_tb_top.u_hint.post(p, TCONTS + 476, 100, 3);
      ccd_tb_top.u_hint.post(p, HINTED, 100, 7);
      ccd_tb_top.u_hint.post(p, 16, 100, 3);
      ccd_tb_top.u_hint.post(p, HINTED, 5000, 3);
      ccd_tb_top.u_hint.post(p, HINTED, 8, 3);
      ccd_tb_top.u_hint.post(p, HINTED, 100, 1);
      ccd_tb_top.u_hint.post(p, HINTED, 100, 0);
      ccd_tb_top.u_hint.post(p, HINTED, 500, 3);
    end
    wait_frames(0, 3);

    for (int p = 0; p < 2; p++) begin
      int dropped, late;
      wait_map(p);
      host.stats_row(p, 1'b0, TENANTS, row);
      dropped = ccd_tb_top.u_framer.dropped_sent[p] + ccd_tb_top.u_hint.dropped[p];
      late    = ccd_tb_top.u_hint.late[p];
      if (fget(
              row[2], "STATS_PORT_D2_DROPPED"
          ) != dropped || fget(
              row[1], "STATS_PORT_D1_LATE_HINTS"
          ) != late)
        fail($sformatf(
             "port %0d counts %0d dropped and %0d late, sent %0d and %0d",
             p,
             fget(
                 row[2], "STATS_PORT_D2_DROPPED"
             ),
             fget(
                 row[1], "STATS_PORT_D1_LATE_HINTS"
             ),
             dropped,
             late
             ));
    end
    if (ccd_tb_top.u_framer.dropped_sent[0] != 8 || ccd_tb_top.u_hint.timely[1] != 1)
      fail("malformed records were not sent as planned");
    rd(rc("REG_IRQ_STATUS"), data);
    if ((data & rc("IRQ_DROPPED")) == 0 || (data & rc("IRQ_LATE_HINT")) == 0)
      fail($sformatf("IRQ_STATUS 0x%03h lacks DROPPED or LATE_HINT", data));
    wait_all_frames(n, 8'h03);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // full_load and all_granted
  // ==========================================================================

  // Largest surplus lags against the fluid reference, and the conditions of
  // the T-CONT bound over the run
  function automatic void lag_figure(string name);
    if (ccd_tb_top.u_checker.lag_maps == 0) begin
      fail("no map was checked against the fluid reference");
      return;
    end
    $display(
        "FIGURE %s: largest tenant lag %0.1f words (limit %0.0f), largest T-CONT lag %0.1f words at %s (limit %0.1f), %0d maps",
        name, ccd_tb_top.u_checker.tenant_lag_max, ccd_tb_top.u_checker.tenant_lag_limit,
        ccd_tb_top.u_checker.tcont_lag_max, ccd_tb_top.u_checker.tcont_lag_where,
        ccd_tb_top.u_checker.tcont_lag_limit, ccd_tb_top.u_checker.lag_maps);
    $display(
        "FIGURE %s_conditions: %0d set-asides, %0d tenants with varied T-CONT weights or demand, %0.1f fluid words above the T-CONTs' demand",
        name, ccd_tb_top.u_checker.lag_asides, ccd_tb_top.u_checker.lag_varied_tenants,
        ccd_tb_top.u_checker.lag_unplaced);
  endfunction

  // Latest last record after its sync over the maps of every port. A map cut
  // by an overrun has no last record, so it is counted late instead.
  function automatic longint build_figure(string name, int round);
    longint worst;
    int late, maps;
    worst = -1;
    late  = 0;
    maps  = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (ccd_tb_top.u_checker.max_build_cycles[p] > worst)
        worst = ccd_tb_top.u_checker.max_build_cycles[p];
      late += ccd_tb_top.u_checker.maps_late[p];
      maps += ccd_tb_top.u_checker.maps_done[p];
    end
    if (late == 0)
      $display(
          "FIGURE %s: %0d cycles, latest of %0d maps at a round of %0d words (target at most %0d)",
          name,
          worst,
          maps,
          round,
          DEADLINE
      );
    else if (worst < 0)
      $display(
          "FIGURE %s: %0d of %0d maps at a round of %0d words cut by the next sync, none finished (target at most %0d cycles)",
          name,
          late,
          maps,
          round,
          DEADLINE
      );
    else
      $display(
          "FIGURE %s: %0d of %0d maps at a round of %0d words late or cut, latest finished %0d cycles (target at most %0d)",
          name,
          late,
          maps,
          round,
          worst,
          DEADLINE
      );
    return (late > 0) ? longint'(DEADLINE) + 1 : worst;
  endfunction

  task automatic full_load_start(input ccd_port_cfg plan);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = plan.copy();
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    wait_all_frames(8, '1);
  endtask

  // Largest error of a tenant's non-assured words against its weighted share
  // of the measured maps, over every port
  function automatic real tenant_share_error();
    real worst;
    worst = 0.0;
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      longint      total;
      int          weights;
      c       = mirror.active[p];
      total   = 0;
      weights = 0;
      foreach (c.tenant[t]) begin
        total += ccd_tb_top.u_checker.tenant_surplus[p][t];
        weights += int'(c.tenant[t].weight) + 1;
      end
      foreach (c.tenant[t]) begin
        real share, error;
        share = real'(total) * real'(int'(c.tenant[t].weight) + 1) / real'(weights);
        error = (share > 0.0) ? 100.0 * (real'(ccd_tb_top.u_checker.tenant_surplus[p][t]) - share) / share : 100.0;
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
      end
    end
    return worst;
  endfunction

  task automatic test_full_load(output int min_maps);
    int n, from;
    longint        build_max;
    real           share_error;
    logic   [31:0] data;
    n = frames(64, 4);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(ccd_plan::full());
    gps          = new(PORTS);
    check_lag    = 1'b1;
    from         = count(0) + 2;
    measure_from = from;
    measure_to   = from + n;
    measure_on   = 1'b1;
    for (int p = 0; p < PORTS; p++) ccd_tb_top.u_checker.max_build_cycles[p] = -1;
    wait_all_frames(from + n, '1);

    // Build time, and PORT_BUILD right after a map ends
    build_max = 0;
    for (int p = 0; p < PORTS; p++) begin
      wait_map(p);
      rd(ccd_regs_port_build(p), data);
      if (longint'(data) != ccd_tb_top.u_checker.last_build_cycles[p])
        fail($sformatf(
             "PORT_BUILD(%0d) reads %0d, map ended %0d cycles after its sync",
             p,
             data,
             ccd_tb_top.u_checker.last_build_cycles[p]
             ));
      if (ccd_tb_top.u_checker.max_build_cycles[p] > build_max)
        build_max = ccd_tb_top.u_checker.max_build_cycles[p];
    end

    // Non-assured words of each tenant against its weighted share
    share_error = tenant_share_error();

    if (build_figure("full_load_last_record", int'(mirror.active[0].port.max_alloc)) > DEADLINE)
      fail("a map of the run missed the deadline");
    $display("FIGURE full_load_last_record_measured: %0d cycles over frames %0d to %0d", build_max,
             from, from + n - 1);
    $display("FIGURE full_load_utilization: %0.3f%% lowest map of %0d (target at least 99%%)",
             ccd_tb_top.u_checker.utilization_min, ccd_tb_top.u_checker.measured_maps);
    if (ccd_tb_top.u_checker.measured_maps < PORTS * n)
      fail("fewer saturated maps measured than planned");
    if (build_max > DEADLINE || build_max < 0) fail("build time target missed");

    // The 1% share target holds over 64 saturated frames. A shorter run is
    // still held to the fluid lag bound in every frame, but its share error
    // is only printed, because one round is a large part of a light tenant's
    // share over a few frames.
    if (n >= SHARE_FRAMES) begin
      $display(
          "FIGURE full_load_share_error: %0.3f%% largest over %0d ports and %0d tenants in %0d frames (target at most 1%%)",
          share_error, PORTS, TENANTS, n);
      if (share_error > 1.0) fail("weighted share target missed");
    end else
      note($sformatf(
           "share error %0.3f%% over %0d frames not judged, the target needs %0d",
           share_error,
           n,
           SHARE_FRAMES
           ));
    if (ccd_tb_top.u_checker.utilization_min < 99.0) fail("utilization target missed");
    lag_figure("full_load_lag");
    measure_on = 1'b0;
    quiesce();
    final_checks();
    min_maps = PORTS * (n + 4);
  endtask

  // ==========================================================================
  // budget: a surplus phase with 16 allocations
  // ==========================================================================

  // At a round and grain of 32 words, the first 240 T-CONTs of tenants 0 to 7
  // keep 64 assured words and no other T-CONT has any, so the guaranteed
  // allocations leave B0 = 16 and tenants 8 to 15 hold none. The eight needy
  // marks are fewer than the budget, so the reserve gives each of them an
  // allocation and BUDGET_SHORT must stay clear in every build.
  task automatic test_budget(output int min_maps);
    ccd_port_cfg plan;
    int          n, given;
    logic [31:0] data;
    n = frames(16, 4);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    plan  = ccd_plan::sweep(32, 32, 1'b0);
    given = 0;
    foreach (plan.tcont[i]) begin
      plan.tcont[i].assured = 16'd0;
      if (int'(plan.tcont[i].tenant) < TENANTS / 2 && given < 240) begin
        plan.tcont[i].assured = 16'd64;
        given++;
      end
    end
    full_load_start(plan);
    gps       = new(PORTS);
    check_lag = 1'b1;

    for (int f = 0; f < n; f++) begin
      wait_frames(0, 1);
      for (int p = 0; p < PORTS; p++) begin
        rd(ccd_regs_port_flags(p), data);
        if ((data & rc("PORT_FLAGS_BUDGET_SHORT")) != 0)
          fail($sformatf("port %0d frame %0d: BUDGET_SHORT set with 8 needy tenants and a budget of 16",
                         p, count(p)));
      end
    end
    for (int p = 0; p < PORTS; p++)
      if (model.budget(p) != 16) fail($sformatf("port %0d: budget %0d, 16 planned", p, model.budget(p)));

    lag_figure("budget16_lag");
    quiesce();
    final_checks();
    min_maps = PORTS * n;
  endtask

  // The round is at most half of the least share over the run, so every
  // backlogged T-CONT is owed at least two rounds and must be granted. The
  // full run keeps the reset round of 1,024 words.
  //
  // The T-CONTs have weight one unless +tcont_weight says otherwise. A
  // calendar bucket then spans 16 words of a T-CONT's service, far less than
  // the two rounds it is owed. At weight 32 a bucket spans 512 words, so the
  // T-CONTs served in a frame would be taken first again if the set-aside
  // ones did not come back ahead of them at the close.
  task automatic test_all_granted(output int min_maps);
    ccd_port_cfg plan;
    int n, from, missing, round, checked, tcont_weight;
    real least;
    n = frames(128, 6);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    if (!$value$plusargs("tcont_weight=%d", tcont_weight)) tcont_weight = 1;
    plan  = ccd_plan::fair(PORT_CFG_RESET.max_alloc, tcont_weight);
    least = ccd_plan::least_share(plan);
    round = int'(least * real'(n) / 2.0) / MIN_GRANT * MIN_GRANT;
    if (round > int'(PORT_CFG_RESET.max_alloc)) round = PORT_CFG_RESET.max_alloc;
    if (round < MAX_ALLOC_MIN)
      fail($sformatf("%0d frames owe a T-CONT %0.1f words, too few for a round", n, least * n));
    plan.port.max_alloc = 16'(round);
    note($sformatf("least share %0.1f words a frame, round of %0d words", least, round));
    full_load_start(plan);
    review_watch();
    from = count(0) + 1;
    wait_all_frames(from, '1);
    foreach (ccd_tb_top.u_checker.granted_ever[p, i])
      ccd_tb_top.u_checker.granted_ever[p][i] = 1'b0;
    wait_all_frames(from + n, '1);
    missing = 0;
    checked = 0;
    for (int p = 0; p < PORTS; p++)
      for (int i = 0; i < TCONTS; i++)
        if (mirror.active[p].serves(i) && population.mode[p][i] == QUEUE_BACKLOG) begin
          checked++;
          if (ccd_tb_top.u_checker.granted_ever[p][i]) continue;
          missing++;
          if (missing <= 10)
            fail($sformatf("port %0d T-CONT %0d not granted in %0d frames", p, i, n));
        end
    if (missing > 0)
      fail($sformatf("%0d backlogged T-CONTs not granted in %0d frames", missing, n));
    if (checked != PORTS * TCONTS)
      fail($sformatf("%0d backlogged T-CONTs checked, %0d planned", checked, PORTS * TCONTS));
    $display("FIGURE all_granted_backlogged_granted: %0d of %0d T-CONTs in %0d frames",
             checked - missing, checked, n);
    quiesce();
    all_granted_order_bound(from + 1, n);
    void'(build_figure("all_granted_last_record", round));
    final_checks();
    min_maps = PORTS * n;
  endtask

  // With the budget spent in every map a port creates A surplus allocations a
  // map. The close puts each tenant's set-aside, unserved current and next
  // T-CONTs back at the head of its late list, ahead of the rest and of the
  // T-CONTs served in the phase, and they are taken first, so its
  // allocations go round its T-CONTs. Every one of the N backlogged T-CONTs of a port is then granted
  // within the first ceil(N / A) + 1 measured maps, one map being for the
  // rotation under way when the measurement starts.
  function automatic void all_granted_order_bound(int first, int n);
    int applied, late, wait_max, bound_max;
    applied   = 0;
    late      = 0;
    wait_max  = 0;
    bound_max = 0;
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      int backlogged, fresh_min, bound, short_map, cut;
      c          = mirror.active[p];
      fresh_min  = MAX_RECORDS;
      short_map  = -1;
      cut        = 0;
      backlogged = 0;
      for (int i = 0; i < TCONTS; i++)
      if (c.serves(i) && population.mode[p][i] == QUEUE_BACKLOG) backlogged++;

      // Surplus allocations of each map, and maps with budget left
      for (int f = first; f < first + n; f++) begin
        int total, fresh;
        total = 0;
        fresh = 0;
        if (review_aborted[p].exists(f)) cut++;
        for (int i = 0; i < TCONTS; i++) begin
          if (review_tcont_words(p, f, i) == 0) continue;
          total++;
          if (c.tcont[i].fixed == 0 && c.tcont[i].assured < MIN_GRANT) fresh++;
        end
        if (total == 0) fail($sformatf("port %0d: no grant seen in the map of frame %0d", p, f));
        if (fresh < fresh_min) fresh_min = fresh;
        if (total < MAX_RECORDS && short_map < 0) short_map = f;
      end
      if (cut > 0) begin
        fail($sformatf("port %0d: %0d measured maps cut, order bound not checked", p, cut));
        continue;
      end
      if (short_map >= 0 || fresh_min == 0) begin
        note($sformatf("port %0d: order bound not applied, the map of frame %0d left budget",
                       p, short_map));
        continue;
      end
      bound = (backlogged + fresh_min - 1) / fresh_min + 1;
      if (bound > n) begin
        fail($sformatf("port %0d: %0d measured maps, too few for the order bound of %0d",
                       p, n, bound));
        continue;
      end
      applied++;
      if (bound > bound_max) bound_max = bound;

      // First grant of each backlogged T-CONT in the window
      for (int i = 0; i < TCONTS; i++) begin
        int wait_maps;
        if (!c.serves(i) || population.mode[p][i] != QUEUE_BACKLOG) continue;
        wait_maps = n + 1;
        for (int f = first; f < first + n; f++)
        if (review_tcont_words(p, f, i) > 0) begin
          wait_maps = f - first + 1;
          break;
        end
        if (wait_maps > wait_max) wait_max = wait_maps;
        if (wait_maps <= bound) continue;
        late++;
        if (late <= 10)
          fail($sformatf(
               "port %0d T-CONT %0d not granted in the first %0d measured maps (%0d backlogged, %0d surplus allocations a map)",
               p,
               i,
               bound,
               backlogged,
               fresh_min
               ));
      end
    end
    $display(
        "FIGURE all_granted_order_bound: bound of up to %0d maps applied on %0d of %0d ports, %0d T-CONTs past it, latest first grant in measured map %0d",
        bound_max, applied, PORTS, late, wait_max);
    if (late > 0) fail($sformatf("%0d backlogged T-CONTs granted later than the order bound", late));
  endfunction

  // ==========================================================================
  // reconfig
  // ==========================================================================


  // Fixed words of the marker T-CONT from each accepted commit on, by stamp
  typedef struct {
    int stamp;
    int words;
    bit accepted;
  } marker_step_t;

  marker_step_t marker_steps[PORTS][$];

  task automatic reconfig_port(input int p, input int n);
    logic    [31:0] data[4];
    result_e        res;
    int stamp, writes, edits;
    bit admits;
    edits = 0;
    for (int step = 0; step < n; step++) begin
      ccd_port_cfg plan;
      wait_frames(p, 1);
      host.settle(p);
      plan = mirror.shadow[p].copy();

      // Oversubscribed commit, rejected with the old generation kept
      if (step % 25 == 3) begin
        plan.tcont[ccd_plan::OVER].enable = 1'b1;
        plan.tcont[ccd_plan::OVER].fixed  = 16'd30000;
        host_take();
        host.program_port(p, plan, writes);
        host.commit(p, admits, stamp);
        host_give();
        if (admits) fail("oversubscribed plan passes the admission check of the testbench");
        marker_steps[p].push_back('{stamp, 0, 1'b0});
        commit_stamps[p].push_back(stamp);
        wait_frames(p, 1);
        host.settle(p);
        host_take();
        host.port_flags_check(p, rc("PORT_FLAGS_LAST_ACCEPTED") | rc("PORT_FLAGS_LAST_REJECTED"));
        rd(ccd_regs_port_flags(p), data[0]);
        if ((data[0] & rc("PORT_FLAGS_LAST_REJECTED")) == 0)
          fail($sformatf("port %0d commit not rejected", p));
        host.ind_read(p, TABLE_TCONT, ccd_plan::OVER, 1'b1, 1'b1, data, res);
        if (flag_get(data[2], "TCONT_D2_ENABLE"))
          fail("rejected commit changed the active generation");
        host.command(p, CMD_DISCARD, res, stamp);
        host_give();
        if (res != RESULT_OK) fail($sformatf("discard refused with %s", res.name()));
        host.settle(p);
        commits_rejected[p]++;
        continue;
      end

      // Edits of this frame, every kind in turn
      plan.tcont[ccd_plan::MARKER].fixed = 16'(16 + 16 * ((step + 1) % 8));
      case (edits % 4)
        0: begin
          plan.tenant[$urandom_range(13, 0)].weight = 6'($urandom_range(63, 0));
          plan.tcont[8*$urandom_range(127, 0)].weight_na = 6'($urandom_range(63, 0));
        end
        1: plan.tenant[15].enable = !plan.tenant[15].enable;
        2: begin
          int i;
          i = 200 + 8 * $urandom_range(3, 0);
          plan.tcont[i].onu = 8'((plan.tcont[i].onu + 1 + $urandom_range(4, 0)) % 200);
        end
        default: plan.profile[$urandom_range(3, 0)].overhead = 8'(16 + $urandom_range(32, 0));
      endcase
      edits++;
      host_take();
      host.program_port(p, plan, writes);
      host.commit(p, admits, stamp);
      if (!admits) fail($sformatf("port %0d step %0d plan fails admission", p, step));
      commits_accepted[p]++;
      marker_steps[p].push_back('{stamp, int'(plan.tcont[ccd_plan::MARKER].fixed), 1'b1});
      commit_stamps[p].push_back(stamp);

      // A write right after the commit is refused
      encode_entry(plan, TABLE_TENANT, 0, data);
      host.ind_write_expect(p, TABLE_TENANT, 0, data, RESULT_BUSY);
      host_give();
    end
  endtask

  // Each accepted commit governs the second map after its stamp and not the
  // first, and a rejected one changes neither. Returns the maps checked.
  function automatic int marker_checks(int p, int first_words);
    int governing, checked;
    governing = first_words;
    checked   = 0;
    foreach (marker_steps[p][m]) begin
      int s, first_map, second_map;
      s = marker_steps[p][m].stamp;
      if (!ccd_tb_top.u_checker.marker_log[p].exists(
              16'(s + 1)
          ) || !ccd_tb_top.u_checker.marker_log[p].exists(
              16'(s + 2)
          )) begin
        fail($sformatf(
             "port %0d maps of frames %0d and %0d after the commit of frame %0d not seen",
             p,
             s + 1,
             s + 2,
             s
             ));
        continue;
      end
      first_map  = ccd_tb_top.u_checker.marker_log[p][16'(s+1)];
      second_map = ccd_tb_top.u_checker.marker_log[p][16'(s+2)];
      if (marker_steps[p][m].accepted) begin
        if (first_map != governing || second_map != marker_steps[p][m].words)
          fail($sformatf(
               "port %0d commit of frame %0d: marker granted %0d then %0d words, expected %0d then %0d",
               p,
               s,
               first_map,
               second_map,
               governing,
               marker_steps[p][m].words
               ));
        else if (first_map != second_map) checked++;
        governing = marker_steps[p][m].words;
      end else if (first_map != governing || second_map != governing)
        fail($sformatf(
             "port %0d rejected commit of frame %0d: marker granted %0d then %0d words, old generation gives %0d",
             p,
             s,
             first_map,
             second_map,
             governing
             ));
    end
    return checked;
  endfunction

  // Frames in which a commit could have been made and none was
  function automatic int commit_gaps(int p);
    int gaps;
    gaps = 0;
    for (int m = 1; m < commit_stamps[p].size(); m++) begin
      int d, expected;
      d = frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]);
      expected = marker_steps[p][m-1].accepted ? 1 : 2;
      if (d > expected) gaps += d - expected;
    end
    return gaps;
  endfunction

  task automatic test_reconfig(output int min_maps);
    int n, governed, gaps, rejected, accepted;
    n = frames(200, 6);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = ccd_plan::reconfig();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    ccd_tb_top.u_checker.marker_tcont = ccd_plan::MARKER;
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      commits_accepted[p] = 0;
      commits_rejected[p] = 0;
      marker_steps[p].delete();
      commit_stamps[p].delete();
      fork
        reconfig_port(port, n);
      join_none
    end
    wait fork;
    wait_frames(0, 3);
    quiesce();

    // Every step ran, one in 25 of them a rejected commit
    for (int p = 0; p < PORTS; p++)
      if (commits_rejected[p] != (n + 21) / 25 || commits_accepted[p] != n - (n + 21) / 25)
        fail($sformatf(
             "port %0d ran %0d accepted and %0d rejected commits in %0d steps",
             p,
             commits_accepted[p],
             commits_rejected[p],
             n
             ));

    // The four conditions, each counted
    governed = 0;
    gaps     = 0;
    rejected = 0;
    accepted = 0;
    for (int p = 0; p < PORTS; p++) begin
      governed += marker_checks(p, 16);
      gaps += commit_gaps(p);
      rejected += commits_rejected[p];
      accepted += commits_accepted[p];
    end
    $display(
        "FIGURE reconfig_commit_governs_second_frame: %0d of %0d accepted commits checked, %0d frames without a commit",
        governed, accepted, gaps);
    $display("FIGURE reconfig_assured_service: %0d T-CONT maps checked for fixed and assured words",
             ccd_tb_top.u_checker.assured_checked);
    $display(
        "FIGURE reconfig_no_disabled_grant: %0d maps of T-CONTs under a deleted tenant checked",
        ccd_tb_top.u_checker.disabled_checked);
    $display("FIGURE reconfig_rejected_commit: %0d rejected with the old generation kept",
             rejected);
    if (governed != accepted) fail("not every accepted commit was seen to govern its second frame");
    if (gaps > 0) fail($sformatf("%0d frames passed without a commit", gaps));
    if (ccd_tb_top.u_checker.assured_checked == 0) fail("no assured service was checked");
    if (ccd_tb_top.u_checker.disabled_checked == 0)
      fail("no tenant was deleted while its T-CONTs were enabled");
    if (rejected == 0) fail("no oversubscribed commit was made");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // fronthaul
  // ==========================================================================


  task automatic test_fronthaul(output int min_maps);
    int n, late;
    logic [31:0] row[4];
    n = frames(40, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = (p < 4) ? ccd_plan::fronthaul() : ccd_plan::guaranteed();
      ccd_plan::populate(p, c, 1'b0);
      configure(p, c);
    end
    start('1, 1'b1);
    check_guaranteed = 1'b1;
    check_placements = 1'b1;
    check_hints      = 1'b1;
    for (int step = 0; step < n; step++) begin
      wait_frames(0, 1);
      for (int p = 0; p < 4; p++) begin
        ccd_tb_top.u_hint.post(p, 903, $urandom_range(2000, 16), 3);
        if (step % 3 == 0) ccd_tb_top.u_hint.post(p, 903, $urandom_range(2000, 16), 3);
        if (step % 5 == 1) ccd_tb_top.u_hint.post(p, 903, 100, 1);
        if (step % 7 == 2) ccd_tb_top.u_hint.post(p, 903, 100, 6);
        ccd_tb_top.u_hint.post(p, 904, $urandom_range(1500, 16), 2 + (step % 2));
        if (step % 4 == 3) ccd_tb_top.u_hint.post(p, 904, 1501, 3);
        if (step % 6 == 5) ccd_tb_top.u_hint.post(p, 904, 300, 0);
      end
    end
    wait_frames(0, 3);
    for (int p = 0; p < 4; p++) begin
      wait_map(p);
      host.stats_row(p, 1'b0, TENANTS, row);
      if (fget(row[1], "STATS_PORT_D1_LATE_HINTS") != ccd_tb_top.u_hint.late[p])
        fail($sformatf(
             "port %0d counts %0d late hints, %0d sent",
             p,
             fget(
                 row[1], "STATS_PORT_D1_LATE_HINTS"
             ),
             ccd_tb_top.u_hint.late[p]
             ));
      if (ccd_tb_top.u_hint.timely[p] < n)
        fail($sformatf("port %0d had only %0d timely hints", p, ccd_tb_top.u_hint.timely[p]));
      if (ccd_tb_top.u_hint.late[p] == 0) fail($sformatf("port %0d sent no late hint", p));
    end
    quiesce();

    // Placement 0 is due in every frame and a hint for placement 3 is sent
    // for every frame, on each of the four fronthaul ports
    late = 0;
    for (int p = 0; p < 4; p++) late += ccd_tb_top.u_hint.late[p];
    $display("FIGURE fronthaul_fixed_placements: %0d checked on their start words",
             ccd_tb_top.u_checker.fixed_checked);
    $display("FIGURE fronthaul_timely_hints: %0d granted in full at their placement",
             ccd_tb_top.u_checker.hints_checked);
    $display("FIGURE fronthaul_late_hints: %0d sent, each counted", late);
    if (ccd_tb_top.u_checker.fixed_checked < 4 * (n - 4))
      fail($sformatf(
           "%0d fixed placements checked, at least %0d due",
           ccd_tb_top.u_checker.fixed_checked,
           4 * (n - 4)
           ));
    if (ccd_tb_top.u_checker.hints_checked < 4 * (n - 4))
      fail($sformatf(
           "%0d timely hints checked, at least %0d sent",
           ccd_tb_top.u_checker.hints_checked,
           4 * (n - 4)
           ));
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // quiet_window
  // ==========================================================================


  task automatic test_quiet_window(output int min_maps);
    ccd_port_cfg c0, c1;
    result_e res;
    int target, gap, gap_start, found, n;
    logic [31:0] data;
    n = frames(24, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c0 = ccd_plan::guaranteed();
    c0.tcont[900].enable = 1'b1;
    c0.tcont[900].onu = 8'd240;
    c0.placement[0] = '{
        phase: 8'd0,
        period_log: 3'd0,
        cooperative: 1'b0,
        enable: 1'b1,
        tcont: 10'd900,
        words: 16'd4000,
        start: 16'd20000
    };
    ccd_plan::populate(0, c0, 1'b0);
    configure(0, c0);

    // Guaranteed load that leaves less capacity than the window needs
    c1 = ccd_plan::common();
    for (int i = 0; i < 800; i += 4) begin
      c1.tcont[i].enable    = 1'b1;
      c1.tcont[i].reporting = 1'b1;
      c1.tcont[i].assured   = 16'd140;
    end
    ccd_plan::populate(1, c1, 1'b1);
    configure(1, c1);
    start(8'h03, 1'b1);
    check_guaranteed = 1'b1;
    check_placements = 1'b1;
    wait_frames(0, 4);

    // Placed at the first word of the largest gap
    target = count(0) + 3;
    ccd_tb_top.u_checker.quiet_log.delete();
    host.quiet(0, target, 3000, 77, res);
    if (res != RESULT_OK) fail($sformatf("quiet request refused with %s", res.name()));
    wait_frames(0, 4);
    gap_start = ccd_plan::largest_gap(mirror.at_frame(0, target), target, gap);
    found = 0;
    foreach (ccd_tb_top.u_checker.quiet_log[m]) begin
      if (ccd_tb_top.u_checker.quiet_log[m].port != 0) continue;
      found++;
      if (ccd_tb_top.u_checker.quiet_log[m].frame != target || ccd_tb_top.u_checker.quiet_log[m].start != gap_start ||
          ccd_tb_top.u_checker.quiet_log[m].size != 3000 || ccd_tb_top.u_checker.quiet_log[m].alloc_id != 77)
        fail($sformatf(
             "quiet window in frame %0d at %0d for %0d words, expected frame %0d at %0d for 3000",
             ccd_tb_top.u_checker.quiet_log[m].frame,
             ccd_tb_top.u_checker.quiet_log[m].start,
             ccd_tb_top.u_checker.quiet_log[m].size,
             target,
             gap_start
             ));
    end
    if (found != 1) fail($sformatf("%0d quiet windows placed for one request", found));
    host.irq_check(rc("IRQ_QUIET_PLACED"), 1'b1);

    // Longer than every gap: deferred, flagged, and a second request refused
    target = count(0) + 3;
    host.quiet(0, target, gap + 1, 78, res);
    if (res != RESULT_OK) fail($sformatf("quiet request refused with %s", res.name()));
    host.quiet(0, target, 1000, 79, res);
    if (res != RESULT_BUSY) fail($sformatf("second quiet request answered %s", res.name()));

    // Fits a gap but not the capacity left by guaranteed service
    host.quiet(1, count(1) + 3, 4000, 80, res);
    if (res != RESULT_OK) fail($sformatf("quiet request refused with %s", res.name()));
    wait_frames(0, 5);
    for (int p = 0; p < 2; p++) begin
      wait_map(p);
      rd(ccd_regs_port_flags(p), data);
      if ((data & rc("PORT_FLAGS_QUIET_DEFERRED")) == 0)
        fail($sformatf("port %0d window not flagged deferred", p));
      rd(rc("REG_STATUS"), data);
      if (((data >> rc("STATUS_QUIET_PENDING_SHIFT")) & (1 << p)) == 0)
        fail($sformatf("port %0d deferred window not pending", p));
      host.port_flags_check(p, 32'hF);
    end
    foreach (ccd_tb_top.u_checker.quiet_log[m])
      if (ccd_tb_top.u_checker.quiet_log[m].alloc_id != 77)
        fail($sformatf(
             "window %0d placed although it cannot fit", ccd_tb_top.u_checker.quiet_log[m].alloc_id
             ));
    host.irq_check(rc("IRQ_QUIET_DEFERRED"), 1'b1);
    if (ccd_tb_top.u_checker.assured_checked == 0) fail("no fixed or assured service was checked");

    $display("FIGURE quiet_window: %0d placed at the largest gap, 2 deferred and flagged", found);

    // A request of length zero cancels
    for (int p = 0; p < 2; p++) begin
      host.quiet(p, 0, 0, 0, res);
      if (res != RESULT_OK) fail($sformatf("cancel refused with %s", res.name()));
    end
    wait_all_frames(n, 8'h03);
    quiesce();
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  // Weight-one tenants with few T-CONTs, so tags wrap and rounds overflow the calendar
  task automatic test_calendar_wrap(output int min_maps);
    ccd_port_cfg c;
    int          n;
    n = frames(120, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c                = ccd_plan::common();
    c.port.max_alloc = 16'd32768;
    c.port.grain     = 16'd4096;
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd0;
    for (int i = 0; i < 16; i++) begin
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'(i / 8);
      c.tcont[i].weight_na  = (i % 2 == 0) ? 6'd0 : 6'd63;
      c.tcont[i].nonassured = (i % 4 < 2) ? 16'hFFFF : 16'd64;
    end
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    measure_from = count(0) + 1;
    measure_to = measure_from + n;
    measure_on = 1'b1;
    wait_all_frames(n, 8'h01);
    measure_on = 1'b0;
    quiesce();

    // A start tag wraps after 2^20 surplus words at weight one, some 55
    // frames here. Rounds reach the overflow list from the first frame, so a
    // shorter run still exercises it and only reports the wrap as missed.
    for (int t = 0; t < 2; t++)
      if (ccd_tb_top.u_checker.tenant_surplus[0][t] < longint'(1) << (TAG_W - TAG_FRAC)) begin
        string message;
        message = $sformatf(
            "tenant %0d served %0d surplus words in %0d frames, too few for its start tag to wrap",
            t,
            ccd_tb_top.u_checker.tenant_surplus[0][t],
            n
        );
        if (n >= WRAP_FRAMES) fail(message);
        else note({message, ", not judged under ", $sformatf("%0d frames", WRAP_FRAMES)});
      end

    // Events of the model, whose maps matched the design's bit for bit
    $display(
        "FIGURE calendar_wrap: %0d overflow insertions, %0d base moves into another span, %0d block list wraps, %0d start tag wraps in %0d frames",
        model.events(0, "overflow"), model.events(0, "span_move"), model.events(0, "block_wrap"),
        model.events(0, "tag_wrap"), n);
    if (model.events(0, "overflow") == 0) fail("no T-CONT was filed in an overflow list");
    if (model.events(0, "span_move") == 0) fail("no calendar base moved into another span");
    if (n >= WRAP_FRAMES && model.events(0, "tag_wrap") == 0) fail("no tenant start tag wrapped");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // A tenant disabled while its T-CONTs wait in the calendars, then enabled again
  task automatic test_tenant_delete(output int min_maps);
    localparam int DELETED = 5;
    ccd_port_cfg c;
    int stamp, writes, n, queued, frame;
    longint mark, deleted_words, returned_words;
    bit admits;
    n = frames(30, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::full();
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    wait_frames(0, 8);
    host.settle(0);
    c = mirror.shadow[0].copy();
    c.tenant[DELETED].enable = 1'b0;
    host.program_port(0, c, writes);

    // The model state after the build before the flip
    frame  = count(0);
    queued = model.tenant_queued(0, DELETED);
    host.commit(0, admits, stamp);
    if (stamp != frame) fail("a sync fell between the calendar count and the commit");
    wait_frames(0, 1);
    mark = ccd_tb_top.u_checker.tenant_granted[0][DELETED];
    wait_frames(0, 7);
    host.settle(0);
    deleted_words = ccd_tb_top.u_checker.tenant_granted[0][DELETED] - mark;
    c = mirror.shadow[0].copy();
    c.tenant[DELETED].enable = 1'b1;
    host.program_port(0, c, writes);
    host.commit(0, admits, stamp);
    mark = ccd_tb_top.u_checker.tenant_granted[0][DELETED];
    wait_frames(0, 3);
    wait_all_frames(n, 8'h01);
    quiesce();
    returned_words = ccd_tb_top.u_checker.tenant_granted[0][DELETED] - mark;
    $display(
        "FIGURE tenant_delete: %0d T-CONTs queued at the deletion, %0d words while deleted, %0d words after its return",
        queued, deleted_words, returned_words);
    if (queued == 0) fail("no T-CONT of the deleted tenant was in the scheduler at its deletion");
    if (deleted_words != 0) fail("the deleted tenant was granted words");
    if (returned_words == 0) fail("the tenant was not served again after its return");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // Reports for a T-CONT arriving in the frame in which it moves
  task automatic test_move_report(output int min_maps);
    localparam int MOVER = 100;
    ccd_port_cfg c;
    int stamp, flip, writes, n;
    bit          admits;
    logic [31:0] row    [4];
    n = frames(24, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c                         = ccd_plan::guaranteed();
    c.tcont[MOVER].enable     = 1'b1;
    c.tcont[MOVER].reporting  = 1'b1;
    c.tcont[MOVER].assured    = 16'd64;
    c.tcont[MOVER].nonassured = 16'd500;
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    ccd_tb_top.u_checker.marker_tcont = MOVER;
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    wait_frames(0, 6);
    host.settle(0);
    c = mirror.shadow[0].copy();
    c.tcont[MOVER].onu = 8'd251;
    host.program_port(0, c, writes);
    host.commit(0, admits, stamp);

    // The flip frame: reports from before the move are stale
    flip = stamp + 1;
    while (count(0) != flip) @(posedge ccd_tb_top.clk);
    ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(flip - 1, MOVER, 9000), stamp);
    if (stamp != flip) fail("report for the moving T-CONT left its frame");
    ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(flip, MOVER, 9000), stamp);
    wait_frames(0, 3);
    wait_map(0);
    host.stats_row(0, 1'b0, TENANTS, row);
    if (fget(row[2], "STATS_PORT_D2_STALE") < 1)
      fail($sformatf(
           "reports from before the move counted %0d stale", fget(row[2], "STATS_PORT_D2_STALE")));
    wait_all_frames(n, 8'h01);
    quiesce();

    // Served before the move, then nothing from the 9,000-word reports of the flip frame
    begin
      int served_before, after_move[2];
      served_before = ccd_tb_top.u_checker.marker_log[0].exists(16'(flip)) ?
          ccd_tb_top.u_checker.marker_log[0][16'(flip)] : -1;
      foreach (after_move[m])
      after_move[m] = ccd_tb_top.u_checker.marker_log[0].exists(16'(flip + 1 + m)) ?
          ccd_tb_top.u_checker.marker_log[0][16'(flip+1+m)] : -1;
      $display(
          "FIGURE move_report: T-CONT %0d granted %0d words in frame %0d, then %0d and %0d after its move, %0d stale",
          MOVER, served_before, flip, after_move[0], after_move[1], fget(row[2],
                                                                         "STATS_PORT_D2_STALE"));
      if (served_before <= 0) fail("the moving T-CONT was not served before its move");
      if (after_move[0] != 0 || after_move[1] != 0)
        fail("the moving T-CONT was granted words from reports of before its move");
    end
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // A placement ending on the last word, so merged bursts meet the frame end
  task automatic test_merge_frame_end(output int min_maps);
    ccd_port_cfg c;
    int n, h;
    n = frames(24, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::full();
    c.tcont[1020].onu = 8'd255;
    c.tcont[1021].onu = 8'd254;
    c.placement[0] = '{
        phase: 8'd0,
        period_log: 3'd0,
        cooperative: 1'b0,
        enable: 1'b1,
        tcont: 10'd1020,
        words: 16'd500,
        start: 16'(FRAME_WORDS - 500)
    };
    c.placement[1] = '{
        phase: 8'd1,
        period_log: 3'd1,
        cooperative: 1'b0,
        enable: 1'b1,
        tcont: 10'd1021,
        words: 16'd300,
        start: 16'd19000
    };
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    check_placements = 1'b1;
    wait_all_frames(n, 8'h01);
    quiesce();

    // The bursts before the last placement run up to it, within the room
    // that capacity keeps for two regions and the end of the surplus phase,
    // and an allocation is split around a placement
    h = mirror.active[0].hmax();
    $display(
        "FIGURE merge_frame_end: %0d words least room before the placement on the last word, %0d split allocations, %0d placements checked",
        ccd_tb_top.u_checker.end_gap_min, ccd_tb_top.u_checker.splits_seen,
        ccd_tb_top.u_checker.fixed_checked);
    if (ccd_tb_top.u_checker.end_gap_min > 2 * (h + SPLIT_SLACK) + MIN_GRANT + h)
      fail($sformatf(
           "bursts stopped %0d words short of the placement at the frame end",
           ccd_tb_top.u_checker.end_gap_min
           ));
    if (ccd_tb_top.u_checker.splits_seen == 0) fail("no allocation was split around a placement");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // The weight-one tenant that leads the tags raised to 64
  task automatic test_weight_raise(output int min_maps);
    ccd_port_cfg c;
    int stamp, writes, n, leader, frame;
    longint lead, words_before[4], words_after[4], total;
    real share;
    bit  admits;
    n = frames(30, 6);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = ccd_plan::full();
    foreach (c.tenant[t]) c.tenant[t].enable = (t < 4);
    foreach (c.tenant[t]) c.tenant[t].weight = 6'd0;
    ccd_plan::populate(0, c, 1'b1);
    configure(0, c);
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;
    wait_frames(0, 8);
    gps       = new(PORTS);
    check_lag = 1'b1;
    wait_frames(0, 4);
    host.settle(0);

    // The tenant whose start tag leads after the last build is raised
    frame  = count(0);
    leader = 0;
    lead   = model.tenant_lead(0, 0);
    for (int t = 1; t < 4; t++) begin
      if (model.tenant_lead(0, t) > lead) begin
        leader = t;
        lead   = model.tenant_lead(0, t);
      end
    end
    c = mirror.shadow[0].copy();
    c.tenant[leader].weight = 6'd63;
    host.program_port(0, c, writes);
    host.commit(0, admits, stamp);
    if (stamp != frame) fail("a sync fell between the choice of the leading tenant and the commit");

    // Words of the first three maps under the new weight
    wait_frames(0, 1);
    foreach (words_before[t]) words_before[t] = ccd_tb_top.u_checker.tenant_granted[0][t];
    wait_frames(0, 3);
    total = 0;
    foreach (words_after[t]) begin
      words_after[t] = ccd_tb_top.u_checker.tenant_granted[0][t] - words_before[t];
      total += words_after[t];
    end
    share = (total > 0) ? real'(words_after[leader]) / real'(total) : 0.0;
    wait_all_frames(n, 8'h01);
    quiesce();
    $display(
        "FIGURE weight_raise: tenant %0d led V by %0d tag units and took %0.1f%% of the next three maps",
        leader, lead, 100.0 * share);
    lag_figure("weight_raise_lag");
    if (lead <= 0) fail("no tenant start tag led the virtual time when the weight was raised");
    if (share < 0.5) fail("the raised tenant did not take most of the frame");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // worst_case and stats_snapshot
  // ==========================================================================

  // Two tenants exchange their weights, so the set of weights is kept while
  // every commit changes the active generation
  task automatic swap_commit(input int p, input int step, output int stamp);
    ccd_port_cfg plan;
    logic [5:0] weight;
    int writes, a, b;
    bit admits;
    plan                  = mirror.shadow[p].copy();
    a                     = step % TENANTS;
    b                     = (step + 5) % TENANTS;
    weight                = plan.tenant[a].weight;
    plan.tenant[a].weight = plan.tenant[b].weight;
    plan.tenant[b].weight = weight;
    host_take();
    host.program_port(p, plan, writes);
    host.commit(p, admits, stamp);
    host_give();
    if (!admits) fail($sformatf("port %0d step %0d plan fails admission", p, step));
  endtask

  // One more sync on every port flips the last commit, so that no commit is
  // left pending when the syncs stop
  task automatic flip_last_commits();
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        wait_frames(port, 1);
      join_none
    end
    wait fork;
  endtask

  task automatic commit_every_frame(input int p, input int n);
    for (int step = 0; step < n; step++) begin
      int stamp;
      wait_frames(p, 1);
      host.settle(p);
      swap_commit(p, step, stamp);
      commit_stamps[p].push_back(stamp);
    end
  endtask

  task automatic test_worst_case(output int min_maps);
    int n, from, gaps, commits;
    n = frames(64, 3);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(ccd_plan::worst());
    from         = count(0) + 2;
    measure_from = from;
    measure_to   = from + n;
    measure_on   = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      ccd_tb_top.u_checker.max_build_cycles[p] = -1;
      commit_stamps[p].delete();
      fork
        commit_every_frame(port, n + 2);
      join_none
    end
    wait fork;
    flip_last_commits();
    wait_all_frames(from + n, '1);
    measure_on = 1'b0;
    quiesce();

    gaps    = 0;
    commits = 0;
    for (int p = 0; p < PORTS; p++) begin
      commits += commit_stamps[p].size();
      for (int m = 1; m < commit_stamps[p].size(); m++)
      gaps += frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]) - 1;
    end
    void'(build_figure("worst_case_last_record", MAX_ALLOC_MIN));
    $display(
        "FIGURE worst_case_load: %0d records in the smallest predicted map, %0d commits, %0d frames without a commit, %0d set-asides and %0d dispatches on port 0",
        ccd_tb_top.u_checker.predicted_records_min, commits, gaps, model.events(0, "aside"),
        model.events(0, "dispatch"));
    if (ccd_tb_top.u_checker.predicted_records_min != MAX_RECORDS)
      fail("a measured map was planned with fewer than 256 allocations");
    if (gaps > 0) fail($sformatf("%0d frames passed without a commit", gaps));
    final_checks();
    min_maps = PORTS * n;
  endtask

  // ==========================================================================
  // sweep
  // ==========================================================================

  // One ONU moves to the next burst profile, which keeps the tenant and
  // T-CONT weights and demands of the plan while every commit changes the
  // active generation
  task automatic profile_commit(input int p, input int step, output int stamp);
    ccd_port_cfg plan;
    int writes, u;
    bit admits;
    plan = mirror.shadow[p].copy();
    u = (step * 29 + p * 3) % ONUS;
    plan.onu[u].profile = 2'((int'(plan.onu[u].profile) + 1) % PROFILES);
    host_take();
    host.program_port(p, plan, writes);
    host.commit(p, admits, stamp);
    host_give();
    if (!admits) fail($sformatf("port %0d step %0d plan fails admission", p, step));
  endtask

  task automatic profile_commit_every_frame(input int p, input int n);
    for (int step = 0; step < n; step++) begin
      int stamp;
      wait_frames(p, 1);
      host.settle(p);
      profile_commit(p, step, stamp);
      commit_stamps[p].push_back(stamp);
    end
  endtask

  // The full load at the round and grain of +round and +grain, with +mix for
  // heavy and light T-CONTs, and a commit in every frame on every port. Every
  // map is compared with the model and held to the deadline.
  task automatic test_sweep(output int min_maps);
    int n, from, round, grain, gaps, commits, late, maps;
    bit          mix;
    string       name;
    longint      latest;
    real         share_error;
    ccd_port_cfg plan;
    n = frames(16, 3);
    if (!$value$plusargs("round=%d", round)) round = int'(PORT_CFG_RESET.max_alloc);
    if (!$value$plusargs("grain=%d", grain)) grain = int'(PORT_CFG_RESET.grain);
    mix  = $test$plusargs("mix");
    name = $sformatf("sweep_r%0d_g%0d", round, grain);
    if (mix) name = {name, "_mix"};
    plan = ccd_plan::sweep(round, grain, mix);
    if (grain < GRAIN_MIN || grain > GRAIN_MAX || round < MAX_ALLOC_MIN || round > FRAME_WORDS)
      fail($sformatf("round %0d and grain %0d are outside the ranges of the port entry", round,
                     grain));
    note($sformatf("%s: round %0d words, grain %0d words, %0d frames measured", name, round, grain,
                   n));
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    full_load_start(plan);
    from         = count(0) + 2;
    measure_from = from;
    measure_to   = from + n;
    measure_on   = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      ccd_tb_top.u_checker.max_build_cycles[p] = -1;
      commit_stamps[p].delete();
      fork
        profile_commit_every_frame(port, n + 2);
      join_none
    end
    wait fork;
    flip_last_commits();
    wait_all_frames(from + n, '1);
    measure_on = 1'b0;
    quiesce();

    // Latest last record after its sync over the maps since the measurement
    // began, finished late ones included
    latest = -1;
    late   = 0;
    maps   = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (ccd_tb_top.u_checker.max_build_cycles[p] > latest)
        latest = ccd_tb_top.u_checker.max_build_cycles[p];
      late += ccd_tb_top.u_checker.maps_late[p];
      maps += ccd_tb_top.u_checker.maps_done[p];
    end
    $display(
        "FIGURE %s_last_record: %0d cycles, latest of %0d maps at a round of %0d words and a grain of %0d words, %0d late or cut (target at most %0d)",
        name, latest, maps, round, grain, late, DEADLINE);
    if (late > 0 || latest > DEADLINE || latest < 0) fail("a map of the run missed the deadline");

    gaps    = 0;
    commits = 0;
    for (int p = 0; p < PORTS; p++) begin
      commits += commit_stamps[p].size();
      for (int m = 1; m < commit_stamps[p].size(); m++)
      gaps += frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]) - 1;
    end
    $display(
        "FIGURE %s_load: %0d records in the smallest predicted map, %0d commits, %0d frames without a commit, %0d set-asides and %0d dispatches on port 0",
        name, ccd_tb_top.u_checker.predicted_records_min, commits, gaps, model.events(0, "aside"),
        model.events(0, "dispatch"));
    if (gaps > 0) fail($sformatf("%0d frames passed without a commit", gaps));

    $display("FIGURE %s_utilization: %0.3f%% lowest map of %0d (target at least 99%%)", name,
             ccd_tb_top.u_checker.utilization_min, ccd_tb_top.u_checker.measured_maps);
    if (ccd_tb_top.u_checker.measured_maps < PORTS * n)
      fail("fewer saturated maps measured than planned");
    if (ccd_tb_top.u_checker.utilization_min < 99.0) fail("utilization target missed");

    // The share target is judged over as many frames as in the full-load test
    share_error = tenant_share_error();
    if (n >= SHARE_FRAMES) begin
      $display(
          "FIGURE %s_share_error: %0.3f%% largest over %0d ports and %0d tenants in %0d frames (target at most 1%%)",
          name, share_error, PORTS, TENANTS, n);
      if (share_error > 1.0) fail("weighted share target missed");
    end else
      note($sformatf(
           "share error %0.3f%% over %0d frames not judged, the target needs %0d",
           share_error,
           n,
           SHARE_FRAMES
           ));
    final_checks();
    min_maps = PORTS * n;
  endtask

  typedef logic [31:0] stats_rows_t[TENANTS+1][4];

  // Every word of the snapshot rows against the model, and the words the
  // testbench can count itself against its own counts at the same sync
  function automatic void snapshot_compare(int p, int k, stats_rows_t got, longint granted[TENANTS],
                                           int counted[5], inout int words, inout int differ);
    for (int row = 0; row <= TENANTS; row++) begin
      logic [31:0] want [4];
      logic [31:0] own  [4];
      bit          known[4];
      model.stats(p, 1'b1, row, want);
      foreach (known[w]) begin
        known[w] = 1'b0;
        own[w]   = '0;
      end
      if (row < TENANTS) begin
        own[0]   = 32'(granted[row]);
        known[0] = 1'b1;
      end else begin
        own[0] = 32'((k - 1) - init_frame[p]);
        own[1] = {16'(counted[1]), 16'(counted[0])};
        own[2] = {want[2][31:16], 16'(counted[2])};
        own[3] = {8'(counted[3]), want[3][23:16], 8'(mirror.commits_rejected[p]), 8'(counted[4])};
        foreach (known[w]) known[w] = 1'b1;
      end
      for (int w = 0; w < 4; w++) begin
        words++;
        if (got[row][w] != want[w] || (known[w] && got[row][w] != own[w])) begin
          differ++;
          fail($sformatf(
               "snapshot of port %0d at frame %0d row %0d DATA%0d reads 0x%08h, model 0x%08h%s",
               p,
               k,
               row,
               w,
               got[row][w],
               want[w],
               known[w] ? $sformatf(
                   ", counted 0x%08h", own[w]
               ) : ""
               ));
        end else if (known[w] && want[w] != own[w]) begin
          fail($sformatf(
               "model snapshot of port %0d row %0d DATA%0d is 0x%08h, counted 0x%08h",
               p,
               row,
               w,
               want[w],
               own[w]
               ));
        end
      end
    end
  endfunction

  task automatic snapshot_read(input int p, output stats_rows_t rows);
    for (int row = 0; row <= TENANTS; row++) begin
      logic [31:0] data[4];
      host_take();
      host.stats_row(p, 1'b1, row, data);
      host_give();
      foreach (data[w]) rows[row][w] = data[w];
    end
  endtask

  // Counted events in the frame of a commit
  task automatic snapshot_events(input int p, input int step, input int stamp);
    result_e res;
    ccd_tb_top.u_framer.inject(p, step % 4, 16 + step);
    ccd_tb_top.u_hint.post(p, 7, 100, 1);
    ccd_tb_top.u_hint.post(p, 7, 100, 3);
    if (step % 4 == 1) begin
      host_take();
      host.quiet(p, stamp + 2, 400, 200 + p, res);
      host_give();
      quiet_stamps[p].push_back(stamp);
      if (res != RESULT_OK)
        fail($sformatf("quiet request of port %0d refused with %s", p, res.name()));
    end
  endtask

  // The next commit is made once the snapshot is read, so that it falls in
  // the frame after the last one even when a stalled map is still draining
  task automatic snapshot_port(input int p, input int n, inout int words, inout int differ,
                               inout int snapshots);
    int stamp, next_stamp;
    host.settle(p);
    swap_commit(p, 0, stamp);
    commit_stamps[p].push_back(stamp);
    for (int step = 0; step < n; step++) begin
      stats_rows_t rows;
      longint      granted   [TENANTS];
      int          map_before[TENANTS];
      int          counted   [      5];
      longint flip_cycle, read_cycle;
      snapshot_events(p, step, stamp);

      // The sync that takes the commit and the counts at it
      while (ccd_tb_top.sync_frame[p] < 0 || frame_diff(
          ccd_tb_top.sync_frame[p], stamp + 1
      ) < 0)
      @(posedge ccd_tb_top.clk);
      if (frame_diff(ccd_tb_top.sync_frame[p], stamp + 1) != 0)
        fail($sformatf("port %0d commit of frame %0d waited past its sync", p, stamp));
      granted    = ccd_tb_top.sync_granted[p];
      map_before = ccd_tb_top.sync_map[p];
      counted[0] = ccd_tb_top.sync_aborts[p];
      counted[1] = ccd_tb_top.sync_late[p];
      counted[2] = ccd_tb_top.sync_dropped[p];
      // Each window is placed by the build after its request
      counted[3] = 0;
      foreach (quiet_stamps[p][m])
      if (frame_diff(quiet_stamps[p][m] + 2, stamp + 1) <= 0) counted[3]++;
      counted[4] = 1 + step;
      flip_cycle = cycle_now;

      // A read while the rows are copied may see old or new words and no
      // register tells when that copy ends, so the rows are read once
      // copy-forward is done
      host.settle(p);
      snapshot_read(p, rows);
      read_cycle = cycle_now;
      if (step + 1 < n) begin
        swap_commit(p, step + 1, next_stamp);
        commit_stamps[p].push_back(next_stamp);
      end

      // Every record of a map cut by this sync was queued before it, and
      // records so queued may still be waiting for TREADY
      while (frame_diff(
          ccd_tb_top.u_checker.last_done_frame[p], stamp + 1
      ) < 0)
      @(posedge ccd_tb_top.clk);
      foreach (granted[t])
      granted[t] += ccd_tb_top.u_checker.map_words(p, stamp + 1, t) - map_before[t];
      snapshot_compare(p, stamp + 1, rows, granted, counted, words, differ);
      if (step < 2)
        note($sformatf(
             "port %0d snapshot of frame %0d: sync at cycle %0d, read %0d later, map done %0d later",
             p,
             stamp + 1,
             flip_cycle,
             read_cycle - flip_cycle,
             cycle_now - flip_cycle
             ));
      snapshots++;
      stamp = next_stamp;
    end
  endtask

  localparam int STALL_STEP = 1_000;
  localparam int STALL_FROM = 10_000;

  task automatic test_stats_snapshot(output int min_maps);
    int
        n,
        words[PORTS],
        differ[PORTS],
        snapshots[PORTS],
        total_words,
        total_differ,
        total_snapshots;
    int gaps;
    bit stall;
    n = frames(64, 3);
    watchdog(longint'(n + 60) * FRAME_CYCLES);
    stall = $test$plusargs("stall");
    if (stall) for (int p = 0; p < PORTS; p++) ccd_tb_top.sync_phase[p] = 100 + p * STALL_STEP;
    full_load_start(ccd_plan::full());

    // With +stall the syncs of the ports are close together and the grant
    // stream stops before the first packing phase until after the last next
    // sync, so every port's next sync, which takes a commit, cuts a map whose
    // queued records are sent after it
    if (stall) begin
      if (n < 4) fail("a stalled run needs 4 frames");
      fork
        begin
          wait_frames(0, 2);
          cycles(STALL_FROM);
          ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
          cycles(FRAME_CYCLES - STALL_FROM + PORTS * STALL_STEP);
          ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;
        end
      join_none
    end
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      commit_stamps[p].delete();
      quiet_stamps[p].delete();
      words[p]     = 0;
      differ[p]    = 0;
      snapshots[p] = 0;
      fork
        snapshot_port(port, n, words[port], differ[port], snapshots[port]);
      join_none
    end
    wait fork;
    quiesce();
    total_words     = 0;
    total_differ    = 0;
    total_snapshots = 0;
    gaps            = 0;
    for (int p = 0; p < PORTS; p++) begin
      total_words += words[p];
      total_differ += differ[p];
      total_snapshots += snapshots[p];
      for (int m = 1; m < commit_stamps[p].size(); m++)
      gaps += frame_diff(commit_stamps[p][m], commit_stamps[p][m-1]) - 1;
    end
    $display(
        "FIGURE stats_snapshot: %0d snapshots of %0d rows read, %0d of %0d words differ, %0d frames without a commit",
        total_snapshots, TENANTS + 1, total_differ, total_words, gaps);
    if (total_snapshots != PORTS * n) fail("fewer snapshots read than commits made");
    if (stall) begin
      int cut;
      cut = 0;
      for (int p = 0; p < PORTS; p++) cut += ccd_tb_top.u_checker.aborts[p];
      $display("FIGURE stats_snapshot_stalled: %0d maps cut by a sync that took a commit", cut);
      if (cut < PORTS) fail("the stall cut fewer maps than there are ports");
    end
    if (gaps > 0) fail($sformatf("%0d frames passed without a commit", gaps));
    final_checks();
    min_maps = PORTS * n;
  endtask

  // ==========================================================================
  // small_demand
  // ==========================================================================

  // Demand under one grant, with no fixed words and an assured rate under 16
  task automatic test_small_demand(output int min_maps);
    localparam int SMALL = 4;
    localparam int SILENT = 12;
    localparam int LOADED = 16;
    localparam int QUEUED = 10;
    ccd_port_cfg c;
    int n, interval, stamp, from, first, last, polls, answered, poll, raise, estimate;

    n = frames(24, 16);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c                          = ccd_plan::common();
    c.port.poll_interval       = 8'd4;
    c.tcont[SMALL].enable      = 1'b1;
    c.tcont[SMALL].reporting   = 1'b1;
    c.tcont[SMALL].assured     = 16'd8;
    c.tcont[SILENT].enable     = 1'b1;
    c.tcont[SILENT].reporting  = 1'b0;
    c.tcont[SILENT].assured    = 16'd8;
    c.tcont[SILENT].nonassured = 16'd200;
    c.tcont[LOADED].enable     = 1'b1;
    c.tcont[LOADED].reporting  = 1'b1;
    c.tcont[LOADED].assured    = 16'd64;
    c.tcont[LOADED].nonassured = 16'd2000;
    ccd_plan::populate(0, c, 1'b1);
    population.mode[0][SMALL]  = QUEUE_FILL;
    population.rate[0][SMALL]  = 0;
    population.queue[0][SMALL] = QUEUED;
    configure(0, c);
    interval = c.port.poll_interval;
    ccd_tb_top.u_checker.watch_port = 0;
    ccd_tb_top.u_checker.watch_tcont = '{SMALL, SILENT, LOADED, 0};
    start(8'h01, 1'b0);
    check_guaranteed = 1'b1;
    void'(ccd_tb_top.u_framer.post(
        0, ccd_tb_top.u_framer.occupancy(count(0), LOADED, BACKLOG_WORDS)
    ));
    ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0), SMALL, QUEUED), stamp);

    // Reporting T-CONT polled within the interval once its report is in use
    from  = stamp + 2;
    first = -1;
    while (first < 0 && frame_diff(
        count(0), from + interval + 2
    ) <= 0) begin
      wait_map(0);
      if (frame_diff(
              ccd_tb_top.u_checker.watch_log[$].frame, from
          ) >= 0 && ccd_tb_top.u_checker.watch_log[$].words[0] != 0)
        first = ccd_tb_top.u_checker.watch_log[$].frame;
    end
    if (first < 0 || frame_diff(first, from) > interval)
      fail($sformatf(
           "T-CONT %0d reporting %0d words, report in use from frame %0d, first grant in frame %0d",
           SMALL,
           QUEUED,
           from,
           first
           ));

    // The framer answers the poll with a report of the polled frame
    if (first >= 0) begin
      wait_frames(0, population.rtt[0][SMALL] + 2);
      answered = 0;
      foreach (population.sent[0][SMALL][m])
      if (population.sent[0][SMALL][m].frame == first) answered++;
      if (answered != 1)
        fail($sformatf(
             "%0d reports of T-CONT %0d answer its poll in frame %0d", answered, SMALL, first));
    end

    wait_all_frames(n, 8'h01);
    quiesce();

    // Only polls for the small queue, never more than interval + 1 frames apart
    last  = -1;
    polls = 0;
    foreach (ccd_tb_top.u_checker.watch_log[m]) begin
      int f, w;
      f = ccd_tb_top.u_checker.watch_log[m].frame;
      w = ccd_tb_top.u_checker.watch_log[m].words[0];
      if (frame_diff(f, from) < 0) continue;
      if (w == 0) begin
        if (last >= 0 && frame_diff(f, last) > interval + 1)
          fail($sformatf("T-CONT %0d not polled from frame %0d to %0d", SMALL, last, f));
        continue;
      end
      if (w != MIN_GRANT)
        fail($sformatf(
             "T-CONT %0d granted %0d words in frame %0d, a poll of %0d expected",
             SMALL,
             w,
             f,
             MIN_GRANT
             ));
      last = f;
      polls++;
    end
    if (polls < 3) fail($sformatf("T-CONT %0d polled %0d times, 3 planned", SMALL, polls));

    // Non-reporting T-CONT: polled from a zero estimate, then granted the
    // estimate of a fully used poll, u + u / 2 + 16 words
    poll = -1;
    raise = -1;
    estimate = MIN_GRANT + MIN_GRANT / 2 + 16;
    foreach (ccd_tb_top.u_checker.watch_log[m]) begin
      int f, w;
      f = ccd_tb_top.u_checker.watch_log[m].frame;
      w = ccd_tb_top.u_checker.watch_log[m].words[1];
      if (w == 0) continue;
      if (poll < 0) begin
        poll = f;
        if (w != MIN_GRANT)
          fail($sformatf("T-CONT %0d with a zero estimate granted %0d words", SILENT, w));
      end else begin
        raise = f;
        if (w != estimate || frame_diff(f, poll) > population.rtt[0][SILENT] + 3)
          fail($sformatf(
               "T-CONT %0d polled in frame %0d, then granted %0d words in frame %0d, %0d expected",
               SILENT,
               poll,
               w,
               f,
               estimate
               ));
        break;
      end
    end
    if (poll < 0 || frame_diff(poll, ccd_tb_top.u_checker.watch_log[0].frame) > interval + 3)
      fail($sformatf("T-CONT %0d with a zero estimate first granted in frame %0d", SILENT, poll));
    if (raise < 0) fail($sformatf("T-CONT %0d never granted after its poll", SILENT));

    final_checks();
    min_maps = PORTS * (n - 4);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run(input string name, output int min_maps);
    // Initial blocks run in no set order, so the driver may not exist yet
    wait (ccd_tb_top.u_host.driver != null);
    host = ccd_tb_top.u_host.driver;
    if (!$value$plusargs("frames=%d", frames_arg)) frames_arg = 0;
    if ($value$plusargs("ready=%d", ready_arg)) begin
      ccd_tb_top.ready_mode    = ccd_tb_top.READY_RANDOM;
      ccd_tb_top.ready_percent = ready_arg;
    end
    min_maps = 0;
    case (name)
      "guaranteed":           test_guaranteed(min_maps);
      "occupancy_bound":      test_occupancy_bound(min_maps);
      "stale_report":         test_stale_report(min_maps);
      "backpressure_overrun": test_backpressure_overrun(min_maps);
      "reset_traffic":        test_reset_traffic(min_maps);
      "malformed":            test_malformed(min_maps);
      "full_load":            test_full_load(min_maps);
      "all_granted":          test_all_granted(min_maps);
      "reconfig":             test_reconfig(min_maps);
      "fronthaul":            test_fronthaul(min_maps);
      "quiet_window":         test_quiet_window(min_maps);
      "calendar_wrap":        test_calendar_wrap(min_maps);
      "tenant_delete":        test_tenant_delete(min_maps);
      "move_report":          test_move_report(min_maps);
      "move_idle":            test_move_idle(min_maps);
      "merge_frame_end":      test_merge_frame_end(min_maps);
      "weight_raise":         test_weight_raise(min_maps);
      "small_demand":         test_small_demand(min_maps);
      "worst_case":           test_worst_case(min_maps);
      "sweep":                test_sweep(min_maps);
      "budget":               test_budget(min_maps);
      "stats_snapshot":       test_stats_snapshot(min_maps);
      "early_sync":           test_early_sync(min_maps);
      "sync_last_record":     test_sync_last_record(min_maps);
      "review_select_wait", "review_select_order", "review_close_take", "review_chain_budget",
          "review_late_drain", "review_late_owed", "review_spent_hold", "review_move_all",
          "review_weight_toggle", "review_overflow_walk", "review_overflow_spike",
          "review_overflow_mass", "review_r32_tenants":
      run_review_case(name, min_maps);
      default:                run_coverage_case(name, min_maps);
    endcase
  endtask

  `include "ccd_tb_coverage_cases.svh"
  `include "ccd_tb_review_cases.svh"
  `include "ccd_tb_cut_cases.svh"
  `include "ccd_tb_move_cases.svh"
  `include "ccd_tb_sync_cases.svh"

endmodule
