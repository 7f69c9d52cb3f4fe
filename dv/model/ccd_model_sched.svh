// =============================================================================
// ccd_model_sched.svh
// Calendars, selection and rounds of the T-CONT scheduler
// =============================================================================

  // ===========================================================================
  // Build scratch shared with the dispatch loop
  // ===========================================================================

  int alloc_words[TCONTS];
  bit alloc_reserved[TCONTS];
  bit onu_has[ONUS];
  int onu_allocs[ONUS][$];
  int cur_capacity;
  int cur_budget;
  bit needy[TENANTS];
  bit budget_short;

  // Replay of a cut build: the point of the cut, the records it sent and the
  // work done so far
  cut_t       cut_plan;
  grant_rec_t cut_sent[$];
  int         cut_dispatches;
  int         cut_takes;

  // The replay of a cut surplus phase stops once it has made the dispatches
  // and the takes of step 3 that the cut build made, after an iteration's
  // dispatch or after a take that made a T-CONT current
  local function bit cut_reached();
    return cut_plan.phase == CUT_SURPLUS && cut_dispatches >= cut_plan.dispatches &&
           cut_takes >= cut_plan.takes;
  endfunction

  // ===========================================================================
  // T-CONT round length and weight
  // ===========================================================================

  local function int round_length(int i);
    int sum;
    int limit;
    sum   = st.tc[i].na + st.tc[i].be;
    limit = int'(gen_port[gen].max_alloc);
    if (sum > limit && sum - limit < MinGrant) return sum;
    return min2(limit, sum);
  endfunction

  local function int round_weight_of(int i);
    if (st.tc[i].na > 0) return int'(gen_tcont[gen][i].weight_na) + 1;
    return int'(gen_tcont[gen][i].weight_be) + 1;
  endfunction

  // ===========================================================================
  // Insertion by tags
  // ===========================================================================

  local function void insert_tcont(int t, int i);
    if (tag_le(st.tc[i].s, st.tenant_vtime[t])) cal_insert(st, 2 * t + CalReady, i, st.tc[i].f);
    else cal_insert(st, 2 * t + CalWait, i, st.tc[i].s);
  endfunction

  // A pass reinsert into the calendar whose late list already holds the
  // T-CONT leaves it in its place there with the new key
  local function void reinsert_tcont(int t, int i);
    int c;
    c = tag_le(st.tc[i].s, st.tenant_vtime[t]) ? 2 * t + CalReady : 2 * t + CalWait;
    if (st.tc[i].cal == c && st.tc[i].cal_list == LateList) begin
      st.tc[i].cal_key = ((c % 2) == CalReady) ? st.tc[i].f : st.tc[i].s;
      st.ev_kept++;
      return;
    end
    cal_remove(st, i);
    insert_tcont(t, i);
  endfunction

  local function bit backlogged(int t);
    return st.current[t] >= 0 || st.next[t] >= 0 ||
           st.cal_count[2*t+CalReady] > 0 || st.cal_count[2*t+CalWait] > 0;
  endfunction

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Virtual time is raised to the wait calendar only for a tenant without a
  // current T-CONT, so a look-ahead selection never moves v[t].
  local function int select_tcont(int t);
    int ready;
    int wait_cal;
    int head;
    bit may_raise;
    int steps;
    int moves;
    steps     = st.ev_walk_steps;
    moves     = 0;
    ready     = 2 * t + CalReady;
    wait_cal  = 2 * t + CalWait;
    may_raise = st.current[t] < 0;

    forever begin
      head = cal_head(st, wait_cal);
      while (head >= 0 && tag_le(st.tc[head].cal_key, st.tenant_vtime[t])) begin
        cal_remove(st, head);
        cal_insert(st, ready, head, st.tc[head].f);
        moves++;
        head = cal_head(st, wait_cal);
      end
      if (may_raise && st.cal_count[ready] == 0 && head >= 0) begin
        st.tenant_vtime[t] = tag_max(st.tenant_vtime[t], st.tc[head].cal_key);
        continue;
      end
      break;
    end

    head = cal_head(st, ready);
    if (head >= 0) cal_remove(st, head);

    // walk and moves of this select
    steps = st.ev_walk_steps - steps;
    if (steps > st.last_walk_select) st.last_walk_select = steps;
    if (steps > st.ev_walk_select) st.ev_walk_select = steps;
    if (moves > st.last_move_select) begin
      st.last_move_select = moves;
      st.last_move_walk   = steps;
    end
    if (moves > st.ev_move_select) st.ev_move_select = moves;
    return head;
  endfunction

  // ===========================================================================
  // Rounds
  // ===========================================================================

  local function bit tag_before(tag_t a, tag_t b);
    return tag_le(a, b) && a != b;
  endfunction

  local function void start_round(int t);
    int i;
    int y;
    i = st.current[t];
    st.round_left[t]   = round_length(i);
    st.round_weight[t] = round_weight_of(i);
    st.served[t]       = 0;

    // look-ahead
    if (st.next[t] < 0) begin
      y = select_tcont(t);
      if (y >= 0) begin
        st.next[t]     = y;
        st.tc[y].place = PLACE_NEXT;
      end
    end
  endfunction

  // Only the pass and the surplus dispatches fill alloc_words, so a reserved
  // allocation without words does not count. Such a T-CONT is current and in
  // no calendar until its first dispatch.
  local function bit holds_allocation(int t);
    if (st.next[t] >= 0 && alloc_words[st.next[t]] > 0) return 1'b1;
    for (int c = 2 * t; c < 2 * t + 2; c++) begin
      for (int list = 0; list < CalLists; list++) begin
        foreach (st.cal_q[c*CalLists+list][n])
        if (alloc_words[st.cal_q[c*CalLists+list][n]] > 0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  local function void record_hold(int t);
    int left;
    left = st.cal_count[2*t+CalReady] + st.cal_count[2*t+CalWait] + ((st.next[t] >= 0) ? 1 : 0);
    if (left == 0) return;
    st.ev_hold++;
    st.hold_tenant[t]++;
    st.hold_left[t] = left;
  endfunction

  // The budget is taken when a T-CONT without an allocation becomes current,
  // so the dispatches of all tenants together never create more allocations
  // than the budget allows. A marked tenant may spend the whole budget and
  // any other only what the marks leave, so that each tenant marked at the
  // start of the phase still finds an allocation.
  local function bit take_tcont(int t);
    int x;
    int marks;
    int usable;

    marks = 0;
    foreach (needy[u]) if (needy[u]) marks++;

    forever begin
      usable = needy[t] ? cur_budget : max2(0, cur_budget - marks);

      // spent budget, nothing left that can receive words
      // A tenant with nothing left is no longer backlogged, so its sit-out
      // does not mark the phase short.
      if (usable == 0 && !holds_allocation(t)) begin
        if (st.next[t] >= 0 || st.cal_count[2*t+CalReady] > 0 || st.cal_count[2*t+CalWait] > 0)
          budget_short = 1'b1;
        record_hold(t);
        return 1'b0;
      end

      if (st.next[t] >= 0) begin
        x = st.next[t];
        st.next[t] = -1;
      end else begin
        x = select_tcont(t);
      end
      if (x < 0) return 1'b0;
      if (alloc_words[x] > 0 || alloc_reserved[x]) break;
      if (usable > 0) begin
        cur_budget--;
        alloc_reserved[x] = 1'b1;
        needy[t] = 1'b0;
        break;
      end

      // Set-aside T-CONTs count in no calendar, so W[t] drops until they
      // return at the end of the phase.
      st.aside[t].push_back(x);
      st.ev_aside++;
      st.aside_tenant[t]++;
      st.tc[x].place = PLACE_ASIDE;
      st.weight_sum[t] -= st.tc[x].weight_in;
      st.tc[x].weight_in = 0;
    end

    st.current[t]  = x;
    st.tc[x].place = PLACE_CURRENT;
    start_round(t);
    return 1'b1;
  endfunction

  local function void end_round(int t, bit phase_end);
    int i;
    int wr;
    int wc;
    int y;
    i  = st.current[t];
    wr = st.round_weight[t];
    st.tc[i].f = st.tc[i].s + tag_inc(st.served[t], wr);

    // leaves the scheduler
    if (st.tc[i].na + st.tc[i].be < MinGrant) begin
      st.weight_sum[t] -= wr;
      st.tc[i].weight_in = 0;
      st.tc[i].place = PLACE_NONE;
      st.current[t] = -1;
      return;
    end

    // A backlogged T-CONT keeps what it is owed or ahead
    wc = round_weight_of(i);
    st.tc[i].s = st.tc[i].f;
    st.tc[i].f = st.tc[i].s + tag_inc(round_length(i), wc);
    st.weight_sum[t] += wc - wr;
    st.tc[i].weight_in = wc;

    // continues as current
    y = st.next[t];
    if (!phase_end && tag_le(st.tc[i].s, st.tenant_vtime[t]) &&
        (y < 0 || tag_before(st.tc[i].f, st.tc[y].f))) begin
      start_round(t);
      return;
    end

    insert_tcont(t, i);
    st.current[t] = -1;
  endfunction

  // ===========================================================================
  // Pass updates
  // ===========================================================================

  local function void sched_leave(int i);
    int c;
    c = st.tc[i].cal;
    if (c >= 0) begin
      st.weight_sum[c/2] -= st.tc[i].weight_in;
      cal_remove(st, i);
    end
    st.tc[i].weight_in = 0;
    st.tc[i].na = 0;
    st.tc[i].be = 0;
    st.tc[i].f = tag_max(st.tc[i].f, st.tenant_vtime[st.tc[i].rec_tenant]);
  endfunction

  // Debt and credit are held to one frame of words at the T-CONT's weight.
  // A start tag moved by the window changes the calendar key, so the T-CONT
  // is removed and inserted again.
  local function void clamp_window(int t, int i, int wc);
    tag_t window;
    tag_t low;
    tag_t high;
    window = tag_inc(FrameWords, wc);
    low    = st.tenant_vtime[t] - window;
    high   = st.tenant_vtime[t] + window;
    if (tag_le(low, st.tc[i].s) && tag_le(st.tc[i].s, high)) return;

    st.tc[i].s = tag_le(low, st.tc[i].s) ? high : low;
    st.tc[i].f = st.tc[i].s + tag_inc(round_length(i), wc);
    reinsert_tcont(t, i);
    st.ev_clamp++;
  endfunction

  local function void sched_pass(int i, int na, int be);
    tcont_cfg_t c;
    int         t;
    int         wc;
    bit         in_cal;
    bit         leave;

    c = gen_tcont[gen][i];
    t = int'(c.tenant);
    st.tc[i].na = na;
    st.tc[i].be = be;
    wc = round_weight_of(i);
    in_cal = st.tc[i].cal >= 0;

    // Tenant and weights are recorded only by a visit that leaves surplus
    // demand, so a T-CONT without demand stays under its recorded tenant
    leave = (na + be > 0);
    if (leave && t != st.tc[i].rec_tenant) begin
      if (in_cal) begin
        st.weight_sum[st.tc[i].cal/2] -= st.tc[i].weight_in;
        cal_remove(st, i);
        st.tc[i].weight_in = 0;
      end
      st.tc[i].s = st.tenant_vtime[t];
      st.tc[i].f = st.tc[i].s + tag_inc(round_length(i), wc);
      insert_tcont(t, i);
      st.weight_sum[t] += wc;
      st.tc[i].weight_in = wc;
    end else if (in_cal) begin
      if (!leave) begin
        st.weight_sum[st.tc[i].cal/2] -= st.tc[i].weight_in;
        cal_remove(st, i);
        st.tc[i].weight_in = 0;
      end else if (int'(c.weight_na) != st.tc[i].rec_weight_na ||
                   int'(c.weight_be) != st.tc[i].rec_weight_be) begin
        st.weight_sum[t] -= st.tc[i].weight_in;
        st.tc[i].f = st.tc[i].s + tag_inc(round_length(i), wc);
        reinsert_tcont(t, i);
        st.weight_sum[t] += wc;
        st.tc[i].weight_in = wc;
      end else begin
        // stays with its tags, W follows the weight of its new surplus
        st.weight_sum[t] += wc - st.tc[i].weight_in;
        st.tc[i].weight_in = wc;
      end
    end else if (leave) begin
      st.tc[i].s = tag_max(st.tc[i].f, st.tenant_vtime[t]);
      st.tc[i].f = st.tc[i].s + tag_inc(round_length(i), wc);
      insert_tcont(t, i);
      st.weight_sum[t] += wc;
      st.tc[i].weight_in = wc;
    end

    if (leave) begin
      st.tc[i].rec_tenant    = t;
      st.tc[i].rec_weight_na = int'(c.weight_na);
      st.tc[i].rec_weight_be = int'(c.weight_be);
    end
    if (st.tc[i].cal >= 0) clamp_window(t, i, wc);
    if (st.tc[i].cal < 0) begin
      st.tc[i].f = tag_max(st.tc[i].f, st.tenant_vtime[st.tc[i].rec_tenant]);
    end
  endfunction

  // ===========================================================================
  // Surplus phase
  // ===========================================================================

  local function void surplus_phase(int hmax);
    tenant_cfg_t tn[TENANTS];
    int          weight[TENANTS];
    int          grain;
    int          max_alloc;
    int          limit;
    int          length;

    tn        = gen_tenant[gen];
    grain     = int'(gen_port[gen].grain);
    max_alloc = int'(gen_port[gen].max_alloc);

    // The limit keeps two dispatches within the tenant lag bound wherever 32
    // words allow it. The finish tag is taken over the first dispatch of a
    // full round, which the tail rule makes the whole round when the limit
    // would leave less than 16 words of it.
    limit  = min2(grain, max2(32, (max_alloc + hmax) / 2 - 15));
    length = (limit + MinGrant - 1 >= max_alloc) ? max_alloc : limit;
    foreach (weight[t]) weight[t] = int'(tn[t].weight) + 1;

    // needy marks
    budget_short = 1'b0;
    foreach (needy[t])
      needy[t] = tn[t].enable && backlogged(t) && st.tokens[t] >= MinGrant && !st.sit_out[t] &&
                 !holds_allocation(t);

    forever begin
      bit   candidate[TENANTS];
      bit   any;
      bit   any_min;
      int   weight_candidates;
      tag_t min_start;
      int   winner;
      tag_t best_finish;

      if (cut_reached()) break;
      if (cur_capacity < MinGrant + hmax) break;

      // candidates
      any = 1'b0;
      any_min = 1'b0;
      weight_candidates = 0;
      min_start = '0;
      foreach (candidate[t]) begin
        candidate[t] = tn[t].enable && backlogged(t) && st.tokens[t] >= MinGrant && !st.sit_out[t];
        if (!candidate[t]) continue;
        if (!any) min_start = st.start_tag[t];
        else min_start = tag_min(min_start, st.start_tag[t]);
        any = 1'b1;
        weight_candidates += weight[t];
        if (st.min_left[t] > 0) any_min = 1'b1;
      end
      if (!any) break;

      // virtual time
      st.vtime = tag_max(st.vtime, min_start);

      // winner
      winner = -1;
      best_finish = '0;
      foreach (candidate[t]) begin
        tag_t finish;
        if (!candidate[t]) continue;
        if (any_min ? (st.min_left[t] == 0) : !tag_le(st.start_tag[t], st.vtime)) continue;
        finish = st.start_tag[t] + tag_inc(length, weight[t]);
        if (winner < 0 || (tag_le(finish, best_finish) && finish != best_finish)) begin
          winner = t;
          best_finish = finish;
        end
      end
      if (winner < 0) begin
        $display("ERROR: model port %0d: dispatch found no winner", index);
        st.errors++;
        break;
      end

      if (st.current[winner] < 0) begin
        cut_takes++;
        if (!take_tcont(winner)) begin
          sit_out(winner);
          continue;
        end
        if (cut_reached()) break;
      end
      dispatch(winner, any_min, weight_candidates, weight[winner], limit, max_alloc);
    end

    if (budget_short) st.ev_budget_short++;
    flags = budget_short ? (flags | 16) : (flags & ~16);

    if (cut_plan.phase == CUT_SURPLUS &&
        (cut_dispatches != cut_plan.dispatches || cut_takes != cut_plan.takes)) begin
      $display("ERROR: model port %0d: replay of the cut surplus phase made %0d dispatches and %0d takes, the cut build %0d and %0d",
               index, cut_dispatches, cut_takes, cut_plan.dispatches, cut_plan.takes);
      st.errors++;
    end
    surplus_close();
  endfunction

  // Open rounds end, and the T-CONTs the phase took out go back
  local function void surplus_close();
    foreach (st.current[t]) begin
      int unserved;
      unserved = -1;
      if (st.current[t] >= 0) begin
        if (st.served[t] > 0) end_round(t, 1'b1);
        else begin
          unserved = st.current[t];
          st.current[t] = -1;
        end
      end

      // Put back one at a time at the head, next first and the first set
      // aside last, so the list then starts in the order they were taken out
      st.filed_late[t].delete();
      st.filed_aside[t] = st.aside[t].size();
      if (st.next[t] >= 0) begin
        cal_put_head(st, t, st.next[t]);
        st.filed_late[t].push_front(st.next[t]);
        st.next[t] = -1;
      end
      if (unserved >= 0) begin
        cal_put_head(st, t, unserved);
        st.filed_late[t].push_front(unserved);
      end
      for (int n = st.aside[t].size() - 1; n >= 0; n--) begin
        int x;
        int wc;
        x  = st.aside[t][n];
        wc = round_weight_of(x);
        cal_put_head(st, t, x);
        st.weight_sum[t] += wc;
        st.tc[x].weight_in = wc;
        st.filed_late[t].push_front(x);
      end
      st.aside[t].delete();

      st.tokens_low[t] = st.tokens[t] < MinGrant;
    end
  endfunction

  local function void sit_out(int t);
    st.sit_out[t] = 1'b1;
    if (backlogged(t)) st.ev_sit_out++;
  endfunction

  // The start tag is charged q / w[t] exactly. The remainder below w[t] is
  // carried to the next charge, because a truncated charge lets the tenants
  // whose weights round down run ahead without bound.
  local function void charge_start(int t, int q, int weight);
    longint units;
    tag_t   new_start;
    units = longint'(st.start_rest[t]) + longint'(q) * TagOne;
    new_start = st.start_tag[t] + tag_t'(units / weight);
    if (new_start < st.start_tag[t]) st.ev_tag_wrap++;
    st.start_tag[t]  = new_start;
    st.start_rest[t] = int'(units % weight);
  endfunction

  local function void dispatch(int t, bit from_min, int weight_candidates, int weight, int limit,
                               int max_alloc);
    int i;
    int onu;
    int h;
    int q0;
    int q;
    int n;
    bit round_cut;
    tag_t cap;

    i   = st.current[t];
    onu = int'(gen_tcont[gen][i].onu);
    h   = onu_has[onu] ? 0 : overhead_of_onu(gen, onu);
    q0  = min2(min2(limit, st.round_left[t]), min2(st.tokens[t], cur_capacity - h));

    // no remainder of 1 to 15 words
    round_cut = 1'b0;
    q = q0;
    if (st.round_left[t] - q0 >= 1 && st.round_left[t] - q0 < MinGrant) begin
      if (st.tokens[t] >= st.round_left[t] && cur_capacity - h >= st.round_left[t])
        q = st.round_left[t];
      else round_cut = 1'b1;
    end

    // A dispatch of no words would never end the phase
    if (q <= 0) begin
      $display("ERROR: model port %0d: dispatch of %0d words to T-CONT %0d", index, q, i);
      st.errors++;
      st.sit_out[t] = 1'b1;
      return;
    end

    // allocation reserved at take time
    if (alloc_words[i] == 0) begin
      if (!alloc_reserved[i]) begin
        $display("ERROR: model port %0d: T-CONT %0d dispatched without an allocation", index, i);
        st.errors++;
      end
      onu_allocs[onu].push_back(i);
      if (!onu_has[onu]) begin
        cur_capacity -= h;
        onu_has[onu] = 1'b1;
      end
    end
    alloc_words[i]   += q;
    cur_capacity     -= q;
    st.tokens[t]     -= q;
    st.round_left[t] -= q;
    st.min_left[t]    = max2(0, st.min_left[t] - q);
    st.served[t]     += q;
    n = min2(q, st.tc[i].na);
    st.tc[i].na -= n;
    st.tc[i].be -= q - n;
    st.tc[i].surplus   += q;
    st.last_surplus[t] += q;

    // tags
    st.ev_dispatch++;
    cut_dispatches++;
    charge_start(t, q, weight);
    if (from_min) begin
      cap = st.vtime + tag_inc(max_alloc, weight);
      if (tag_before(cap, st.start_tag[t])) begin
        st.start_tag[t]  = cap;
        st.start_rest[t] = 0;
      end
    end
    st.tenant_vtime[t] = st.tenant_vtime[t] + tag_inc(q, st.weight_sum[t]);
    st.vtime = st.vtime + tag_inc(q, weight_candidates);

    // round end
    if (st.round_left[t] == 0 || round_cut) begin
      end_round(t, 1'b0);
      if (st.current[t] < 0 && !take_tcont(t)) sit_out(t);
    end
  endfunction
