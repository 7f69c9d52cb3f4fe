// ============================================================================
// ccd_map_checker.sv  Port-map checker against the model and the rules
// ============================================================================

module ccd_map_checker
  import ccd_pkg::*;
  import ccd_tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] frame_sync,

    input logic        m_axis_grant_tvalid,
    input logic        m_axis_grant_tready,
    input logic [63:0] m_axis_grant_tdata,
    input logic [ 2:0] m_axis_grant_tid,
    input logic [15:0] m_axis_grant_tuser,
    input logic        m_axis_grant_tlast
);

  // ==========================================================================
  // Counters and figures
  // ==========================================================================

  int     maps_checked;
  int     maps_compared;
  int     maps_mismatched;
  int     records_checked;
  int     records_mismatched;
  int     aborts                [PORTS];
  int     maps_done             [PORTS];
  int     bound_checked;
  int     polls_seen;
  int     model_checks_skipped;
  int     placements_checked;
  int     hints_checked;
  longint last_build_cycles     [PORTS];
  longint first_record_cycles   [PORTS];
  longint max_build_cycles      [PORTS];
  real    utilization_min;
  int     measured_maps;
  longint tenant_surplus        [PORTS] [TENANTS];
  bit     granted_ever          [PORTS] [ TCONTS];
  int     maps_late             [PORTS];
  int     maps_unpredicted;

  // A build cut by the next sync with the stream never stalled may have been
  // cut in its surplus phase, after which the specification leaves the
  // scheduler state open. Later maps of the port are then checked by the
  // rules only.
  bit     model_open            [PORTS];

  // With cut_replay on, a test reads the cut state of every overrun and has
  // the model replay the cut build. Until then the next map of the port is
  // held and compared once the replay is in.
  bit     cut_replay;
  bit     cut_wait              [PORTS];
  bit     cut_held              [PORTS];
  int     cut_frame             [PORTS];
  int     cut_records           [PORTS];
  int     cuts_early            [PORTS];
  int     cuts_replayed         [PORTS];
  int     maps_held;
  int     bound_tight;
  int     fixed_checked;
  int     predicted_records_min;
  int     assured_checked;
  int     disabled_checked;
  int     splits_seen;
  int     end_gap_min;

  // Largest surplus lags against the two-level fluid reference
  int     lag_maps;
  int     lag_tconts_checked;
  real    tenant_lag_max;
  real    tenant_lag_limit;
  real    tcont_lag_max;
  real    tcont_lag_limit;
  string  tcont_lag_where;
  int     lag_varied_tenants;
  real    lag_unplaced;
  bit     lag_started           [PORTS];
  int     lag_aside_base        [PORTS];
  int     lag_asides;
  int     lag_clamp_base        [PORTS];
  int     lag_clamps;
  int     lag_weight_top        [PORTS] [TENANTS];

  // Words of every grant record queued since reset, by the tenant of the map,
  // and of each map, by frame * TENANTS + tenant
  longint tenant_granted        [PORTS] [TENANTS];
  int     map_tenant_words      [PORTS] [int];
  int     last_done_frame       [PORTS];

  // Words of one T-CONT in every map, by frame
  int     marker_tcont;
  int     marker_log            [PORTS] [int];

  // Words of a few watched T-CONTs in every map of one port
  typedef struct {
    int frame;
    int words[4];
  } watch_t;

  int     watch_port;
  int     watch_tcont[4];
  watch_t watch_log  [$];

  // Quiet-window records as sent
  typedef struct {
    int port;
    int frame;
    int start;
    int size;
    int alloc_id;
  } quiet_t;

  quiet_t                  quiet_log       [    $];

  // ==========================================================================
  // Map state per port
  // ==========================================================================

  ccd_expect               expq            [PORTS] [     $];
  logic        [PORTS-1:0] sync_pending;
  longint                  sync_cycle      [PORTS];
  longint                  not_ready_cycle;

  bit                      open            [PORTS];
  int                      cur_frame       [PORTS];
  ccd_port_cfg             cur_cfg         [PORTS];
  grant_rec_t              got             [PORTS] [     $];
  int                      prev_end        [PORTS];
  int                      prev_start      [PORTS];
  grant_kind_e             prev_kind       [PORTS];
  int                      prev_onu        [PORTS];
  bit                      aborted         [PORTS];
  bit                      map_bad         [PORTS];
  int                      burst_overhead  [PORTS];
  int                      quiet_words     [PORTS];
  int                      grant_words     [PORTS];
  int                      grant_sum       [PORTS] [TCONTS];
  int                      touched         [PORTS] [     $];

  initial begin
    maps_checked          = 0;
    maps_compared         = 0;
    maps_mismatched       = 0;
    records_checked       = 0;
    records_mismatched    = 0;
    bound_checked         = 0;
    polls_seen            = 0;
    model_checks_skipped  = 0;
    placements_checked    = 0;
    hints_checked         = 0;
    utilization_min       = 100.0;
    measured_maps         = 0;
    assured_checked       = 0;
    maps_unpredicted      = 0;
    bound_tight           = 0;
    fixed_checked         = 0;
    predicted_records_min = MAX_RECORDS + 1;
    disabled_checked      = 0;
    splits_seen           = 0;
    end_gap_min           = FRAME_WORDS;
    lag_maps              = 0;
    lag_tconts_checked    = 0;
    tenant_lag_max        = -1.0e30;
    tenant_lag_limit      = 0.0;
    tcont_lag_max         = -1.0e30;
    tcont_lag_limit       = 0.0;
    tcont_lag_where       = "";
    lag_varied_tenants    = 0;
    lag_unplaced          = 0.0;
    lag_asides            = 0;
    lag_clamps            = 0;
    marker_tcont          = -1;
    cut_replay            = 1'b0;
    maps_held             = 0;
    not_ready_cycle       = -1;
    sync_pending          = '0;
    watch_port            = -1;
    foreach (watch_tcont[n]) watch_tcont[n] = 0;
    foreach (aborts[p]) begin
      aborts[p]            = 0;
      maps_done[p]         = 0;
      last_build_cycles[p] = -1;
      first_record_cycles[p] = -1;
      max_build_cycles[p]  = -1;
      maps_late[p]         = 0;
      model_open[p]        = 1'b0;
      cut_wait[p]          = 1'b0;
      cut_held[p]          = 1'b0;
      cut_frame[p]         = -1;
      cut_records[p]       = 0;
      cuts_early[p]        = 0;
      cuts_replayed[p]     = 0;
      last_done_frame[p]   = -1;
      open[p]              = 1'b0;
      lag_started[p]       = 1'b0;
      lag_aside_base[p]    = 0;
      lag_clamp_base[p]    = 0;
      foreach (lag_weight_top[p][t]) lag_weight_top[p][t] = 0;
    end
    foreach (tenant_granted[p, t]) tenant_granted[p][t] = 0;
    foreach (tenant_surplus[p, t]) tenant_surplus[p][t] = 0;
    foreach (granted_ever[p, i]) granted_ever[p][i] = 1'b0;
    foreach (grant_sum[p, i]) grant_sum[p][i] = 0;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  always @(negedge rst_n) begin
    sync_pending = '0;
    for (int p = 0; p < PORTS; p++) begin
      expq[p].delete();
      got[p].delete();
      open[p] = 1'b0;
      foreach (touched[p][n]) grant_sum[p][touched[p][n]] = 0;
      touched[p].delete();
      hint_regions[p].delete();
      foreach (tenant_granted[p][t]) tenant_granted[p][t] = 0;
      map_tenant_words[p].delete();
      last_done_frame[p] = -1;
      model_open[p] = 1'b0;
      cut_wait[p] = 1'b0;
      cut_held[p] = 1'b0;
    end
  end

  // ==========================================================================
  // Syncs go to the model half a cycle after the transfers of their cycle
  // ==========================================================================

  always @(posedge clk) begin
    if (!m_axis_grant_tready) not_ready_cycle = cycle_now;
    if (rst_n && frame_sync != '0) begin
      for (int p = 0; p < PORTS; p++) begin
        if (frame_sync[p]) begin
          sync_pending[p] = 1'b1;
          sync_cycle[p]   = cycle_now;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && sync_pending != '0) begin
      for (int p = 0; p < PORTS; p++) if (sync_pending[p]) model_sync(p);
      sync_pending = '0;
    end
  end

  function automatic void model_sync(int p);
    int        builds_before;
    ccd_expect e;
    builds_before = model.build_count(p);
    if (cut_wait[p])
      fail($sformatf("map checker: port %0d synced again before its cut build was replayed", p));
    model.sync(p);
    if (model.build_count(p) == builds_before) return;
    e = new();
    model.predicted_map(p, e.recs, e.frame);
    e.sync_cycle = sync_cycle[p];
    if (e.frame < 0) fail($sformatf("map checker: model gave no map for port %0d", p));
    expq[p].push_back(e);
    if (expq[p].size() > 3) begin
      fail($sformatf("map checker: port %0d map of frame %0d never arrived", p, expq[p][0].frame));
      void'(expq[p].pop_front());
    end
  endfunction

  // ==========================================================================
  // Records at transfer
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && m_axis_grant_tvalid && m_axis_grant_tready)
      take(int'(m_axis_grant_tid), grant_rec_t'(m_axis_grant_tdata), int'(m_axis_grant_tuser),
           m_axis_grant_tlast);
  end

  // Words of one tenant in the map of a frame, as transferred so far
  function automatic int map_words(int p, int frame, int t);
    int key;
    key = frame * TENANTS + t;
    return map_tenant_words[p].exists(key) ? map_tenant_words[p][key] : 0;
  endfunction

  function automatic void start_map(int p, int frame);
    open[p] = 1'b1;
    begin
      int old[$];
      foreach (map_tenant_words[p][key]) begin
        int age;
        age = frame_diff(frame, key / TENANTS);
        if (age > 8 || age < 0) old.push_back(key);
      end
      foreach (old[n]) map_tenant_words[p].delete(old[n]);
    end
    cur_frame[p] = frame;
    cur_cfg[p]   = mirror.at_frame(p, frame);
    got[p].delete();
    prev_end[p]       = 0;
    prev_start[p]     = -1;
    prev_kind[p]      = GRANT_EMPTY;
    prev_onu[p]       = -1;
    aborted[p]        = 1'b0;
    map_bad[p]        = 1'b0;
    burst_overhead[p] = 0;
    quiet_words[p]    = 0;
    grant_words[p]    = 0;
    if (expq[p].size() == 0)
      fail($sformatf("map checker: port %0d sent a map of frame %0d with no build", p, frame));
    else if (expq[p][0].frame != frame)
      fail($sformatf(
           "map checker: port %0d sent a map of frame %0d, build was for frame %0d",
           p,
           frame,
           expq[p][0].frame
           ));
  endfunction

  function automatic void take(int p, grant_rec_t rec, int frame, bit last);
    ccd_expect e;
    int        idx;
    if (!open[p] && last_done_frame[p] >= 0 && frame_diff(frame, last_done_frame[p]) <= 0)
      fail($sformatf(
           "map checker: port %0d %s record for frame %0d after its map was closed by TLAST",
           p,
           rec.kind.name(),
           frame
           ));
    if (!open[p]) start_map(p, frame);
    else if (frame != cur_frame[p])
      fail($sformatf(
           "map checker: port %0d frame %0d changed to %0d inside a map", p, cur_frame[p], frame));
    records_checked++;
    e   = (expq[p].size() > 0) ? expq[p][0] : null;
    idx = got[p].size();
    if (int'(rec.port) != p)
      fail($sformatf("map checker: record port field %0d on TID %0d", rec.port, p));

    // Against the model
    if (e != null && rec.kind == GRANT_ABORT && expq[p].size() < 2)
      fail($sformatf("map checker: port %0d frame %0d abort record with no later sync", p, frame));
    if (cut_wait[p] && idx == 0) cut_held[p] = 1'b1;
    if (e != null && idx == 0) first_record_cycles[p] = cycle_now - e.sync_cycle;
    if (e != null && !model_open[p] && !cut_held[p]) begin
      if (rec.kind == GRANT_ABORT) begin
        if (idx >= e.recs.size())
          fail($sformatf("map checker: port %0d frame %0d abort after the whole map", p, frame));
      end else if (idx >= e.recs.size()) begin
        mismatch(p, $sformatf("record %0d %h beyond the %0d predicted", idx, rec, e.recs.size()));
      end else if (rec !== e.recs[idx]) begin
        mismatch(p, $sformatf("record %0d is %h, model %h", idx, rec, e.recs[idx]));
      end
    end

    rules(p, rec, idx, last);
    got[p].push_back(rec);
    if (last) finish(p);
  endfunction

  function automatic void mismatch(int p, string text);
    records_mismatched++;
    map_bad[p] = 1'b1;
    fail($sformatf("map checker: port %0d frame %0d %s", p, cur_frame[p], text));
  endfunction

  // Rules every map keeps, whatever the model says
  function automatic void rules(int p, grant_rec_t rec, int idx, bit last);
    ccd_port_cfg cfg;
    int start, size, i, h;
    string where;
    cfg   = cur_cfg[p];
    start = int'(rec.start);
    size  = int'(rec.size);
    where = $sformatf("port %0d frame %0d record %0d", p, cur_frame[p], idx);
    if (idx == MAX_RECORDS)
      fail($sformatf("map checker: %s more than %0d records", where, MAX_RECORDS));
    case (rec.kind)
      GRANT_ALLOC: begin
        i = int'(rec.tcont);
        if (size < MIN_GRANT) fail($sformatf("map checker: %s grant of %0d words", where, size));
        if (start + size > FRAME_WORDS)
          fail($sformatf("map checker: %s ends at word %0d", where, start + size - 1));
        if (start <= prev_start[p])
          fail($sformatf("map checker: %s start %0d not ascending", where, start));
        if (!cfg.serves(i))
          fail($sformatf(
               "map checker: %s grant to T-CONT %0d, disabled or with a disabled tenant", where, i
               ));
        if (rec.alloc_id != cfg.tcont[i].alloc_id || int'(rec.profile) != cfg.profile_of(i))
          fail($sformatf(
               "map checker: %s T-CONT %0d Alloc-ID %0d profile %0d, configured %0d %0d",
               where,
               i,
               rec.alloc_id,
               rec.profile,
               cfg.tcont[i].alloc_id,
               cfg.profile_of(
                   i
               )
               ));
        if (rec.first) begin
          h = cfg.profile[rec.profile].overhead;
          if (start - h < prev_end[p])
            fail($sformatf(
                 "map checker: %s burst at %0d with overhead %0d overlaps word %0d",
                 where,
                 start,
                 h,
                 prev_end[p] - 1
                 ));
          burst_overhead[p] += h;
        end else if (!(prev_kind[p] == GRANT_ALLOC && start == prev_end[p] &&
                       int'(cfg.tcont[i].onu) == prev_onu[p])) begin
          fail($sformatf("map checker: %s allocation at %0d does not continue a burst", where, start
               ));
        end
        prev_end[p] = start + size;
        prev_onu[p] = cfg.tcont[i].onu;
        grant_words[p] += size;
        tenant_granted[p][cfg.tcont[i].tenant] += size;
        begin
          int key;
          key = cur_frame[p] * TENANTS + int'(cfg.tcont[i].tenant);
          if (map_tenant_words[p].exists(key)) map_tenant_words[p][key] += size;
          else map_tenant_words[p][key] = size;
        end
        if (grant_sum[p][i] == 0) touched[p].push_back(i);
        grant_sum[p][i] += size;
        granted_ever[p][i] = 1'b1;
        prev_start[p] = start;
      end
      GRANT_QUIET: begin
        if (start < prev_end[p]) fail($sformatf("map checker: %s quiet window overlaps", where));
        if (start + size > FRAME_WORDS)
          fail($sformatf("map checker: %s quiet window past the frame", where));
        if (start <= prev_start[p]) fail($sformatf("map checker: %s start not ascending", where));
        if (rec.tcont != 0 || rec.profile != 0 || rec.first)
          fail($sformatf("map checker: %s quiet window with grant fields set", where));
        prev_end[p]   = start + size;
        prev_start[p] = start;
        quiet_words[p] += size;
        quiet_log.push_back('{p, cur_frame[p], start, size, int'(rec.alloc_id)});
      end
      GRANT_EMPTY: begin
        if (idx != 0 || !last) fail($sformatf("map checker: %s empty-map record not alone", where));
        if ((rec & ~{2'b11, 3'b111, 59'd0}) != 0)
          fail($sformatf("map checker: %s empty-map record with fields", where));
      end
      default: begin
        aborted[p] = 1'b1;
        if (!last) fail($sformatf("map checker: %s abort record without TLAST", where));
        if ((rec & ~{2'b11, 3'b111, 59'd0}) != 0)
          fail($sformatf("map checker: %s abort record with fields", where));
      end
    endcase
    prev_kind[p] = rec.kind;
  endfunction

  // ==========================================================================
  // End of a map
  // ==========================================================================

  function automatic void finish(int p);
    ccd_expect  e;
    longint     cycles;
    bit         later_build;
    grant_rec_t recs        [$];
    int         frame;
    e = (expq[p].size() > 0) ? expq[p][0] : null;
    maps_checked++;
    maps_done[p]++;
    last_done_frame[p] = cur_frame[p];
    later_build = expq[p].size() > 1;

    if (cut_held[p]) begin
      fail($sformatf("map checker: port %0d map of frame %0d ended before its cut build was replayed",
                     p, cur_frame[p]));
      cut_held[p] = 1'b0;
    end else if (e != null) begin
      if (model_open[p]) maps_unpredicted++;
      else begin
        if (!aborted[p] && got[p].size() != e.recs.size())
          mismatch(p, $sformatf("has %0d records, model %0d", got[p].size(), e.recs.size()));
        maps_compared++;
        if (map_bad[p]) maps_mismatched++;
      end
    end
    if (e != null) begin
      bit early;
      cycles = cycle_now - e.sync_cycle;
      early = aborted[p] && later_build && expq[p][1].sync_cycle - e.sync_cycle < DEADLINE;
      if (early) cuts_early[p]++;
      if (aborted[p] && cut_replay) begin
        cut_wait[p]    = 1'b1;
        cut_frame[p]   = cur_frame[p];
        cut_records[p] = got[p].size() - 1;
      end else if (aborted[p] && not_ready_cycle < e.sync_cycle) model_open[p] = 1'b1;
      if (not_ready_cycle < e.sync_cycle && !early && (aborted[p] || cycles > DEADLINE))
        maps_late[p]++;
      if (not_ready_cycle < e.sync_cycle && !early && (aborted[p] || cycles > DEADLINE))
        fail($sformatf(
             "map checker: port %0d frame %0d %s %0d cycles after its sync, stream never stalled",
             p,
             cur_frame[p],
             aborted[p] ? "aborted" : "ended",
             cycles
             ));
      if (!aborted[p]) begin
        last_build_cycles[p] = cycles;
        if (cycles > max_build_cycles[p]) max_build_cycles[p] = cycles;
      end
    end
    if (aborted[p]) aborts[p]++;

    // Records the model predicts, whether or not the map was cut
    if (e != null && measure_on && in_window(cur_frame[p]) && e.recs.size() < predicted_records_min)
      predicted_records_min = e.recs.size();

    if (!aborted[p]) begin
      packing_events(p);
      disabled_count(p);
      if (marker_tcont >= 0) marker_log[p][cur_frame[p]] = grant_sum[p][marker_tcont];
      if (check_guaranteed) guaranteed(p);
      if (check_placements) placements(p);
      if (check_hints) hints(p);
      if (check_bound || check_lag) begin
        if (later_build) model_checks_skipped++;
        else begin
          if (check_bound) bound(p);
          if (check_lag) lag(p);
        end
      end
      if (measure_on && in_window(cur_frame[p])) measure(p);
    end

    if (p == watch_port) begin
      watch_t w;
      w.frame = cur_frame[p];
      foreach (watch_tcont[n]) w.words[n] = grant_sum[p][watch_tcont[n]];
      watch_log.push_back(w);
    end

    // Model learns the map as sent, and a cut map reruns the build that read it
    model.sent_map(p, cur_frame[p], got[p]);
    if (e != null) void'(expq[p].pop_front());
    if (aborted[p] && expq[p].size() > 0) begin
      model.predicted_map(p, recs, frame);
      foreach (expq[p][n]) if (expq[p][n].frame == frame) expq[p][n].recs = recs;
    end

    foreach (touched[p][n]) grant_sum[p][touched[p][n]] = 0;
    touched[p].delete();
    open[p] = 1'b0;
  endfunction

  function automatic bit in_window(int frame);
    return frame_le(measure_from, frame) && frame_diff(frame, measure_to) < 0;
  endfunction

  function automatic bit is_placed(ccd_port_cfg cfg, int i);
    return cfg.placement_of(i) >= 0;
  endfunction

  // Fixed words every frame, and assured words once demand is known to exceed them
  function automatic void guaranteed(int p);
    ccd_port_cfg cfg;
    int k, r;
    bit placed[TCONTS];
    cfg = cur_cfg[p];
    k   = cur_frame[p] - 1;
    foreach (placed[i]) placed[i] = 1'b0;
    foreach (cfg.placement[n]) if (cfg.placement[n].enable) placed[cfg.placement[n].tcont] = 1'b1;
    for (int i = 0; i < TCONTS; i++) begin
      tcont_cfg_t t;
      int         need;
      bit         exact;
      t = cfg.tcont[i];
      if (!t.enable || (t.fixed == 0 && t.assured < MIN_GRANT)) continue;
      if (!cfg.tenant[t.tenant].enable || placed[i]) continue;
      need = t.fixed;
      if (t.assured >= MIN_GRANT && t.reporting && population.mode[p][i] == QUEUE_BACKLOG &&
          population.report_in_use(
              p, i, k, r
          ) && frame_diff(
              r, k - HISTORY
          ) >= 0 && frame_diff(
              r, mirror.changed_frame[p][i]
          ) >= 0) begin
        need += t.assured;
        assured_checked++;
      end
      exact = t.assured == 0 && t.nonassured == 0 && t.besteffort == 0;
      if (exact ? grant_sum[p][i] != need : grant_sum[p][i] < need)
        fail($sformatf(
             "map checker: port %0d frame %0d T-CONT %0d got %0d words, %s %0d",
             p,
             cur_frame[p],
             i,
             grant_sum[p][i],
             exact ? "fixed" : "fixed and assured at least",
             need
             ));
    end
  endfunction

  // Enabled T-CONTs of disabled tenants, each a map in which rules() saw no grant to them
  function automatic void disabled_count(int p);
    ccd_port_cfg cfg;
    cfg = cur_cfg[p];
    foreach (cfg.tcont[i])
    if (cfg.tcont[i].enable && !cfg.tenant[cfg.tcont[i].tenant].enable) disabled_checked++;
  endfunction

  // Allocations split around a region, and the room left before a region
  // that ends on the last word of the frame
  function automatic void packing_events(int p);
    int pieces[int];
    int burst_end;
    burst_end = 0;
    foreach (got[p][n]) begin
      grant_rec_t r;
      r = got[p][n];
      if (r.kind != GRANT_ALLOC) continue;
      if (pieces.exists(int'(r.tcont))) begin
        if (pieces[int'(r.tcont)] == 1) splits_seen++;
        pieces[int'(r.tcont)]++;
      end else pieces[int'(r.tcont)] = 1;
      if (int'(r.start) + int'(r.size) == FRAME_WORDS && cur_cfg[p].placement_of(
              r.tcont
          ) >= 0) begin
        int gap;
        gap = int'(r.start) - cur_cfg[p].overhead_of(r.tcont) - burst_end;
        if (gap < end_gap_min) end_gap_min = gap;
      end
      burst_end = int'(r.start) + int'(r.size);
    end
  endfunction

  function automatic int find_record(int p, int start, int tcont);
    foreach (got[p][n])
    if (got[p][n].kind == GRANT_ALLOC && int'(got[p][n].start) == start &&
          int'(got[p][n].tcont) == tcont)
      return n;
    return -1;
  endfunction

  // Fixed placements on their start words, cooperative ones only with a hint
  function automatic void placements(int p);
    ccd_port_cfg cfg;
    cfg = cur_cfg[p];
    foreach (cfg.placement[n]) begin
      placement_cfg_t pl;
      int             found;
      bit             hinted;
      pl = cfg.placement[n];
      if (!pl.enable || !cfg.due(n, cur_frame[p]) || !cfg.serves(pl.tcont)) continue;
      found = find_record(p, pl.start, pl.tcont);
      placements_checked++;
      if (!pl.cooperative) begin
        fixed_checked++;
        if (found < 0 || got[p][found].size != pl.words || !got[p][found].first)
          fail($sformatf(
               "map checker: port %0d frame %0d fixed placement %0d not at word %0d with %0d words",
               p,
               cur_frame[p],
               n,
               pl.start,
               pl.words
               ));
      end else begin
        hinted = 1'b0;
        foreach (hint_regions[p][m])
        if (hint_regions[p][m].frame == cur_frame[p] && hint_regions[p][m].placement == n)
          hinted = 1'b1;
        if (!hinted && found >= 0)
          fail($sformatf(
               "map checker: port %0d frame %0d cooperative placement %0d served with no timely hint",
               p,
               cur_frame[p],
               n
               ));
      end
    end
  endfunction

  // Every timely hint granted in full at its placement
  function automatic void hints(int p);
    ccd_port_cfg  cfg;
    hint_region_t keep[$];
    cfg = cur_cfg[p];
    foreach (hint_regions[p][m]) begin
      hint_region_t r;
      int           found;
      r = hint_regions[p][m];
      if (r.frame == cur_frame[p]) begin
        hints_checked++;
        if (cfg.serves(r.tcont)) begin
          found = find_record(p, r.start, r.tcont);
          if (found < 0 || int'(got[p][found].size) != r.words || !got[p][found].first)
            fail($sformatf(
                 "map checker: port %0d frame %0d timely hint of %0d words for T-CONT %0d not granted at word %0d",
                 p,
                 cur_frame[p],
                 r.words,
                 r.tcont,
                 r.start
                 ));
        end
      end else if (!frame_le(r.frame, cur_frame[p])) keep.push_back(r);
    end
    hint_regions[p] = keep;
  endfunction

  // Occupancy bound: no T-CONT above the model's demand bound, polls aside
  function automatic void bound(int p);
    foreach (touched[p][n]) begin
      int i, limit;
      i = touched[p][n];
      if (is_placed(cur_cfg[p], i)) continue;
      limit = model.demand_bound(p, i);
      bound_checked++;
      if (grant_sum[p][i] == MIN_GRANT && limit < MIN_GRANT) begin
        polls_seen++;
        continue;
      end
      if (grant_sum[p][i] == limit) bound_tight++;
      if (grant_sum[p][i] > limit)
        fail($sformatf(
             "map checker: port %0d frame %0d T-CONT %0d granted %0d words, demand bound %0d",
             p,
             cur_frame[p],
             i,
             grant_sum[p][i],
             limit
             ));
    end
  endfunction

  // Tenant and T-CONT surplus against the two-level fluid reference
  function automatic void lag(int p);
    ccd_port_cfg             cfg;
    int                      got_words [TENANTS];
    int                      weight    [TENANTS];
    bit                      backlogged[TENANTS];
    ccd_gps_pkg::gps_tcont_t tcont     [ TCONTS];
    int                      capacity;
    int                      asides;
    int                      clamps;
    int                      weight_now[TENANTS];
    real                     limit;
    int                      hmax;
    int                      grain;
    cfg   = cur_cfg[p];
    hmax  = cfg.hmax();
    grain = int'(cfg.port.grain);
    foreach (weight_now[t]) weight_now[t] = 0;
    foreach (got_words[t]) begin
      got_words[t]  = 0;
      weight[t]     = cfg.tenant[t].enable ? int'(cfg.tenant[t].weight) + 1 : 0;
      backlogged[t] = 1'b0;
    end
    for (int i = 0; i < TCONTS; i++) begin
      tcont_cfg_t tc;
      tc = cfg.tcont[i];
      if (cfg.serves(
              i
          ) && population.mode[p][i] == QUEUE_BACKLOG && (tc.nonassured > 0 || tc.besteffort > 0))
        backlogged[tc.tenant] = 1'b1;
      tcont[i] = '{
          tenant: int'(tc.tenant),
          weight_na: int'(tc.weight_na) + 1,
          weight_be: int'(tc.weight_be) + 1,
          na: 0,
          be: 0,
          got: 0
      };
      if (cfg.serves(i) && !is_placed(cfg, i)) model.surplus_offer(p, i, tcont[i].na, tcont[i].be);
      if (tcont[i].na > 0) weight_now[tc.tenant] += tcont[i].weight_na;
      else if (tcont[i].be > 0) weight_now[tc.tenant] += tcont[i].weight_be;
    end
    foreach (weight_now[t])
    if (weight_now[t] > lag_weight_top[p][t]) lag_weight_top[p][t] = weight_now[t];
    foreach (touched[p][n]) begin
      int i, extra;
      i = touched[p][n];
      if (is_placed(cfg, i)) continue;
      extra = grant_sum[p][i] - model.guaranteed_words(p, i);
      if (extra > 0) begin
        got_words[cfg.tcont[i].tenant] += extra;
        tcont[i].got = extra;
      end
    end
    capacity = 0;
    foreach (got_words[t]) capacity += got_words[t];
    gps.frame(p, capacity, weight, backlogged, got_words);
    gps.frame_tconts(p, tcont);
    lag_maps++;
    if (gps.fill_error() > 0.01)
      fail($sformatf(
           "map checker: port %0d frame %0d T-CONT fluid shares differ from their tenant's by %0.3f words",
           p,
           cur_frame[p],
           gps.fill_error()
           ));

    // Set-asides and window clamps since the reference started, which the
    // bound leaves out
    asides = model.events(p, "aside");
    clamps = model.events(p, "clamp");
    if (!lag_started[p]) begin
      lag_aside_base[p] = asides;
      lag_clamp_base[p] = clamps;
    end
    lag_started[p] = 1'b1;

    limit = ccd_gps_pkg::tenant_lag_bound(int'(cfg.port.max_alloc), hmax);
    foreach (backlogged[t]) begin
      if (!backlogged[t]) continue;
      if (gps.lag(p, t) > tenant_lag_max) begin
        tenant_lag_max   = gps.lag(p, t);
        tenant_lag_limit = limit;
      end
      if (gps.lag(p, t) > limit)
        fail($sformatf(
             "map checker: port %0d frame %0d tenant %0d lags the fluid share by %0.1f words, limit %0.0f",
             p,
             cur_frame[p],
             t,
             gps.lag(
                 p, t
             ),
             limit
             ));
    end

    // T-CONT lag
    for (int i = 0; i < TCONTS; i++) begin
      real tcont_limit, seen, fluid;
      int t, w, total;
      if (gps.tcont_fluid(p, i) == 0.0 && gps.tcont_words(p, i) == 0.0) continue;
      t     = tcont[i].tenant;
      w     = (tcont[i].weight_na > tcont[i].weight_be) ? tcont[i].weight_na : tcont[i].weight_be;
      total = lag_weight_top[p][t];
      if (total > ccd_gps_pkg::WeightLimit)
        fail($sformatf(
             "map checker: port %0d frame %0d tenant %0d has a total weight of %0d, above the %0d of the T-CONT bound",
             p,
             cur_frame[p],
             t,
             total,
             ccd_gps_pkg::WeightLimit
             ));
      fluid = gps.tcont_fluid(p, i);
      tcont_limit =
          ccd_gps_pkg::tcont_lag_bound(int'(cfg.port.max_alloc), hmax, grain, w, total, fluid);
      seen = gps.tcont_lag(p, i);
      lag_tconts_checked++;
      if (seen > tcont_lag_max) begin
        tcont_lag_max = seen;
        tcont_lag_limit = tcont_limit;
        tcont_lag_where =
            $sformatf("port %0d frame %0d tenant %0d T-CONT %0d", p, cur_frame[p], t, i);
      end
      if (seen > tcont_limit)
        fail($sformatf(
             "map checker: port %0d frame %0d tenant %0d T-CONT %0d lags the two-level fluid share by %0.1f words (fluid %0.1f, granted %0.0f), limit %0.1f, weights %s, %0d set-asides and %0d window clamps since the reference started",
             p,
             cur_frame[p],
             t,
             i,
             seen,
             gps.tcont_fluid(
                 p, i
             ),
             gps.tcont_words(
                 p, i
             ),
             tcont_limit,
             gps.tenant_steady(
                 p, t
             ) ? "steady" : "varied",
             asides - lag_aside_base[p],
             clamps - lag_clamp_base[p]
             ));
    end

    // Conditions of the T-CONT bound, for the figures
    lag_varied_tenants = 0;
    lag_unplaced       = 0.0;
    lag_asides         = 0;
    lag_clamps         = 0;
    for (int q = 0; q < PORTS; q++) begin
      if (!lag_started[q]) continue;
      lag_asides += model.events(q, "aside") - lag_aside_base[q];
      lag_clamps += model.events(q, "clamp") - lag_clamp_base[q];
      for (int t = 0; t < TENANTS; t++) begin
        if (!gps.tenant_steady(q, t)) lag_varied_tenants++;
        lag_unplaced += gps.tenant_unplaced(q, t);
      end
    end
  endfunction

  // Full-load figures over the measured frames
  function automatic void measure(int p);
    ccd_port_cfg cfg;
    real         used;
    cfg  = cur_cfg[p];
    used = 100.0 * real'(grant_words[p] + burst_overhead[p]) / real'(FRAME_WORDS - quiet_words[p]);
    if (used < utilization_min) utilization_min = used;
    measured_maps++;
    foreach (touched[p][n]) begin
      int i, extra;
      i = touched[p][n];
      extra = grant_sum[p][i] - int'(cfg.tcont[i].fixed) - int'(cfg.tcont[i].assured);
      if (extra > 0) tenant_surplus[p][cfg.tcont[i].tenant] += extra;
    end
  endfunction

  // ==========================================================================
  // Replay of a cut build
  // ==========================================================================

  // The model has replayed the cut build of port p and the build after it.
  // The held map is compared with the new prediction, records taken so far
  // first.
  function automatic void cut_replayed(int p, bit before_packing);
    grant_rec_t recs [$];
    int         frame;
    if (!cut_wait[p]) begin
      fail($sformatf("map checker: port %0d replayed with no cut map", p));
      return;
    end
    cut_wait[p] = 1'b0;
    cuts_replayed[p]++;
    if (before_packing && cut_records[p] != 0)
      fail($sformatf(
           "map checker: port %0d map of frame %0d cut before its packing phase sent %0d records before the abort",
           p,
           cut_frame[p],
           cut_records[p]
           ));
    model.predicted_map(p, recs, frame);
    foreach (expq[p][n]) if (expq[p][n].frame == frame) expq[p][n].recs = recs;
    if (!cut_held[p]) return;
    cut_held[p] = 1'b0;
    maps_held++;
    if (expq[p].size() == 0 || expq[p][0].frame != cur_frame[p]) return;
    foreach (got[p][n]) begin
      if (got[p][n].kind == GRANT_ABORT) continue;
      if (n >= expq[p][0].recs.size())
        mismatch(p, $sformatf("record %0d %h beyond the %0d predicted", n, got[p][n],
                              expq[p][0].recs.size()));
      else if (got[p][n] !== expq[p][0].recs[n])
        mismatch(p, $sformatf("record %0d is %h, model %h", n, got[p][n], expq[p][0].recs[n]));
    end
  endfunction

  function automatic void summary();
    $display(
        "map checker: %0d maps checked, %0d compared with the model, %0d mismatched maps, %0d mismatched records of %0d",
        maps_checked, maps_compared, maps_mismatched, records_mismatched, records_checked);
    $display(
        "map checker: %0d bound checks (%0d polls), %0d placement checks, %0d hint checks, %0d model checks skipped after a later sync",
        bound_checked, polls_seen, placements_checked, hints_checked, model_checks_skipped);
    if (cut_replay)
      $display("map checker: %0d cut builds replayed, %0d after an early sync, %0d maps held for a replay",
               cuts_replayed.sum(), cuts_early.sum(), maps_held);
    if (maps_unpredicted > 0)
      $display(
          "map checker: %0d maps checked by the rules only, after a build cut before its surplus phase may have ended",
          maps_unpredicted
      );
  endfunction

endmodule
