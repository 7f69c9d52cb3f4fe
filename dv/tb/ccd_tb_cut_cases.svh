// ============================================================================
// ccd_tb_cut_cases.svh  Early syncs that cut a build, replayed by the model
// ============================================================================

  // ==========================================================================
  // Cut state of each overrun
  // ==========================================================================

  localparam int CUT_SETTLE = 16;
  localparam int CUT_PASS_OFFSET = 2000;
  localparam int CAPACITY_END = 8500;

  cut_t        cut_seen [PORTS] [$];
  logic [31:0] cut_raw  [PORTS] [$];

  // PORT_CUT fields as the register header gives them
  function automatic cut_t cut_decode(logic [31:0] value);
    cut_t        cut;
    int unsigned code;
    code = fget(value, "PORT_CUT_PHASE");
    if (code == rc("PORT_CUT_PHASE_BOUNDARY")) cut.phase = CUT_BOUNDARY;
    else if (code == rc("PORT_CUT_PHASE_PASS")) cut.phase = CUT_PASS;
    else if (code == rc("PORT_CUT_PHASE_CAPACITY")) cut.phase = CUT_CAPACITY;
    else if (code == rc("PORT_CUT_PHASE_SURPLUS")) cut.phase = CUT_SURPLUS;
    else if (code == rc("PORT_CUT_PHASE_PACKING")) cut.phase = CUT_PACKING;
    else begin
      fail($sformatf("PORT_CUT reads 0x%08h after an overrun, phase %0d", value, code));
      cut.phase = CUT_NONE;
    end
    cut.decided    = flag_get(value, "PORT_CUT_DECIDED");
    cut.visits     = int'(fget(value, "PORT_CUT_VISITS"));
    cut.takes      = int'(fget(value, "PORT_CUT_TAKES"));
    cut.dispatches = int'(fget(value, "PORT_CUT_DISPATCHES"));
    if (cut.visits > TCONTS || cut.takes > TENANTS || cut.dispatches > FRAME_WORDS / MIN_GRANT)
      fail($sformatf("PORT_CUT reads 0x%08h, counts out of range", value));
    if (cut.phase inside {CUT_CAPACITY, CUT_SURPLUS, CUT_PACKING} && cut.visits != TCONTS)
      fail($sformatf("PORT_CUT reads 0x%08h, %0d visits in phase %s", value, cut.visits,
                     cut.phase.name()));
    if (!(cut.phase inside {CUT_SURPLUS, CUT_PACKING}) && (cut.takes != 0 || cut.dispatches != 0))
      fail($sformatf("PORT_CUT reads 0x%08h, takes or dispatches before the surplus phase", value));
    if (cut.phase == CUT_BOUNDARY && cut.visits != 0)
      fail($sformatf("PORT_CUT reads 0x%08h, visits in the boundary phase", value));
    if (cut.phase != CUT_BOUNDARY && !cut.decided)
      fail($sformatf("PORT_CUT reads 0x%08h, DECIDED clear after the boundary phase", value));

    return cut;
  endfunction

  // Every map an overrun closed is followed by a read of the port's cut state,
  // and the model replays the cut build before the next map of the port
  // arrives
  task automatic cut_watch();
    forever begin
      @(posedge ccd_tb_top.clk);
      for (int p = 0; p < PORTS; p++) begin
        logic [31:0] value;
        cut_t        cut;
        if (!ccd_tb_top.u_checker.cut_wait[p]) continue;
        cycles(CUT_SETTLE);
        rd(ccd_regs_port_cut(p), value);
        cut = cut_decode(value);
        cut_seen[p].push_back(cut);
        cut_raw[p].push_back(value);
        note($sformatf(
             "port %0d map of frame %0d cut in phase %s after %0d visits, %0d dispatches and %0d takes",
             p,
             ccd_tb_top.u_checker.cut_frame[p],
             cut.phase.name(),
             cut.visits,
             cut.dispatches,
             cut.takes
             ));

        // A packing cut comes after the whole surplus phase
        if (cut.phase == CUT_PACKING) begin
          int dispatches, takes;
          model.build_counts(p, dispatches, takes);
          if (cut.dispatches != dispatches || cut.takes != takes)
            fail($sformatf(
                 "port %0d PORT_CUT gives %0d dispatches and %0d takes for a packing cut, the model's whole phase %0d and %0d",
                 p,
                 cut.dispatches,
                 cut.takes,
                 dispatches,
                 takes
                 ));
        end
        model.replay_cut(p, cut);
        ccd_tb_top.u_checker.cut_replayed(p, cut.phase != CUT_PACKING);
      end
    end
  endtask

  // ==========================================================================
  // early_sync
  // ==========================================================================

  // Each port gets one sync early enough to cut its build in the phase that
  // +cut names, chosen from the timing of the port's last map and moved by
  // +shift cycles, and then runs
  // on for the frames asked for with every map compared with the model. The
  // surplus cuts run at a round and grain of 32 words, so that most turns end
  // a round and a take is often still queued when the abort comes.
  task automatic test_early_sync(output int min_maps);
    string       target;
    cut_phase_e  want;
    int          n;
    int          shift;
    int          offset        [PORTS];
    int          cut_count     [PORTS];
    int          last;
    longint      limit;
    logic [31:0] data;
    logic [31:0] row           [4];

    if (!$value$plusargs("cut=%s", target)) target = "pass";
    case (target)
      "boundary": begin
        test_early_sync_sweep(CUT_BOUNDARY, min_maps);
        return;
      end
      "capacity": begin
        test_early_sync_sweep(CUT_CAPACITY, min_maps);
        return;
      end
      "pass":    want = CUT_PASS;
      "surplus": want = CUT_SURPLUS;
      "packing": want = CUT_PACKING;
      default: begin
        fail($sformatf("+cut=%s names no phase, give boundary, pass, capacity, surplus or packing",
                       target));
        want = CUT_PASS;
      end
    endcase
    if (!$value$plusargs("shift=%d", shift)) shift = 0;
    n = frames(8, 8);
    watchdog(longint'(n + 24) * FRAME_CYCLES);
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg c;
      c = (want == CUT_SURPLUS) ? ccd_plan::worst() : ccd_plan::full();
      ccd_plan::populate(p, c, 1'b1);
      configure(p, c);
    end
    ccd_tb_top.u_checker.cut_replay = 1'b1;
    start('1, 1'b1);
    fork
      cut_watch();
    join_none
    wait_all_frames(6, '1);

    // No cut yet, and OVERRUN alone drives irq
    for (int p = 0; p < PORTS; p++) host.reg_expect(12'(ccd_regs_port_cut(p)), '1, '0, "PORT_CUT");
    host.irq_check(rc("IRQ_ALL"), 1'b1);
    wr(rc("REG_IRQ_ENABLE"), rc("IRQ_OVERRUN"));
    cycles(4);
    if (ccd_tb_top.irq) fail("irq high with OVERRUN enabled and no overrun");

    // Cut points from the last map of each port
    for (int p = 0; p < PORTS; p++) begin
      int first, end_cycle;
      first     = int'(ccd_tb_top.u_checker.first_record_cycles[p]);
      end_cycle = int'(ccd_tb_top.u_checker.last_build_cycles[p]);
      case (want)
        CUT_PASS:    offset[p] = CUT_PASS_OFFSET + 700 * p;
        CUT_SURPLUS: offset[p] = CAPACITY_END + (first - CAPACITY_END) * (p + 1) / (PORTS + 1);
        default:     offset[p] = first + (end_cycle - first) * (p + 1) / (PORTS + 2);
      endcase
      offset[p] += shift;
      note($sformatf("port %0d first record %0d and last record %0d cycles after the sync, early sync at %0d",
                     p, first, end_cycle, offset[p]));
      if (want == CUT_SURPLUS && first < CAPACITY_END + 2 * PORTS)
        fail($sformatf("port %0d sends its first record %0d cycles after its sync, no room for a surplus cut",
                       p, first));
      cut_count[p] = cut_seen[p].size();
      ccd_tb_top.sync_early[p] = offset[p];
    end

    // One cut each, replayed
    limit = cycle_now + 3 * FRAME_CYCLES;
    for (int p = 0; p < PORTS; p++) begin
      while (cut_seen[p].size() == cut_count[p] && cycle_now < limit) @(posedge ccd_tb_top.clk);
      if (cut_seen[p].size() == cut_count[p]) fail($sformatf("early sync of port %0d cut no build", p));
      else if (cut_seen[p][$].phase != want)
        fail($sformatf("early sync of port %0d %0d cycles after its sync cut phase %s, not %s",
                       p, offset[p], cut_seen[p][$].phase.name(), want.name()));
    end
    if (want == CUT_SURPLUS) begin
`ifdef CCD_NETLIST
      fail("surplus cuts are counted by a cover point, which a netlist does not carry");
`else
      int queued;
      queued = 0;
      for (int p = 0; p < PORTS; p++) queued += ccd_tb_top.u_dut.u_ccd_cover_tcont.abort_queued_count[p];
      $display("FIGURE early_sync_take_queued: %0d of %0d surplus cuts closed with a take queued",
               queued, PORTS);
      if (queued == 0) fail("no surplus cut found a take queued");
`endif
    end
    if (!ccd_tb_top.irq) fail("irq low after an overrun with OVERRUN enabled");
    host.irq_check(rc("IRQ_OVERRUN"), 1'b1);
    cycles(4);
    if (ccd_tb_top.irq) fail("irq still high after OVERRUN was cleared");

    // Frames after the cut, every map against the model
    last = 0;
    for (int p = 0; p < PORTS; p++) if (count(p) > last) last = count(p);
    wait_all_frames(last + n, '1);
    quiesce();

    for (int p = 0; p < PORTS; p++) begin
      host.stats_row(p, 1'b0, TENANTS, row);
      if (ccd_tb_top.u_checker.aborts[p] != 1 || ccd_tb_top.u_checker.cuts_early[p] != 1 ||
          cut_seen[p].size() != 1)
        fail($sformatf(
             "port %0d: %0d maps aborted, %0d after an early sync, %0d cut states read, one each planned",
             p,
             ccd_tb_top.u_checker.aborts[p],
             ccd_tb_top.u_checker.cuts_early[p],
             cut_seen[p].size()
             ));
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
    // PORT_CUT holds until the next overrun
    for (int p = 0; p < PORTS; p++) begin
      rd(ccd_regs_port_cut(p), data);
      if (cut_raw[p].size() > 0 && data != cut_raw[p][$])
        fail($sformatf("PORT_CUT(%0d) reads 0x%08h at the end, not the cut read after the overrun", p, data));
    end
    for (int p = 0; p < PORTS; p++)
      if (model.replays(p) != cut_seen[p].size())
        fail($sformatf("port %0d: the model replayed %0d cut builds, %0d were read", p, model.replays(p),
                       cut_seen[p].size()));
    final_checks();
    min_maps = PORTS * n;
  endtask
