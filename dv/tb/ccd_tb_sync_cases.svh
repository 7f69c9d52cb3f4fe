// ============================================================================
// ccd_tb_sync_cases.svh  Syncs that meet the end of a build
// ============================================================================

  // ==========================================================================
  // Common tasks
  // ==========================================================================

  // A sync period that no run reaches, for ports that stay out of a case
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

  // One port with 13 to 15 fixed T-CONTs of one tenant. The grant stream
  // stops 100 cycles after each sync and starts again lead cycles before the
  // next one, lead falling by one a frame from 60. Every map must close once,
  // and an abort record, an overrun count, the OVERRUN cause,
  // PORT_FLAGS.OVERRUN and a PORT_CUT write must come together or not at
  // all. The sweep ends two overruns after the last finished map, and fails
  // unless it saw both.
  //
  // The syncs are 34,007 cycles apart, one less than a multiple of the eight
  // cycles of the port wheel, so the release keeps its place on the wheel
  // while the sync comes one cycle closer to it each frame. The last record
  // of the map is then queued at the same cycle after the release in every
  // frame, and in the sync cycle itself in exactly one frame of the sweep.
  // That map is finished and its sync is no overrun.
  task automatic test_sync_last_record(output int min_maps);
    localparam int Port = 0;
    localparam int StallFrom = 100;
    localparam int LeadFirst = 60;
    localparam int LeadLast = 40;
    localparam int CloseLimit = 2000;
    localparam int Period = 34_007;
    ccd_port_cfg        c;
    int                 records;
    int                 n;
    int                 swept;
    int                 finished;
    int                 overran;
    int                 overran_run;
    int                 overruns_before;
    int                 first_abort_lead;
    longint             s0;
    longint             s1;
    logic        [31:0] cut_before;
    logic        [31:0] data;
    logic        [31:0] status;
    logic        [31:0] row        [4];

    n = frames(4, 2);
    watchdog(longint'(LeadFirst - LeadLast + n + 12) * FRAME_CYCLES);
    for (int p = 0; p < PORTS; p++) if (p != Port) ccd_tb_top.sync_phase[p] = QUIET_PHASE;
    ccd_tb_top.sync_period[Port] = Period;
    bring_up();

    // Each T-CONT on its own ONU, so that every record starts a burst
    c = ccd_plan::common();
    records = $urandom_range(15, 13);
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
    first_abort_lead = -1;
    next_sync(Port, s0);
    for (int lead = LeadFirst; lead >= LeadLast && overran_run < 2; lead--) begin
      int     frame;
      int     closes;
      bit     aborted;
      bit     overrun_counted;
      bit     cause;
      bit     flag;
      string  seen;
      cut_t   cut;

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

      swept++;
      if (aborted) begin
        overran++;
        overran_run++;
        if (first_abort_lead < 0) first_abort_lead = lead;
      end else begin
        finished++;
        overran_run = 0;
      end
      s0 = s1;
    end
    ccd_tb_top.ready_mode = ccd_tb_top.READY_ALWAYS;

    // The sweep must cross the sync
    $display("FIGURE sync_last_record: %0d leads, %0d maps finished, %0d cut, first cut at lead %0d",
             swept, finished, overran, first_abort_lead);
    if (finished == 0 || overran == 0)
      fail($sformatf("leads %0d to %0d never crossed the sync: %0d maps finished, %0d cut",
                     LeadFirst, LeadLast, finished, overran));

    wait_frames(Port, n);
    quiesce();
    final_checks();
    min_maps = swept + n - 2;
  endtask

  function automatic bit close_seen(int p, int frame);
    foreach (close_log[p][m]) if (close_log[p][m].frame == frame) return 1'b1;
    return 1'b0;
  endfunction
