// =============================================================================
// ccd_model_review_tb.sv
// Weight toggle, overflow walk and mass move cases on the model alone
// =============================================================================

module ccd_model_review_tb;

  import ccd_pkg::*;
  import ccd_model_pkg::*;
  import ccd_tb_pkg::ccd_port_cfg;
  import ccd_tb_plan_pkg::ccd_plan;

  localparam int Backlog = ccd_tb_pkg::BACKLOG_WORDS;
  localparam int Members = ccd_plan::TOGGLE_MEMBERS;
  localparam int SpentBudget = MAX_RECORDS - ccd_plan::TOGGLE_FIXED;

  ccd_model    model;
  ccd_port_cfg plan         [PORTS];
  int          count        [PORTS];
  int          errors;

  // Occupancy reports waiting for their round trip, by port and release count
  int          pending      [PORTS] [int] [$];

  // Words of each T-CONT in each map, by frame * TCONTS + T-CONT
  int          words        [PORTS] [int];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  // ===========================================================================
  // Configuration, syncs and reports
  // ===========================================================================

  // Shadow entries that differ from the reset tables or from a plan before
  function automatic void program_port(int p, ccd_port_cfg want, ccd_port_cfg have);
    for (int table_id = int'(TABLE_TCONT); table_id <= int'(TABLE_PORT); table_id++)
    for (int index = 0; index < ccd_tb_pkg::table_size(table_id); index++) begin
      logic    [31:0] data_want[4];
      logic    [31:0] data_have[4];
      result_e        res;
      ccd_tb_pkg::encode_entry(want, table_id, index, data_want);
      ccd_tb_pkg::encode_entry(have, table_id, index, data_have);
      if (data_want == data_have) continue;
      res = model.ind_write(p, table_id, index, data_want);
      if (res != RESULT_OK) fail($sformatf("port %0d table %0d index %0d refused", p, table_id, index));
    end
    if (model.command(p, CMD_COMMIT, count[p]) != RESULT_OK) fail($sformatf("port %0d commit refused", p));
  endfunction

  function automatic logic [63:0] occupancy(int frame, int tcont);
    return {4'(KIND_OCCUPANCY), 16'(frame), 12'(tcont), 8'd0, 24'(Backlog)};
  endfunction

  function automatic void sync_port(int p);
    if (pending[p].exists(count[p])) begin
      foreach (pending[p][count[p]][n]) model.report(p, occupancy(count[p] - 1, pending[p][count[p]][n]), count[p]);
      pending[p].delete(count[p]);
    end
    model.sync(p);
    count[p]++;
    model.copy_done(p);
  endfunction

  // The framer answers each map with the queue of every T-CONT it granted,
  // one to three frames later as set by its ONU
  function automatic void build(int p, output int frame);
    grant_rec_t recs[$];
    bit         seen[TCONTS];
    model.predicted_map(p, recs, frame);
    foreach (recs[n]) begin
      int i, key;
      if (recs[n].kind != GRANT_ALLOC) continue;
      i   = int'(recs[n].tcont);
      key = frame * TCONTS + i;
      if (words[p].exists(key)) words[p][key] += int'(recs[n].size);
      else words[p][key] = int'(recs[n].size);
      if (seen[i]) continue;
      seen[i] = 1'b1;
      pending[p][frame+1+int'(plan[p].tcont[i].onu)%3].push_back(i);
    end
  endfunction

  function automatic void bring_up(logic [PORTS-1:0] ports, bit prime = 1'b1);
    ccd_port_cfg reset_cfg;
    reset_cfg = new();
    model     = new();
    model.reset();
    model.init_done();
    foreach (count[p]) count[p] = 0;
    for (int p = 0; p < PORTS; p++) if (ports[p]) program_port(p, plan[p], reset_cfg);
    for (int n = 0; n < 2; n++) for (int p = 0; p < PORTS; p++) sync_port(p);
    for (int p = 0; p < PORTS; p++)
    if (ports[p] && prime)
      for (int i = 0; i < TCONTS; i++)
      if (plan[p].serves(i) && plan[p].tcont[i].reporting) model.report(p, occupancy(count[p], i), count[p]);
  endfunction

  // ===========================================================================
  // Weight toggle
  // ===========================================================================

  function automatic int longest_wait(int p, int i, int first, int last, output int from);
    int run, longest;
    run     = 0;
    longest = 0;
    from    = first;
    for (int f = first; f <= last; f++) begin
      int key;
      key = f * TCONTS + i;
      run = (words[p].exists(key) && words[p][key] > 0) ? 0 : run + 1;
      if (run > longest) begin
        longest = run;
        from    = f - run + 1;
      end
    end
    return longest;
  endfunction

  function automatic void weight_toggle(int frames);
    int first, last, asides[2], holds[2], budget_min, budget_max;
    for (int p = 0; p < PORTS; p++) plan[p] = ccd_plan::weight_toggle(p);
    bring_up('1);
    for (int n = 0; n < 6; n++) for (int p = 0; p < PORTS; p++) begin
      int frame;
      sync_port(p);
      build(p, frame);
    end

    // A commit before every sync, each flipping both weights of tenant 0
    first = count[0] + 1;
    last  = first + frames - 1;
    foreach (asides[h]) begin
      asides[h] = 0;
      holds[h]  = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      asides[p/(PORTS/2)] -= model.events(p, "aside");
      holds[p/(PORTS/2)] -= model.events(p, "hold");
    end
    budget_min = MAX_RECORDS;
    budget_max = 0;
    for (int step = 0; step < frames; step++)
    for (int p = 0; p < PORTS; p++) begin
      ccd_port_cfg toggled;
      int          frame;
      toggled = plan[p].copy();
      for (int m = 0; m < Members; m++) begin
        toggled.tcont[m].weight_na = 6'((step + 1) % 2);
        toggled.tcont[m].weight_be = toggled.tcont[m].weight_na;
      end
      program_port(p, toggled, plan[p]);
      plan[p] = toggled;
      sync_port(p);
      build(p, frame);
      if (p >= PORTS / 2) begin
        if (model.budget(p) < budget_min) budget_min = model.budget(p);
        if (model.budget(p) > budget_max) budget_max = model.budget(p);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      asides[p/(PORTS/2)] += model.events(p, "aside");
      holds[p/(PORTS/2)] += model.events(p, "hold");
    end

    // Longest wait of each tenant on the open and on the spent ports
    for (int half = 0; half < 2; half++) begin
      int    longest[2];
      string where  [2];
      string budget;
      budget = "open";
      if (half > 0) budget = "spent";
      foreach (longest[t]) begin
        longest[t] = -1;
        for (int p = half * PORTS / 2; p < (half + 1) * PORTS / 2; p++)
        for (int m = t * Members; m < (t + 1) * Members; m++) begin
          int wait_maps, from;
          wait_maps = longest_wait(p, m, first, last, from);
          if (wait_maps > longest[t]) begin
            longest[t] = wait_maps;
            where[t]   = $sformatf("port %0d T-CONT %0d from frame %0d", p, m, from);
          end
        end
      end
      $display(
          "FIGURE model_weight_toggle_%s: toggled tenant longest wait %0d maps at %s, steady tenant %0d maps at %s, maps of frames %0d to %0d, %0d set-asides and %0d holds",
          budget, longest[0], where[0], longest[1], where[1], first, last,
          asides[half], holds[half]);
    end
    if (asides[0] > 0) fail($sformatf("%0d set-asides on the ports with an open budget", asides[0]));
    if (budget_min != SpentBudget || budget_max != SpentBudget)
      fail($sformatf("spent ports built with budgets of %0d to %0d, planned %0d", budget_min, budget_max,
                     SpentBudget));
  endfunction

  // ===========================================================================
  // Overflow walk
  // ===========================================================================

  function automatic void overflow_walk(int frames, int round, int step);
    int steps_total, longest_build, select_most;
    plan[0] = ccd_plan::overflow_walk(round, step);
    for (int p = 1; p < PORTS; p++) plan[p] = new();
    bring_up(8'h01);
    steps_total   = 0;
    longest_build = 0;
    select_most   = 0;
    for (int n = 0; n < frames; n++) begin
      int frame, map, moves, steps, most;
      for (int p = 0; p < PORTS; p++) begin
        sync_port(p);
        build(p, frame);
        if (p == 0) begin
          map = frame;
          model.build_walks(0, moves, steps, most);
        end
      end
      steps_total += steps;
      if (steps > longest_build) longest_build = steps;
      if (most > select_most) select_most = most;
      $display(
          "walk: build of the map of frame %0d walked %0d entries in %0d lists, at most %0d in one select, overflow lists %0d ready and %0d wait at its end, %0d dispatches so far",
          map, steps, moves, most, model.overflow_entries(0, 0, CalReady),
          model.overflow_entries(0, 0, CalWait), model.events(0, "dispatch"));
    end
    $display(
        "FIGURE model_overflow_walk: %0d entries walked in %0d builds, at most %0d in one build and %0d in one select, longest list walked %0d entries, %0d insertions into the overflow lists (round %0d words, rate step %0d words)",
        steps_total, frames, longest_build, select_most, model.events(0, "walk_longest"),
        model.events(0, "overflow"), round, step);
  endfunction

  // ===========================================================================
  // Mass move
  // ===========================================================================

  localparam int MassStep = ccd_plan::MASS_STEPS - 1;
  localparam int MassMoved = ccd_plan::MASS_MEMBERS;
  localparam int MassWalked = 2 * ccd_plan::MASS_MEMBERS;

  // One report set before each of the four builds of the plan and the raise
  // of max_rate committed before the last, with no answer to any map. The
  // first take of the fourth build walks block list 1 into a span list and
  // that span list into a bucket, then moves all 1,020 entries to the ready
  // calendar, and no other select moves any.
  function automatic void overflow_mass(int frames);
    int moved_total;
    plan[0] = ccd_plan::overflow_mass();
    for (int p = 1; p < PORTS; p++) plan[p] = new();
    bring_up(8'h01, 1'b0);
    moved_total = 0;
    for (int n = 0; n < frames; n++) begin
      int frame, map, moved, walked, moves, steps, most;
      if (n == MassStep) begin
        ccd_port_cfg raised;
        raised = plan[0].copy();
        raised.tenant[0].max_rate = 16'hFFFF;
        program_port(0, raised, plan[0]);
        plan[0] = raised;
      end
      for (int i = 0; i < TCONTS; i++) begin
        int occupancy_words;
        occupancy_words = (n < ccd_plan::MASS_STEPS) ? ccd_plan::overflow_mass_report(n, i) : -1;
        if (occupancy_words >= 0)
          model.report(0, {4'(KIND_OCCUPANCY), 16'(count[0]), 12'(i), 8'd0, 24'(occupancy_words)},
                       count[0]);
      end
      for (int p = 0; p < PORTS; p++) begin
        sync_port(p);
        build(p, frame);
        if (p == 0) begin
          map = frame;
          model.build_moves(0, moved, walked);
          model.build_walks(0, moves, steps, most);
        end
      end
      pending[0].delete();
      moved_total += moved;
      $display(
          "FIGURE model_overflow_mass: build of the map of frame %0d, the select that moved most moved %0d entries and walked %0d, the build walked %0d entries in %0d lists, overflow lists %0d ready and %0d wait at its end, %0d dispatches so far",
          map, moved, walked, steps, moves, model.overflow_entries(0, 0, CalReady),
          model.overflow_entries(0, 0, CalWait), model.events(0, "dispatch"));
      if (n == MassStep && (moved != MassMoved || walked != MassWalked))
        fail($sformatf("build %0d: the select that moved most moved %0d and walked %0d, expected %0d and %0d",
                       n, moved, walked, MassMoved, MassWalked));
      if (n < MassStep && (moved != 0 || model.events(0, "dispatch") != 0))
        fail($sformatf("build %0d before the raise moved %0d entries and made %0d dispatches", n,
                       moved, model.events(0, "dispatch")));
    end
    if (frames <= MassStep) fail($sformatf("%0d frames do not reach the mass move", frames));
    if (model.events(0, "move_select") != MassMoved)
      fail($sformatf("most entries moved by one select over the run %0d, expected %0d",
                     model.events(0, "move_select"), MassMoved));
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string name;
    int frames, round, step;
    errors = 0;
    if (!$value$plusargs("case=%s", name)) name = "weight_toggle";
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    if (!$value$plusargs("round=%d", round)) round = FRAME_WORDS;
    if (!$value$plusargs("step=%d", step)) step = ccd_plan::WALK_STEP;
    case (name)
      "weight_toggle": weight_toggle(frames);
      "overflow_walk": overflow_walk(frames, round, step);
      "overflow_mass": overflow_mass(frames);
      default:         fail($sformatf("no case named %s", name));
    endcase
    if (model.errors() != 0) fail($sformatf("%0d model errors", model.errors()));
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
