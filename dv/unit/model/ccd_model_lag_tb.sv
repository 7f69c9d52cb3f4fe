// =============================================================================
// ccd_model_lag_tb.sv
// Surplus lag of the reference model under full load
// =============================================================================

module ccd_model_lag_tb;

  import ccd_pkg::*;
  import ccd_model_pkg::ccd_model;
  import ccd_tb_pkg::ccd_port_cfg;
  import ccd_tb_plan_pkg::ccd_plan;

  localparam int Backlog = ccd_tb_pkg::BACKLOG_WORDS;
  localparam int PhaseStep = 4861;
  localparam int FirstPhase = 100;

  ccd_model model;
  ccd_gps_pkg::ccd_gps gps;
  ccd_port_cfg plan;

  int frames;
  int from_frame;
  int seed;
  int errors;
  bit trace;

  // Occupancy reports waiting for their round trip, by port and release count
  typedef struct {
    int tcont;
    int frame;
  } report_t;

  report_t pending[PORTS][int][$];
  int count[PORTS];

  // Largest W[t] seen, by port and tenant
  int weight_top[PORTS][TENANTS];

  // Figures
  int lag_maps;
  int lag_checks;
  real tenant_lag_max;
  string tenant_lag_where;
  real tcont_lag_max;
  real tcont_lag_limit;
  real tcont_excess_max;
  string tcont_lag_where;
  string tcont_excess_where;
  int first_fail_frame;
  real window_max;
  string window_where;
  int aside_base[PORTS];
  int hold_base[PORTS];
  int clamp_base[PORTS];
  int sit_base[PORTS];

  // The first 20 failures are printed, and after them the first of every
  // other check, named by the text before a colon, so that a known failure
  // can be judged by its printed lines
  bit printed[string];

  function automatic void fail(string text);
    string check;
    check = text;
    for (int n = 0; n < text.len(); n++) begin
      if (text[n] == ":") begin
        check = text.substr(0, n - 1);
        break;
      end
    end
    errors++;
    if (errors <= 20 || !printed.exists(check)) $display("ERROR: %s", text);
    printed[check] = 1'b1;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic void configure(int p);
    ccd_port_cfg reset_cfg;
    reset_cfg = new();
    for (int table_id = int'(TABLE_TCONT); table_id <= int'(TABLE_PORT); table_id++) begin
      for (int index = 0; index < ccd_tb_pkg::table_size(table_id); index++) begin
        logic    [31:0] want[4];
        logic    [31:0] have[4];
        result_e        res;
        ccd_tb_pkg::encode_entry(plan, table_id, index, want);
        ccd_tb_pkg::encode_entry(reset_cfg, table_id, index, have);
        if (want == have) continue;
        res = model.ind_write(p, table_id, index, want);
        if (res != RESULT_OK)
          fail($sformatf("write of table %0d index %0d refused", table_id, index));
      end
    end
    if (model.command(p, CMD_COMMIT, count[p]) != RESULT_OK) fail("commit refused");
  endfunction

  function automatic logic [63:0] occupancy(int frame, int tcont, int words);
    return {4'(KIND_OCCUPANCY), 16'(frame), 12'(tcont), 8'd0, 24'(words)};
  endfunction

  function automatic int rtt_of(int i);
    return 1 + int'(plan.tcont[i].onu) % 3;
  endfunction

  // ===========================================================================
  // Syncs and reports
  // ===========================================================================

  // Reports released by a sync are taken in that frame, so they carry its count
  function automatic void sync_port(int p);
    if (pending[p].exists(count[p])) begin
      foreach (pending[p][count[p]][n])
      model.report(p, occupancy(
                   pending[p][count[p]][n].frame, pending[p][count[p]][n].tcont, Backlog),
                   count[p]);
      pending[p].delete(count[p]);
    end
    model.sync(p);
    count[p]++;
  endfunction

  // The first occupancy of every queue goes out port by port on one stream,
  // one record every one to four cycles, so the later ports' records may be
  // taken after their next sync.
  function automatic void prime();
    int cycle;
    int start;
    start = FirstPhase + (PORTS - 1) * PhaseStep;
    cycle = start;
    for (int p = 0; p < PORTS; p++) begin
      int next_sync;
      next_sync = FirstPhase + p * PhaseStep;
      while (next_sync <= start) next_sync += int'(FRAME_WORDS);
      for (int i = 0; i < TCONTS; i++) begin
        int stamp;
        cycle += 1 + int'($urandom_range(3, 0));
        stamp = count[p] + ((cycle >= next_sync) ? 1 : 0);
        if (stamp == count[p]) model.report(p, occupancy(count[p], i, Backlog), count[p]);
        else pending[p][stamp].push_back('{tcont: i, frame: count[p]});
      end
    end
  endfunction

  // The framer answers each map with the queue of every T-CONT it granted
  function automatic void respond(int p, int frame, grant_rec_t recs[$]);
    bit seen[TCONTS];
    foreach (recs[n]) begin
      int i;
      if (recs[n].kind != GRANT_ALLOC) continue;
      i = int'(recs[n].tcont);
      if (seen[i]) continue;
      seen[i] = 1'b1;
      pending[p][frame+rtt_of(i)].push_back('{tcont: i, frame: frame});
    end
  endfunction

  // ===========================================================================
  // Lag against the two-level fluid reference
  // ===========================================================================

  // The same accounting as the map checker, with the bound of the Test Plan
  function automatic void lag(int p, int frame, grant_rec_t recs[$]);
    int                      granted      [ TCONTS];
    int                      got_words    [TENANTS];
    int                      weight       [TENANTS];
    bit                      backlogged   [TENANTS];
    int                      weight_now   [TENANTS];
    ccd_gps_pkg::gps_tcont_t tcont        [ TCONTS];
    int                      capacity;
    real                     tenant_limit;

    foreach (granted[i]) granted[i] = 0;
    foreach (recs[n]) if (recs[n].kind == GRANT_ALLOC) granted[recs[n].tcont] += int'(recs[n].size);
    foreach (got_words[t]) begin
      got_words[t]  = 0;
      weight[t]     = plan.tenant[t].enable ? int'(plan.tenant[t].weight) + 1 : 0;
      backlogged[t] = 1'b0;
      weight_now[t] = 0;
    end

    // Surplus demand and surplus words of each T-CONT
    for (int i = 0; i < TCONTS; i++) begin
      tcont_cfg_t c;
      int         extra;
      c = plan.tcont[i];
      if (plan.serves(i) && (c.nonassured > 0 || c.besteffort > 0)) backlogged[c.tenant] = 1'b1;
      tcont[i] = '{
          tenant: int'(c.tenant),
          weight_na: int'(c.weight_na) + 1,
          weight_be: int'(c.weight_be) + 1,
          na: 0,
          be: 0,
          got: 0
      };
      if (plan.serves(i)) model.surplus_offer(p, i, tcont[i].na, tcont[i].be);
      if (tcont[i].na > 0) weight_now[c.tenant] += tcont[i].weight_na;
      else if (tcont[i].be > 0) weight_now[c.tenant] += tcont[i].weight_be;
      extra = granted[i] - model.guaranteed_words(p, i);
      if (extra > 0) begin
        got_words[c.tenant] += extra;
        tcont[i].got = extra;
      end
    end
    foreach (weight_now[t]) if (weight_now[t] > weight_top[p][t]) weight_top[p][t] = weight_now[t];

    capacity = 0;
    foreach (got_words[t]) capacity += got_words[t];
    gps.frame(p, capacity, weight, backlogged, got_words);
    gps.frame_tconts(p, tcont);
    lag_maps++;
    if (gps.fill_error() > 0.01)
      fail($sformatf(
           "fluid_fill: port %0d frame %0d T-CONT fluid shares differ from the tenant's by %0.3f",
           p,
           frame,
           gps.fill_error()
           ));

    // Tenant lag
    tenant_limit = ccd_gps_pkg::tenant_lag_bound(int'(plan.port.max_alloc), plan.hmax());
    if (trace && p == 0) begin
      string line;
      line = $sformatf("trace frame %0d surplus %0d tenant lag", frame, capacity);
      foreach (backlogged[t]) line = {line, $sformatf(" %0.1f", gps.lag(p, t))};
      line = {line, " words"};
      foreach (backlogged[t]) line = {line, $sformatf(" %0d", got_words[t])};
      $display("%s", line);
    end
    foreach (backlogged[t]) begin
      if (!backlogged[t]) continue;
      if (gps.lag(p, t) > tenant_lag_max) begin
        tenant_lag_max   = gps.lag(p, t);
        tenant_lag_where = $sformatf("port %0d frame %0d tenant %0d", p, frame, t);
      end
      if (gps.lag(p, t) > tenant_limit)
        fail($sformatf(
             "tenant_lag_bound: port %0d frame %0d tenant %0d lags by %0.1f words, limit %0.0f",
             p,
             frame,
             t,
             gps.lag(
                 p, t
             ),
             tenant_limit
             ));
    end

    // T-CONT lag
    for (int i = 0; i < TCONTS; i++) begin
      int  t;
      int  w;
      int  total;
      real limit;
      real seen;
      real fluid;
      if (gps.tcont_fluid(p, i) == 0.0 && gps.tcont_words(p, i) == 0.0) continue;
      t     = tcont[i].tenant;
      w     = (tcont[i].weight_na > tcont[i].weight_be) ? tcont[i].weight_na : tcont[i].weight_be;
      total = weight_top[p][t];
      if (total > ccd_gps_pkg::WeightLimit)
        fail($sformatf("weight_limit: port %0d tenant %0d W of %0d is outside the bound", p, t, total));
      fluid = gps.tcont_fluid(p, i);
      limit = ccd_gps_pkg::tcont_lag_bound(int'(plan.port.max_alloc), plan.hmax(),
                                           int'(plan.port.grain), w, total, fluid);
      seen = gps.tcont_lag(p, i);
      lag_checks++;
      if (seen > window_max) begin
        window_max   = seen;
        window_where = $sformatf("frame %0d port %0d T-CONT %0d", frame, p, i);
      end
      if (seen > tcont_lag_max) begin
        tcont_lag_max = seen;
        tcont_lag_limit = limit;
        tcont_lag_where =
            $sformatf("port %0d frame %0d tenant %0d T-CONT %0d weight %0d", p, frame, t, i, w);
      end
      if (seen - limit > tcont_excess_max) begin
        tcont_excess_max = seen - limit;
        tcont_excess_where = $sformatf("port %0d frame %0d T-CONT %0d, lag %0.1f, limit %0.1f", p,
                                       frame, i, seen, limit);
      end
      if (seen > limit) begin
        if (first_fail_frame < 0) first_fail_frame = frame;
        fail($sformatf(
             "tcont_lag_bound: port %0d frame %0d tenant %0d T-CONT %0d lags the two-level fluid share by %0.1f words (fluid %0.1f), limit %0.1f",
             p,
             frame,
             t,
             i,
             seen,
             fluid,
             limit
             ));
      end
    end
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int round;
    int grain;
    int assured;
    int light;
    string plan_text;
    int last;
    int asides;
    int holds;
    int clamps;
    int sits;
    int varied;
    int tenant_limit;
    int overhead;
    int dispatch_last[PORTS];
    int short_last[PORTS];
    int short_builds;
    string short_first;
    longint dispatch_sum;
    int dispatch_most;

    errors           = 0;
    dispatch_sum     = 0;
    dispatch_most    = 0;
    foreach (dispatch_last[p]) dispatch_last[p] = 0;
    foreach (short_last[p]) short_last[p] = 0;
    short_builds     = 0;
    lag_maps         = 0;
    lag_checks       = 0;
    tenant_lag_max   = -1.0e30;
    tcont_lag_max    = -1.0e30;
    tcont_lag_limit  = 0.0;
    tcont_excess_max = -1.0e30;
    first_fail_frame = -1;
    window_max       = -1.0e30;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    if (!$value$plusargs("from=%d", from_frame)) from_frame = 13;
    trace = $test$plusargs("trace");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    plan = ccd_plan::full();
    if ($value$plusargs("round=%d", round)) plan.port.max_alloc = 16'(round);
    if ($value$plusargs("grain=%d", grain)) plan.port.grain = 16'(grain);
    if ($test$plusargs("mix"))
      plan = ccd_plan::sweep(int'(plan.port.max_alloc), int'(plan.port.grain), 1'b1);
    if ($value$plusargs("overhead=%d", overhead))
      foreach (plan.profile[j]) plan.profile[j].overhead = 8'(overhead);

    // Assured words on the first T-CONTs of tenants 0 to 7 only, so that the
    // guaranteed allocations leave a small budget and tenants 8 to 15 hold none
    if ($value$plusargs("assured=%d", assured)) begin
      int given;
      given = 0;
      foreach (plan.tcont[i]) begin
        plan.tcont[i].assured = 16'd0;
        if (int'(plan.tcont[i].tenant) < TENANTS / 2 && given < assured) begin
          plan.tcont[i].assured = 16'd64;
          given++;
        end
      end
    end

    // Light T-CONTs beside the assured ones. The first N T-CONTs without
    // assured words move to tenants 8 to 11 in turn, with 16 to 80
    // non-assured words a frame at random weights, and every other T-CONT
    // without assured words is disabled.
    if ($value$plusargs("light=%d", light)) begin
      int given;
      given = 0;
      foreach (plan.tcont[i]) begin
        if (plan.tcont[i].assured != 16'd0) continue;
        if (given < light) begin
          plan.tcont[i].tenant     = 4'(TENANTS / 2 + given % 4);
          plan.tcont[i].nonassured = 16'(16 + 16 * $urandom_range(4, 0));
          plan.tcont[i].weight_na  = 6'($urandom_range(63, 0));
          plan.tcont[i].weight_be  = 6'($urandom_range(63, 0));
          given++;
        end else begin
          plan.tcont[i].enable = 1'b0;
        end
      end
    end
    if ($test$plusargs("mix")) plan_text = {plan_text, " with mixed T-CONTs"};
    if ($test$plusargs("assured=")) plan_text = {plan_text, " with assured words on tenants 0 to 7"};
    if ($test$plusargs("light="))
      plan_text = {plan_text, $sformatf(" and %0d light T-CONTs in tenants 8 to 11", light)};
    $display("plan: full load%s, round %0d words, grain %0d words, HMAX %0d, %0d frames from frame %0d",
             plan_text, plan.port.max_alloc, plan.port.grain, plan.hmax(), frames, from_frame);

    model = new();
    gps   = new(PORTS);
    model.reset();
    model.init_done();
    foreach (count[p]) begin
      count[p] = 0;
      foreach (weight_top[p][t]) weight_top[p][t] = 0;
    end

    // Bring-up: commit, two frames, then the first occupancy of every queue
    for (int p = 0; p < PORTS; p++) configure(p);
    for (int n = 0; n < 2; n++)
    for (int p = 0; p < PORTS; p++) begin
      sync_port(p);
      model.copy_done(p);
    end
    prime();

    // Builds, up to the map of the last frame measured
    last = from_frame + frames - 1;
    while (count[0] + 1 < last) begin
      for (int p = 0; p < PORTS; p++) begin
        grant_rec_t recs  [$];
        int         frame;
        sync_port(p);
        model.predicted_map(p, recs, frame);
        respond(p, frame, recs);
        if (frame == from_frame) begin
          aside_base[p] = model.events(p, "aside");
          hold_base[p]  = model.events(p, "hold");
          clamp_base[p] = model.events(p, "clamp");
          sit_base[p]   = model.events(p, "sit_out");
        end
        if (frame >= from_frame) begin
          int made;
          made = model.events(p, "dispatch") - dispatch_last[p];
          dispatch_sum += longint'(made);
          if (made > dispatch_most) dispatch_most = made;
        end
        dispatch_last[p] = model.events(p, "dispatch");

        // Builds whose reserve fell short, outside the tenant bound's conditions
        if (frame >= from_frame && model.events(p, "budget_short") != short_last[p]) begin
          if (short_builds == 0) short_first = $sformatf("port %0d frame %0d", p, frame);
          short_builds++;
        end
        short_last[p] = model.events(p, "budget_short");
        if (frame >= from_frame) lag(p, frame, recs);

        // Largest T-CONT lag of every 100 frames, to show whether it grows
        if (p == PORTS - 1 && frame >= from_frame && (frame - from_frame + 1) % 100 == 0) begin
          $display("lag: largest T-CONT lag %0.1f words in the maps of frames %0d to %0d, at %s",
                   window_max, frame - 99, frame, window_where);
          window_max = -1.0e30;
        end
      end
    end

    // Figures
    asides = 0;
    holds  = 0;
    clamps = 0;
    sits   = 0;
    varied = 0;
    for (int p = 0; p < PORTS; p++) begin
      asides += model.events(p, "aside") - aside_base[p];
      holds += model.events(p, "hold") - hold_base[p];
      clamps += model.events(p, "clamp") - clamp_base[p];
      sits += model.events(p, "sit_out") - sit_base[p];
      for (int t = 0; t < TENANTS; t++) if (!gps.tenant_steady(p, t)) varied++;
    end
    if (model.errors() != 0) fail($sformatf("%0d model errors", model.errors()));
    tenant_limit = int'(ccd_gps_pkg::tenant_lag_bound(int'(plan.port.max_alloc), plan.hmax()));
    if (lag_maps < PORTS * frames)
      fail($sformatf("%0d maps checked, expected %0d", lag_maps, PORTS * frames));
    $display(
        "FIGURE model_lag_r%0d_g%0d: largest tenant lag %0.1f words at %s (limit %0d), largest T-CONT lag %0.1f words at %s (limit %0.1f), %0d maps, %0d T-CONT checks",
        plan.port.max_alloc, plan.port.grain, tenant_lag_max, tenant_lag_where, tenant_limit, tcont_lag_max,
        tcont_lag_where, tcont_lag_limit, lag_maps, lag_checks);
    $display("FIGURE model_lag_r%0d_g%0d_margin: least margin %0.1f words at %s",
             plan.port.max_alloc, plan.port.grain, -tcont_excess_max, tcont_excess_where);
    $display(
        "FIGURE model_lag_r%0d_g%0d_conditions: %0d set-asides, %0d holds with T-CONTs kept, %0d sit-outs of backlogged tenants, %0d window clamps, %0d tenants with varied T-CONT weights or demand",
        plan.port.max_alloc, plan.port.grain, asides, holds, sits, clamps, varied);
    $display("FIGURE model_lag_r%0d_g%0d_budget_short: %0d builds with BUDGET_SHORT of %0d%s",
             plan.port.max_alloc, plan.port.grain, short_builds, lag_maps,
             (short_builds > 0) ? {", the first at ", short_first} : "");
    $display("FIGURE model_lag_r%0d_g%0d_dispatches: %0.1f surplus dispatches a build on average, %0d at most",
             plan.port.max_alloc, plan.port.grain, real'(dispatch_sum) / real'(lag_maps), dispatch_most);
    if (errors != 0 && short_builds > 0)
      $display("outside the tenant bound's conditions: %0d builds set BUDGET_SHORT, the first at %s",
               short_builds, short_first);
    if (errors != 0 && int'(plan.port.max_alloc) + plan.hmax() < 94)
      $display("outside the tenant bound's conditions: max_alloc + HMAX is %0d, below 94",
               int'(plan.port.max_alloc) + plan.hmax());
    if (first_fail_frame >= 0)
      $display("first T-CONT over the bound in frame %0d", first_fail_frame);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
