// =============================================================================
// ccd_model_build.svh
// One build: boundary, pass, capacity, surplus, packing
// =============================================================================

  local function void count_stale();
    st.stale++;
    irq |= 1 << IRQ_STALE;
  endfunction

  local function int saturate24(longint value);
    return (value > Saturate24) ? Saturate24 : int'(value);
  endfunction

  // ===========================================================================
  // Demand of one T-CONT
  // ===========================================================================

  local function int demand_update(int i, logic [15:0] k, tcont_cfg_t c);
    tcont_state_t  ts;
    report_entry_t occ_rec;
    report_entry_t count_rec;
    bit            occ_new;
    bit            count_new;
    int            gk;
    int            result;

    ts = st.tc[i];
    gk = history(k, i);

    // records in use
    occ_new = 1'b0;
    if (record_in_use(2 * i, k, occ_rec) && occ_rec.seq > ts.occ_seq) begin
      occ_new = 1'b1;
      ts.occ_seq = occ_rec.seq;
    end
    count_new = 1'b0;
    if (record_in_use(2 * i + 1, k, count_rec) && count_rec.seq > ts.count_seq) begin
      count_new = 1'b1;
      ts.count_seq = count_rec.seq;
    end

    // move mark
    if (ts.move_held && frame_before(ts.move_frame, k - 16'd4)) ts.move_held = 1'b0;
    if (!c.enable || int'(c.onu) != ts.rec_onu) begin
      ts.report_valid = 1'b0;
      ts.acc          = 0;
      ts.est          = 0;
      ts.move_frame   = k + 16'd1;
      ts.move_held    = 1'b1;
    end
    ts.rec_onu = int'(c.onu);

    if (c.reporting) begin
      // reporting
      if (occ_new && ts.move_held && frame_before(occ_rec.frame, ts.move_frame)) begin
        count_stale();
        ts.acc = saturate24(longint'(ts.acc) + gk);
      end else if (occ_new && frame_before(occ_rec.frame, k - 16'd4)) begin
        count_stale();
        ts.report_valid = 1'b0;
      end else if (occ_new) begin
        longint sum;
        logic [15:0] j;
        sum = 0;
        j = occ_rec.frame + 16'd1;
        for (int n = 0; n < 6 && frame_le(j, k); n++) begin
          sum += history(j, i);
          j++;
        end
        ts.occ          = saturate24(longint'(occ_rec.value));
        ts.report_frame = occ_rec.frame;
        ts.report_valid = 1'b1;
        ts.acc          = saturate24(sum);
      end else begin
        ts.acc = saturate24(longint'(ts.acc) + gk);
      end
      result = ts.report_valid ? max2(0, ts.occ - ts.acc) : 0;
    end else begin
      // non-reporting
      if (count_new) begin
        if (frame_before(count_rec.frame, k - 16'd3) ||
            (ts.move_held && frame_before(count_rec.frame, ts.move_frame))) begin
          count_stale();
        end else begin
          int gr;
          int u;
          gr = history(count_rec.frame, i);
          u  = count_rec.value;
          if (gr != 0) ts.est = (u >= gr) ? min2(u + u / 2 + 16, 65535) : u;
        end
      end
      result = ts.est;
    end

    // grant age
    if (gk > 0) ts.age = 0;
    else ts.age = min2(ts.age + 1, 255);

    st.tc[i] = ts;
    return result;
  endfunction

  // ===========================================================================
  // Build k
  // ===========================================================================

  function void build(logic [15:0] k);
    logic [15:0]   target;
    int            hmax;
    port_cfg_t     pc;
    tenant_cfg_t   tn[TENANTS];
    int            poll_interval;
    int            polls;
    int            last_polled;
    bit            has_region[TCONTS];
    int            region_words[TCONTS];
    region_entry_t regions[$];
    int            g_tenant[TENANTS];
    int            demand_tenant[TENANTS];
    int            gn;
    int            gw;
    int            ow;
    int            rn;
    int            rw;
    int            capacity0;
    int            budget0;

    target = k + 16'd1;
    hmax   = hmax_of(gen);
    pc     = gen_port[gen];
    tn     = gen_tenant[gen];
    poll_interval = (pc.poll_interval == 0) ? 1 : int'(pc.poll_interval);
    flags &= ~8;

    foreach (alloc_words[i]) begin
      alloc_words[i]    = 0;
      alloc_reserved[i] = 1'b0;
      has_region[i]   = 1'b0;
      region_words[i] = 0;
    end
    foreach (onu_has[o]) begin
      onu_has[o] = 1'b0;
      onu_allocs[o].delete();
    end
    foreach (g_tenant[t]) begin
      g_tenant[t]         = 0;
      demand_tenant[t]    = 0;
      st.last_surplus[t]  = 0;
    end
    gn = 0;
    gw = 0;
    ow = 0;
    rn = 0;
    rw = 0;
    cut_dispatches = 0;
    cut_takes      = 0;
    st.last_walk_moves  = 0;
    st.last_walk_steps  = 0;
    st.last_walk_select = 0;
    st.last_move_select = 0;
    st.last_move_walk   = 0;

    // -------------------------------------------------------------------------
    // Boundary: tenant clamps and tokens
    // -------------------------------------------------------------------------

    foreach (tn[t]) begin
      if (cut_plan.phase == CUT_BOUNDARY && !cut_plan.decided) break;
      if (last_newly[t]) begin
        st.start_tag[t]  = st.vtime;
        st.start_rest[t] = 0;
      end
      if ((!backlogged(t) || st.tokens_low[t]) && tag_before(st.start_tag[t], st.vtime)) begin
        st.start_tag[t]  = st.vtime;
        st.start_rest[t] = 0;
      end
      if (last_reweighed[t]) st.start_rest[t] = 0;
      st.tokens[t]  = int'(tn[t].max_rate);
      st.sit_out[t] = 1'b0;
    end

    // -------------------------------------------------------------------------
    // Boundary: regions of placements and hints
    // -------------------------------------------------------------------------

    for (int n = 0; n < PLACEMENTS; n++) begin
      placement_cfg_t pl;
      tcont_cfg_t     c;
      region_entry_t  region;
      int             words;
      int             pos;

      pl = gen_placement[gen][n];
      if (!pl.enable || !placement_due(pl, target)) continue;
      c = gen_tcont[gen][pl.tcont];
      if (!c.enable || !tn[c.tenant].enable) continue;
      if (pl.cooperative) begin
        if (!hint_words[n].exists(int'(target))) continue;
        words = hint_words[n][int'(target)];
      end else begin
        words = int'(pl.words);
      end

      region.kind          = GRANT_ALLOC;
      region.payload_start = int'(pl.start);
      region.region_start  = int'(pl.start) - overhead_of_onu(gen, c.onu);
      region.region_end    = int'(pl.start) + words;
      region.words         = words;
      region.tcont         = int'(pl.tcont);
      region.alloc_id      = int'(c.alloc_id);
      region.profile       = profile_of_onu(gen, c.onu);
      pos = 0;
      while (pos < regions.size() && regions[pos].region_start <= region.region_start) pos++;
      regions.insert(pos, region);

      has_region[pl.tcont]    = 1'b1;
      region_words[pl.tcont] += words;
      rn++;
      rw += region.region_end - region.region_start;
    end

    // -------------------------------------------------------------------------
    // Pass
    // -------------------------------------------------------------------------

    polls = 0;
    last_polled = -1;
    for (int step = 0; step < TCONTS; step++) begin
      int         i;
      tcont_cfg_t c;
      int         d;
      int         gk;
      int         a;
      int         g;
      int         rest;
      int         na;
      int         be;
      int         surplus;
      int         fixed_assured;
      tcont_state_t ts;

      if (cut_plan.phase == CUT_BOUNDARY) break;
      if (cut_plan.phase == CUT_PASS && step >= cut_plan.visits) break;
      i = (st.visit_start + step) % TCONTS;
      c = gen_tcont[gen][i];
      d = demand_update(i, k, c);
      gk = history(k, i);
      st.tc[i].demand     = d;
      st.tc[i].guaranteed = 0;
      st.tc[i].surplus    = 0;
      st.tc[i].offer_na   = 0;
      st.tc[i].offer_be   = 0;

      // disabled
      if (!c.enable || !tn[c.tenant].enable) begin
        st.tc[i].ba = 0;
        st.tc[i].bn = 0;
        st.tc[i].bb = 0;
        st.tc[i].gp = 0;
        st.tc[i].np = 0;
        sched_leave(i);
        continue;
      end

      // buckets
      ts = st.tc[i];
      begin
        int charge;
        int n;
        int da;
        charge = max2(0, gk - ts.gp);
        n      = min2(charge, ts.np);
        ts.bn  = max2(0, ts.bn - n);
        ts.bb  = max2(0, ts.bb - (charge - n));
        da     = (c.assured > 0) ? max2(int'(c.assured), MinGrant) : 0;
        ts.ba  = min2(ts.ba + int'(c.assured), da);
        ts.bn  = min2(ts.bn + int'(c.nonassured), 2 * int'(c.nonassured));
        ts.bb  = min2(ts.bb + int'(c.besteffort), 2 * int'(c.besteffort));
      end

      // region service
      if (has_region[i]) begin
        ts.gp = region_words[i];
        ts.np = 0;
        st.tc[i] = ts;
        sched_leave(i);
        continue;
      end

      // guaranteed grant
      a = min2(ts.ba, d);
      if (a < MinGrant) a = 0;
      ts.ba -= a;
      g = int'(c.fixed) + a;
      fixed_assured = g;

      // surplus demand
      rest = d - a;
      na = min2(rest, ts.bn);
      be = min2(rest - na, ts.bb);
      surplus = na + be;
      if (surplus < MinGrant) begin
        surplus = 0;
        na = 0;
        be = 0;
      end

      // poll
      if (g == 0 && surplus == 0 && ts.age >= poll_interval && polls < int'(pc.poll_budget)) begin
        g = MinGrant;
        polls++;
        last_polled = i;
      end
      ts.gp = g;
      ts.np = na;
      st.tc[i] = ts;
      st.tc[i].guaranteed = fixed_assured;
      st.tc[i].offer_na   = na;
      st.tc[i].offer_be   = be;

      if (g > 0) begin
        alloc_words[i] = g;
        onu_allocs[c.onu].push_back(i);
        if (!onu_has[c.onu]) begin
          onu_has[c.onu] = 1'b1;
          ow += overhead_of_onu(gen, c.onu);
        end
        gn++;
        gw += g;
        g_tenant[c.tenant] += g;
      end
      demand_tenant[c.tenant] += surplus;

      // scheduler update
      sched_pass(i, na, be);
    end

    foreach (tn[t]) st.min_left[t] = max2(0, int'(tn[t].min_rate) - g_tenant[t]);
    if (polls > 0) st.visit_start = (last_polled + 1) % TCONTS;

    // -------------------------------------------------------------------------
    // Capacity, budget and quiet window
    // -------------------------------------------------------------------------

    capacity0 = FrameWords - rw - rn * (hmax + SplitSlack) - gw - ow;
    if (cut_plan.phase == CUT_BOUNDARY || cut_plan.phase == CUT_PASS) capacity0 = 0;
    budget0   = MaxRecords - gn - 2 * rn;
    cur_capacity = capacity0;
    cur_budget   = budget0;

    if (!surplus_skipped() && cut_plan.phase != CUT_CAPACITY && qw_pending &&
        frame_before(qw_stamp, k) && frame_le(qw_frame, target)) begin
      int best_start;
      int best_len;
      int gap_start;
      best_start = 0;
      best_len   = -1;
      gap_start       = 0;
      for (int n = 0; n <= regions.size(); n++) begin
        int stop;
        stop = (n < regions.size()) ? regions[n].region_start : FrameWords;
        if (stop - gap_start > best_len) begin
          best_len   = stop - gap_start;
          best_start = gap_start;
        end
        if (n < regions.size()) gap_start = regions[n].region_end;
      end

      if (best_len >= qw_length && capacity0 >= qw_length + hmax + SplitSlack) begin
        region_entry_t quiet;
        int pos;
        quiet.kind          = GRANT_QUIET;
        quiet.region_start  = best_start;
        quiet.region_end    = best_start + qw_length;
        quiet.payload_start = best_start;
        quiet.words         = qw_length;
        quiet.tcont         = 0;
        quiet.alloc_id      = qw_alloc;
        quiet.profile       = 0;
        pos = 0;
        while (pos < regions.size() && regions[pos].region_start <= quiet.region_start) pos++;
        regions.insert(pos, quiet);
        cur_capacity -= qw_length + hmax + SplitSlack;
        cur_budget   -= 2;
        qw_pending = 1'b0;
        flags &= ~4;
        st.quiet_placed++;
        irq |= 1 << IRQ_QUIET_PLACED;
      end else begin
        st.quiet_deferred++;
        flags |= 4;
        irq |= 1 << IRQ_QUIET_DEFERRED;
      end
    end
    st.last_capacity = cur_capacity;
    st.last_budget   = cur_budget;
    st.last_hmax     = hmax;

    // -------------------------------------------------------------------------
    // Surplus phase and build counters
    // -------------------------------------------------------------------------

    if (surplus_skipped()) surplus_close();
    else surplus_phase(hmax);

    // A build cut before its surplus phase, or before the first iteration of
    // it, counts as started, and counts no unmet demand
    st.frames++;
    st.last_dispatches = cut_dispatches;
    st.last_takes      = cut_takes;
    foreach (tn[t]) begin
      if (surplus_skipped() || cut_plan.phase == CUT_SURPLUS && cut_plan.takes == 0 &&
          cut_plan.dispatches == 0) break;
      st.surplus_total[t] += st.last_surplus[t];
      st.unmet[t]         += max2(0, demand_tenant[t] - st.last_surplus[t]);
      if (demand_tenant[t] > 0 && st.last_surplus[t] == 0) st.starved[t]++;
    end

    pack(target, regions);
  endfunction

  local function bit surplus_skipped();
    return cut_plan.phase inside {CUT_BOUNDARY, CUT_PASS, CUT_CAPACITY};
  endfunction

  // ===========================================================================
  // Packing
  // ===========================================================================

  local function grant_rec_t piece_record(int i, int start, int size, bit first);
    grant_rec_t rec;
    tcont_cfg_t c;
    c = gen_tcont[gen][i];
    rec          = '0;
    rec.kind     = GRANT_ALLOC;
    rec.port     = PORT_W'(index);
    rec.profile  = PROFILE_W'(profile_of_onu(gen, c.onu));
    rec.tcont    = TCONT_W'(i);
    rec.alloc_id = c.alloc_id;
    rec.start    = WORD_W'(start);
    rec.size     = WORD_W'(size);
    rec.first    = first;
    return rec;
  endfunction

  local function grant_rec_t region_record(region_entry_t region);
    grant_rec_t rec;
    rec          = '0;
    rec.kind     = region.kind;
    rec.port     = PORT_W'(index);
    rec.start    = WORD_W'(region.payload_start);
    rec.size     = WORD_W'(region.words);
    rec.alloc_id = ALLOC_ID_W'(region.alloc_id);
    if (region.kind == GRANT_ALLOC) begin
      rec.profile = PROFILE_W'(region.profile);
      rec.tcont   = TCONT_W'(region.tcont);
      rec.first   = 1'b1;
    end
    return rec;
  endfunction

  local function void pack(logic [15:0] target, region_entry_t regions[$]);
    grant_rec_t recs[$];
    int         cursor;
    int         next_region;
    int         s;

    cursor = 0;
    next_region = 0;
    for (int onu = 0; onu < ONUS; onu++) begin
      int piece_tcont[$];
      int piece_words[$];
      int h;
      if (onu_allocs[onu].size() == 0) continue;
      h = overhead_of_onu(gen, onu);
      for (int n = 0; n < onu_allocs[onu].size(); n++) begin
        piece_tcont.push_back(onu_allocs[onu][n]);
        piece_words.push_back(alloc_words[onu_allocs[onu][n]]);
      end

      while (piece_tcont.size() > 0) begin
        int rs;
        int total;
        int pos;
        bit first;
        rs = (next_region < regions.size()) ? regions[next_region].region_start : FrameWords;
        total = h;
        foreach (piece_words[n]) total += piece_words[n];

        // whole burst
        if (total <= rs - cursor) begin
          pos = cursor + h;
          foreach (piece_tcont[n]) begin
            recs.push_back(piece_record(piece_tcont[n], pos, piece_words[n], n == 0));
            pos += piece_words[n];
          end
          cursor = pos;
          piece_tcont.delete();
          piece_words.delete();
          break;
        end

        // burst up to the region, then the region
        pos = cursor + h;
        first = 1'b1;
        while (piece_tcont.size() > 0 && pos + piece_words[0] <= rs) begin
          recs.push_back(piece_record(piece_tcont[0], pos, piece_words[0], first));
          pos += piece_words[0];
          first = 1'b0;
          void'(piece_tcont.pop_front());
          void'(piece_words.pop_front());
        end
        begin
          int p;
          p = min2(rs - pos, piece_words[0] - MinGrant);
          if (p >= MinGrant) begin
            recs.push_back(piece_record(piece_tcont[0], pos, p, first));
            piece_words[0] -= p;
          end
        end
        if (next_region >= regions.size()) begin
          $display("ERROR: model port %0d: burst of ONU %0d runs past the frame in frame %0d", index,
                   onu, target);
          st.errors++;
          pos = cursor + h;
          foreach (piece_tcont[n]) begin
            recs.push_back(piece_record(piece_tcont[n], pos, piece_words[n], n == 0));
            pos += piece_words[n];
          end
          cursor = pos;
          break;
        end
        recs.push_back(region_record(regions[next_region]));
        cursor = regions[next_region].region_end;
        next_region++;
      end
    end
    while (next_region < regions.size()) begin
      recs.push_back(region_record(regions[next_region]));
      next_region++;
    end

    if (recs.size() == 0) begin
      grant_rec_t empty;
      empty      = '0;
      empty.kind = GRANT_EMPTY;
      empty.port = PORT_W'(index);
      recs.push_back(empty);
    end
    if (recs.size() > MaxRecords) begin
      $display("ERROR: model port %0d: %0d records in the map of frame %0d", index, recs.size(), target);
      st.errors++;
    end

    // A cut build's map holds only the records sent before the abort
    if (cut_plan.phase != CUT_NONE) recs = cut_sent;

    // history and granted words
    s = int'(target) % HistSlots;
    slot_valid[s] = 1'b1;
    slot_frame[s] = target;
    slot_recs[s]  = recs;
    for (int i = 0; i < TCONTS; i++) begin
      slot_hist[s][i]   = 0;
      slot_tenant[s][i] = int'(gen_tcont[gen][i].tenant);
    end
    foreach (recs[n]) begin
      if (recs[n].kind != GRANT_ALLOC) continue;
      slot_hist[s][recs[n].tcont] += int'(recs[n].size);
      st.granted[slot_tenant[s][recs[n].tcont]] += int'(recs[n].size);
    end
  endfunction
