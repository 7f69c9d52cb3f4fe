// =============================================================================
// ccd_model_calendar.svh
// Calendars of the T-CONT scheduler: filing, lookup and walks
// =============================================================================

  // ===========================================================================
  // Key positions
  // ===========================================================================

  function automatic int bucket_index(tag_t key);
    return int'(key[BUCKET_SHIFT+:BUCKET_IDX_W]);
  endfunction

  function automatic int span_index(tag_t key);
    return int'(key[SpanShift+:SpanIndexBits]);
  endfunction

  function automatic int block_index(tag_t key);
    return int'(key[BlockShift+:BlockIndexBits]);
  endfunction

  function automatic bit same_span(tag_t a, tag_t b);
    return (a >> SpanShift) == (b >> SpanShift);
  endfunction

  function automatic bit same_block(tag_t a, tag_t b);
    return (a >> BlockShift) == (b >> BlockShift);
  endfunction

  // List that a key is filed to under a base: late, a bucket of the base's
  // span, a span list of its block or a block list
  function automatic int cal_list_of(tag_t base, tag_t key);
    if (!tag_le(base, key)) return LateList;
    if (same_span(base, key)) return bucket_index(key);
    if (same_block(base, key)) return SpanList + span_index(key);
    return BlockList + block_index(key);
  endfunction

  function automatic bit overflow_list(int list);
    return list >= SpanList && list < LateList;
  endfunction

  // ===========================================================================
  // Filing and removal
  // ===========================================================================

  function automatic void cal_file(ccd_model_state st, int c, int i);
    int list;
    list         = cal_list_of(st.cal_base[c], st.tc[i].cal_key);
    st.tc[i].cal = c;
    st.cal_q[c*CalLists+list].push_back(i);
    st.tc[i].cal_list = list;
  endfunction

  function automatic void cal_insert(ccd_model_state st, int c, int i, tag_t key);
    if (st.cal_count[c] == 0) st.cal_base[c] = key & ~tag_t'((1 << BUCKET_SHIFT) - 1);
    st.tc[i].cal_key = key;
    cal_file(st, c, i);
    if (overflow_list(st.tc[i].cal_list)) st.ev_overflow++;
    if (st.tc[i].cal_list >= BlockList && st.tc[i].cal_list < LateList) st.ev_block++;
    st.cal_count[c]++;
    st.tc[i].place = ((c % 2) == CalReady) ? PLACE_READY : PLACE_WAIT;
  endfunction

  // Close put-back: head of the ready late list whatever the key, with the
  // base set first when the calendar is empty
  function automatic void cal_put_head(ccd_model_state st, int t, int i);
    int c;
    c = 2 * t + CalReady;
    if (st.cal_count[c] == 0) st.cal_base[c] = st.tc[i].f & ~tag_t'((1 << BUCKET_SHIFT) - 1);
    st.tc[i].cal_key = st.tc[i].f;
    st.tc[i].cal = c;
    st.cal_q[c*CalLists+LateList].push_front(i);
    st.tc[i].cal_list = LateList;
    st.cal_count[c]++;
    st.tc[i].place = PLACE_READY;
  endfunction

  function automatic void cal_remove(ccd_model_state st, int i);
    int c;
    int q;
    c = st.tc[i].cal;
    if (c < 0) return;
    q = c * CalLists + st.tc[i].cal_list;
    for (int n = 0; n < st.cal_q[q].size(); n++) begin
      if (st.cal_q[q][n] == i) begin
        st.cal_q[q].delete(n);
        break;
      end
    end
    st.cal_count[c]--;
    st.tc[i].cal      = -1;
    st.tc[i].cal_list = -1;
    st.tc[i].place    = PLACE_NONE;
  endfunction

  // ===========================================================================
  // Walks
  // ===========================================================================

  // Every entry of the walked list is filed again under the new base, in
  // list order. None can stay in the list or fall behind the base, because
  // the base moved to the start of the list's own span or block.
  function automatic void cal_walk(ccd_model_state st, int c, int list);
    int moving[$];
    moving = st.cal_q[c*CalLists+list];
    st.cal_q[c*CalLists+list].delete();
    st.ev_walk_moves++;
    st.ev_walk_steps += moving.size();
    st.last_walk_moves++;
    st.last_walk_steps += moving.size();
    if (moving.size() > st.ev_walk_longest) st.ev_walk_longest = moving.size();
    foreach (moving[n]) begin
      cal_file(st, c, moving[n]);
      if (st.tc[moving[n]].cal_list == list || st.tc[moving[n]].cal_list == LateList) begin
        $display("ERROR: model: walk of list %0d of calendar %0d left T-CONT %0d in list %0d",
                 list, c, moving[n], st.tc[moving[n]].cal_list);
        st.errors++;
      end
    end
  endfunction

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // With the late list and the base bucket empty, the base moves to the
  // first occupied bucket of its span. Failing that it moves to the start of
  // the first occupied span list of its block, or else of the first occupied
  // block list after its own block, walks that list and looks again. Block
  // list k of the base's own index holds only keys 16 blocks ahead, so it is
  // searched last.
  function automatic bit cal_find_first(ccd_model_state st, int c);
    if (st.cal_count[c] == 0) return 1'b0;
    if (st.cal_q[c*CalLists+LateList].size() > 0) return 1'b1;

    forever begin
      tag_t base;
      int   found;
      base  = st.cal_base[c];

      // buckets of the span
      found = -1;
      for (int b = bucket_index(base); b < BUCKETS; b++) begin
        if (st.cal_q[c*CalLists+b].size() > 0) begin
          found = b;
          break;
        end
      end
      if (found >= 0) begin
        st.cal_base[c] = ((base >> SpanShift) << SpanShift) | (tag_t'(found) << BUCKET_SHIFT);
        return 1'b1;
      end

      // span lists of the block
      for (int s = span_index(base) + 1; s < Spans; s++) begin
        if (st.cal_q[c*CalLists+SpanList+s].size() > 0) begin
          found = s;
          break;
        end
      end
      if (found >= 0) begin
        st.cal_base[c] = ((base >> BlockShift) << BlockShift) | (tag_t'(found) << SpanShift);
        st.ev_span_move++;
        cal_walk(st, c, SpanList + found);
        continue;
      end

      // block lists, the base's own index last
      for (int d = 1; d <= Blocks; d++) begin
        if (st.cal_q[c*CalLists+BlockList+(block_index(base)+d)%Blocks].size() > 0) begin
          found = d;
          break;
        end
      end
      if (found >= 0) begin
        st.cal_base[c] = ((base >> BlockShift) + tag_t'(found)) << BlockShift;
        st.ev_span_move++;
        if (block_index(base) + found >= Blocks) st.ev_block_wrap++;
        cal_walk(st, c, BlockList + (block_index(base) + found) % Blocks);
        continue;
      end

      $display("ERROR: model: calendar %0d holds %0d entries and none in a list", c,
               st.cal_count[c]);
      st.errors++;
      return 1'b0;
    end
  endfunction

  function automatic int cal_head(ccd_model_state st, int c);
    if (!cal_find_first(st, c)) return -1;
    if (st.cal_q[c*CalLists+LateList].size() > 0) return st.cal_q[c*CalLists+LateList][0];
    return st.cal_q[c*CalLists+bucket_index(st.cal_base[c])][0];
  endfunction

  // Entries of a calendar's span and block lists
  function automatic int cal_overflow_size(ccd_model_state st, int c);
    int size;
    size = 0;
    for (int list = SpanList; list < LateList; list++) size += st.cal_q[c*CalLists+list].size();
    return size;
  endfunction
