// ============================================================================
// ccd_tb_sync_cases.svh  Syncs that meet the end of a build
// ============================================================================

  // ==========================================================================
  // Common tasks
  // ==========================================================================

  // A delay to the first sync that no run reaches, for ports left out of a case
  localparam int QUIET_PHASE = 32'h3FFF_FFFF;

  typedef struct {
    int          frame;
    grant_kind_e kind;
    longint      cycle;
  } close_t;

  close_t close_log[PORTS][$];

  // Records with TLAST as transferred, whatever the map checker makes of them
  task automatic close_watch();
    forever begin
      @(posedge ccd_tb_top.clk);
      if (ccd_tb_top.rst_n && ccd_tb_top.m_axis_grant_tvalid && ccd_tb_top.m_axis_grant_tready &&
          ccd_tb_top.m_axis_grant_tlast) begin
        grant_rec_t rec;
        rec = grant_rec_t'(ccd_tb_top.m_axis_grant_tdata);
        close_log[int'(ccd_tb_top.m_axis_grant_tid)].push_back(
            '{int'(ccd_tb_top.m_axis_grant_tuser), rec.kind, cycle_now});
      end
    end
  endtask

  // Between clock edges, once the cycle count has reached c
  task automatic until_cycle(input longint c);
    while (cycle_now < c) begin
      @(negedge ccd_tb_top.clk);
      #0.1;
    end
  endtask

  // The next sync of port p, by the cycle in which the block takes it
  task automatic next_sync(input int p, output longint cycle);
    int k;
    k = count(p);
    while (count(p) == k) @(posedge ccd_tb_top.clk);
    cycle = ccd_tb_top.u_checker.sync_cycle[p];
  endtask

  // Syncs and traffic on port p alone, the plan committed before the first
  // sync
  task automatic start_alone(input int p);
    ccd_tb_top.u_framer.enable = 1'b1;
    ccd_tb_top.sync_run = 1'b1;
    wait_frames(p, 2);
    prime(PORTS'(1) << p);
  endtask

  // ==========================================================================
  // sync_last_record
  // ==========================================================================

  // One port with 12 to 20 fixed T-CONTs of one tenant. The grant stream
  // stops 100 cycles after each sync and starts again lead cycles before the
  // next one. Every map must close once, and an abort record, an overrun
  // count, the OVERRUN cause, PORT_FLAGS.OVERRUN and a PORT_CUT write must
  // come together or not at all.
  //
  // The syncs are 34,007 cycles apart, one less than a multiple of the eight
  // cycles of the port wheel. A lead one less than the frame before keeps
  // the release in its place on the wheel and brings the sync one cycle
  // closer to it, so the last record is queued at the same cycle after the
  // release and one cycle later against the sync. Stepping the lead down by
  // one a frame from a finished map to a cut one therefore passes the frame
  // in which the last record is queued in the sync cycle. That map is
  // finished and its sync is no overrun. The sweep starts at a lead of 60,
  // and reaches the cut maps by steps of 1 plus a multiple of 8 (up by 15
  // while every map is cut, down to two frames before the last record
  // meets the sync once a map is finished), which keep the wheel phase. It
  // ends two cut maps after the last finished one and fails unless it saw
  // both.
  task automatic test_sync_last_record(output int min_maps);
    localparam int Port = 0;
    localparam int StallFrom = 100;
    localparam int LeadFirst = 60;
    localparam int LeadMost = 2000;
    localparam int SweepLimit = 40;
    localparam int CloseLimit = 2000;
    localparam int Period = 34_007;
    ccd_port_cfg        c;
    int                 records;
    int                 n;
    int                 lead;
    int                 swept;
    int                 finished;
    int                 overran;
    int                 overran_run;
    int                 overruns_before;
    int                 last_finished_lead;
    longint             s0;
    longint             s1;
    logic        [31:0] cut_before;
    logic        [31:0] data;
    logic        [31:0] status;
    logic        [31:0] row        [4];

    n = frames(4, 2);
    watchdog(longint'(SweepLimit + n + 12) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) if (p != Port) ccd_tb_top.sync_phase[p] = QUIET_PHASE;
    ccd_tb_top.sync_period[Port] = Period;
    bring_up();

    // Each T-CONT on its own ONU, so that every record starts a burst
    c = ccd_plan::common();
    records = $urandom_range(20, 12);
    for (int m = 0; m < records; m++) begin
      int i;
      i                    = 20 * m;
      c.tcont[i].enable    = 1'b1;
      c.tcont[i].reporting = 1'b0;
      c.tcont[i].tenant    = 4'd0;
      c.tcont[i].fixed     = 16'($urandom_range(120, 100));
    end
    ccd_plan::populate(Port, c, 1'b0);
    configure(Port, c);
    note($sformatf("port %0d: %0d fixed T-CONTs of 100 to 120 words, syncs %0d cycles apart",
                   Port, records, Period));
    fork
      close_watch();
    join_none
    start_alone(Port);
    check_guaranteed = 1'b1;
    wait_frames(Port, 1);

    // Sweep
    rd(ccd_regs_port_cut(Port), cut_before);
    host.stats_row(Port, 1'b0, TENANTS, row);
    overruns_before = int'(fget(row[1], "STATS_PORT_D1_OVERRUNS"));
    swept = 0;
    finished = 0;
    overran = 0;
    overran_run = 0;
    last_finished_lead = -1;
    lead = LeadFirst;
    next_sync(Port, s0);
    while (swept < SweepLimit && overran_run < 2 && lead > 0 && lead <= LeadMost) begin
      int     frame;
      int     closes;
      bit     aborted;
      bit     overrun_counted;
      bit     cause;
      bit     flag;
      string  seen;
      cut_t   cut;
      longint closed_at;

      frame = count(Port) + 1;
      s1 = s0 + Period;
      until_cycle(s0 + StallFrom - 1);
      ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
      until_cycle(s1 - lead - 1);
      ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;

      // Closes of the map, and the stall of the next frame once it is closed
      until_cycle(s1 + StallFrom - 1);
      while (!close_seen(Port, frame) && cycle_now < s1 + CloseLimit) @(posedge ccd_tb_top.clk);
      ccd_tb_top.ready_mode = ccd_tb_top.READY_LOW;
      if (count(Port) != frame) fail($sformatf("port %0d synced off its period", Port));

      closes  = 0;
      aborted = 1'b0;
      seen    = "";
      foreach (close_log[Port][m]) begin
        if (close_log[Port][m].frame != frame) continue;
        closes++;
        closed_at = close_log[Port][m].cycle - s1;
        if (close_log[Port][m].kind == GRANT_ABORT) aborted = 1'b1;
        seen = {seen, $sformatf(" %s at %0d cycles from the sync", close_log[Port][m].kind.name(),
                                close_log[Port][m].cycle - s1)};
      end
      note($sformatf("lead %0d: map of frame %0d closed by%s", lead, frame, seen));
      if (closes == 0)
        fail($sformatf("lead %0d: map of frame %0d not closed %0d cycles after the next sync",
                       lead, frame, CloseLimit));
      if (closes > 1)
        fail($sformatf("lead %0d: map of frame %0d closed %0d times:%s", lead, frame, closes, seen));

      // Every sign of an overrun against the abort record
      rd(ccd_regs_port_cut(Port), data);
      host.stats_row(Port, 1'b0, TENANTS, row);
      overrun_counted = int'(fget(row[1], "STATS_PORT_D1_OVERRUNS")) != overruns_before;
      overruns_before = int'(fget(row[1], "STATS_PORT_D1_OVERRUNS"));
      rd(rc("REG_IRQ_STATUS"), status);
      cause = (status & rc("IRQ_OVERRUN")) != 0;
      wr(rc("REG_IRQ_STATUS"), rc("IRQ_OVERRUN"));
      rd(ccd_regs_port_flags(Port), status);
      flag = (status & rc("PORT_FLAGS_OVERRUN")) != 0;
      if (overrun_counted != aborted || cause != aborted || flag != aborted)
        fail($sformatf(
             "lead %0d: map of frame %0d %s an abort record, but the overrun count %s, OVERRUN %s and PORT_FLAGS.OVERRUN %s",
             lead, frame, aborted ? "has" : "has no", overrun_counted ? "rose" : "held",
             cause ? "raised" : "clear", flag ? "set" : "clear"));
      if (!aborted && data != cut_before)
        fail($sformatf("lead %0d: PORT_CUT written (0x%08h to 0x%08h) with no abort record",
                       lead, cut_before, data));
      if (aborted) begin
        cut = cut_decode(data);
        if (cut.phase != CUT_PACKING)
          fail($sformatf("lead %0d: map of frame %0d cut in phase %s, records were queued",
                         lead, frame, cut.phase.name()));
      end
      cut_before = data;

      // Next lead
      swept++;
      if (aborted) begin
        overran++;
        if (finished > 0) overran_run++;
        lead = (finished > 0) ? lead - 1 : lead + 15;
      end else begin
        finished++;
        overran_run = 0;
        last_finished_lead = lead;

        // The last record meets the sync at about lead + closed_at - 1
        if (finished == 1) begin
          int meets;
          meets = lead + int'(closed_at) - 1;
          lead--;
          while (lead - 8 >= meets + 2) lead -= 8;
        end else lead--;
      end
      s0 = s1;
    end
    ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;

    // The sweep must cross the sync
    $display("FIGURE sync_last_record: %0d frames, %0d maps finished, %0d cut, last finished at lead %0d",
             swept, finished, overran, last_finished_lead);
    if (finished == 0 || overran_run == 0)
      fail($sformatf("the sweep never went from a finished map to a cut one: %0d maps finished, %0d cut",
                     finished, overran));

    wait_frames(Port, n);
    quiesce();
    final_checks();
    min_maps = swept + n - 2;
  endtask

  function automatic bit close_seen(int p, int frame);
    foreach (close_log[p][m]) if (close_log[p][m].frame == frame) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // early_sync with +cut=boundary or +cut=capacity
  // ==========================================================================

`ifndef CCD_NETLIST
  longint capacity_from  [PORTS];
  longint capacity_length[PORTS];
  int     capacity_builds[PORTS];

  // Start and length of the capacity phase in the last build of port p that
  // went on to its surplus phase, from the sequencer's phase. Only the
  // placing of the capacity cuts uses it.
  task automatic capacity_watch(input int p);
    longint began;
    phase_e was;
    began = 0;
    was   = PHASE_IDLE;
    forever begin
      phase_e now;
      @(negedge ccd_tb_top.clk);
      #0.1;
      now = phase_e'(ccd_tb_top.u_dut.seq_all_phase[p]);
      if (now == PHASE_CAPACITY && was != PHASE_CAPACITY) began = cycle_now;
      if (now == PHASE_SURPLUS && was == PHASE_CAPACITY) begin
        capacity_from[p]   = began - ccd_tb_top.u_checker.sync_cycle[p];
        capacity_length[p] = cycle_now - began;
        capacity_builds[p]++;
      end
      was = now;
    end
  endtask
`endif

  // 60 to 400 T-CONTs in 1 to 8 tenants with random service, within admission
  function automatic ccd_port_cfg random_plan();
    ccd_port_cfg c;
    do begin
      int tconts;
      int tenants;
      c       = ccd_plan::common();
      tconts  = $urandom_range(400, 60);
      tenants = $urandom_range(8, 1);
      foreach (c.tenant[t]) begin
        c.tenant[t].weight   = 6'($urandom_range(63, 0));
        c.tenant[t].max_rate = ($urandom_range(3, 0) == 0) ? 16'($urandom_range(20000, 2000)) : 16'hFFFF;
      end
      for (int m = 0; m < tconts; m++) begin
        int i;
        do i = $urandom_range(TCONTS - 1, 0); while (c.tcont[i].enable);
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = $urandom_range(3, 0) != 0;
        c.tcont[i].tenant     = 4'($urandom_range(tenants - 1, 0));
        c.tcont[i].onu        = 8'($urandom_range(ONUS - 1, 0));
        c.tcont[i].fixed      = ($urandom_range(9, 0) == 0) ? 16'($urandom_range(64, 16)) : 16'd0;
        c.tcont[i].assured    = ($urandom_range(4, 0) == 0) ? 16'($urandom_range(160, 8)) : 16'd0;
        c.tcont[i].nonassured = 16'($urandom_range(3000, 0));
        c.tcont[i].besteffort = 16'($urandom_range(3000, 0));
        c.tcont[i].weight_na  = 6'($urandom_range(63, 0));
        c.tcont[i].weight_be  = 6'($urandom_range(63, 0));
      end
    end while (!c.admits());
    return c;
  endfunction

  // One port, the others without syncs, and one early sync a frame, each
  // cutting the build that its port's sync started. Boundary cuts come
  // +offset_first to +offset_last cycles after that sync, +offset_step apart.
  // Capacity cuts come that many cycles after the start of the capacity phase
  // of the build before. The syncs are otherwise DEADLINE apart. The model
  // replays each cut from PORT_CUT, and the map of every build after a cut
  // and of the frames after the sweep must equal its prediction.
  //
  // No commit is pending at any cut, because the state that a boundary cut
  // leaves is not specified when a commit is decided at the next sync.
  task automatic test_early_sync_sweep(input cut_phase_e want, output int min_maps);
    localparam int Port = 0;
    ccd_port_cfg c;
    int          first;
    int          last;
    int          step;
    int          n;
    int          offsets;
    int          cuts;
    int          reached;
    int          enabled;
    int          phases   [CUT_PACKING + 1];
    string       tally;

`ifdef CCD_NETLIST
    if (want == CUT_CAPACITY) begin
      fail("capacity cuts are placed from the sequencer's phase, which a netlist does not keep");
      min_maps = 0;
      return;
    end
`endif
    if (!$value$plusargs("offset_first=%d", first)) first = (want == CUT_BOUNDARY) ? 48 : -2;
    if (!$value$plusargs("offset_last=%d", last)) last = (want == CUT_BOUNDARY) ? 77 : 12;
    if (!$value$plusargs("offset_step=%d", step)) step = 1;
    if (step < 1 || last < first) fail($sformatf("offsets %0d to %0d by %0d", first, last, step));
    offsets = (step < 1 || last < first) ? 0 : (last - first) / step + 1;
    n = frames(3, 2);
    watchdog(longint'(offsets + n + 10) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) if (p != Port) ccd_tb_top.sync_phase[p] = QUIET_PHASE;
    ccd_tb_top.sync_period[Port] = DEADLINE;
    foreach (phases[ph]) phases[ph] = 0;
    bring_up();

    c = random_plan();
    ccd_plan::populate(Port, c, 1'b0);
    for (int i = 0; i < TCONTS; i++) begin
      if (!c.tcont[i].enable) continue;
      population.mode[Port][i]  = ($urandom_range(2, 0) == 0) ? QUEUE_BACKLOG : QUEUE_FILL;
      population.rate[Port][i]  = $urandom_range(4000, 0);
      population.queue[Port][i] = (population.mode[Port][i] == QUEUE_BACKLOG) ? BACKLOG_WORDS : 0;
    end
    configure(Port, c);
    enabled = 0;
    foreach (c.tcont[i]) if (c.tcont[i].enable) enabled++;
    note($sformatf("port %0d: %0d T-CONTs enabled, cuts in phase %s at offsets %0d to %0d by %0d",
                   Port, enabled, want.name(), first, last, step));

    ccd_tb_top.u_checker.cut_replay = 1'b1;
    fork
      cut_watch();
`ifndef CCD_NETLIST
      capacity_watch(Port);
`endif
    join_none
    start_alone(Port);
    wait_frames(Port, 2);

    // One cut a frame
    cuts    = 0;
    reached = 0;
    for (int offset = first; offset <= last && offsets > 0; offset += step) begin
      int     early;
      int     seen;
      longint limit;

      early = offset;
`ifndef CCD_NETLIST
      if (want == CUT_CAPACITY) begin
        int builds;
        builds = capacity_builds[Port];
        limit  = cycle_now + FRAME_CYCLES;
        while (capacity_builds[Port] == builds && cycle_now < limit) @(posedge ccd_tb_top.clk);
        if (capacity_builds[Port] == builds) begin
          fail("no capacity phase seen in a frame");
          break;
        end
        early = int'(capacity_from[Port]) + offset;
        note($sformatf("capacity phase %0d cycles long from %0d cycles after the sync, early sync at %0d",
                       capacity_length[Port], capacity_from[Port], early));
      end
`endif
      seen = cut_seen[Port].size();
      ccd_tb_top.sync_early[Port] = early;
      limit = cycle_now + 2 * FRAME_CYCLES;
      while (cut_seen[Port].size() == seen && cycle_now < limit) @(posedge ccd_tb_top.clk);
      if (cut_seen[Port].size() == seen) begin
        fail($sformatf("early sync %0d cycles after the sync cut no build", early));
        break;
      end
      cuts++;
      phases[int'(cut_seen[Port][$].phase)]++;
      if (cut_seen[Port][$].phase == want) reached++;
    end

    // Frames after the sweep, every map against the model
    wait_frames(Port, n + 1);
    quiesce();
    tally = "";
    foreach (phases[ph]) begin
      cut_phase_e phase;
      phase = cut_phase_e'(ph);
      if (phases[ph] > 0) tally = {tally, $sformatf(" %0d in %s", phases[ph], phase.name())};
    end
    $display("FIGURE early_sync_%s: %0d cuts,%s", want.name(), cuts, tally);
    if (reached == 0) fail($sformatf("no early sync of the sweep cut phase %s", want.name()));
    begin
      logic [31:0] row[4];
      host.stats_row(Port, 1'b0, TENANTS, row);
      if (ccd_tb_top.u_checker.aborts[Port] != cuts || ccd_tb_top.u_checker.cuts_early[Port] != cuts ||
          cut_seen[Port].size() != cuts || model.replays(Port) != cuts)
        fail($sformatf(
             "port %0d: %0d maps aborted, %0d after an early sync, %0d cut states read, %0d replayed, %0d early syncs",
             Port, ccd_tb_top.u_checker.aborts[Port], ccd_tb_top.u_checker.cuts_early[Port],
             cut_seen[Port].size(), model.replays(Port), cuts));
      if (fget(row[1], "STATS_PORT_D1_OVERRUNS") != cuts)
        fail($sformatf("port %0d counts %0d overruns after %0d early syncs", Port,
                       fget(row[1], "STATS_PORT_D1_OVERRUNS"), cuts));
    end
    final_checks();
    min_maps = cuts + n;
  endtask
