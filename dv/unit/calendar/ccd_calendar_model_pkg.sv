// =============================================================================
// ccd_calendar_model_pkg.sv
// Behavioural model of the ready and wait calendars
// =============================================================================

package ccd_calendar_model_pkg;

  import ccd_pkg::*;

  localparam int Ready = 0;
  localparam int Wait = 1;
  localparam int SpanShift = BUCKET_SHIFT + BUCKET_IDX_W;
  localparam int Spans = 32;
  localparam int BlockShift = SpanShift + 5;
  localparam int Blocks = 16;
  localparam int Horizon = 1 << SpanShift;
  localparam int Block = 1 << BlockShift;

  typedef enum int {
    LIST_BUCKET,
    LIST_SPAN,
    LIST_BLOCK,
    LIST_LATE
  } list_kind_e;

  typedef struct {
    bit   found;
    int   tenant;
    int   tcont;
    tag_t key_start;
    tag_t key_finish;
    tag_t vtime;
    bit   aside;
  } model_result_t;

  class ccd_calendar_model;

    // =========================================================================
    // State
    // =========================================================================

    bit         linked         [PORTS][ TCONTS];
    int         node_tenant    [PORTS][ TCONTS];
    int         node_calendar  [PORTS][ TCONTS];
    list_kind_e node_kind      [PORTS][ TCONTS];
    int         node_index     [PORTS][ TCONTS];
    tag_t       node_start     [PORTS][ TCONTS];
    tag_t       node_finish    [PORTS][ TCONTS];
    tag_t       base           [PORTS][TENANTS] [2];
    int         bucket_list    [PORTS][TENANTS] [2] [BUCKETS] [$];
    int         span_list      [PORTS][TENANTS] [2] [  Spans] [$];
    int         block_list     [PORTS][TENANTS] [2] [ Blocks] [$];
    int         late_list      [PORTS][TENANTS] [2] [      $];
    bit         allocated      [PORTS][ TCONTS];

    // Statistics of what the stream reached
    int         span_filed;
    int         block_filed;
    int         own_block_walks;
    int         late_filed;
    int         late_prepends;
    int         late_keeps;
    int         span_walks;
    int         block_walks;
    int         walked_entries;
    int         wait_moves;
    int         vtime_raises;
    int         set_asides;
    int         farthest_key;
    int         rule_errors;

    // Cost terms of the request being predicted
    int         cost_walked;
    int         cost_moved;
    int         cost_asides;

    // =========================================================================
    // Cost
    // =========================================================================

    // Turns within which a select is answered, with the stand-back term at
    // its largest: at most one a pass and never more than the entries moved
    static function int select_turns(int asides, int moved, int walked);
      return 7 + 6 * asides + 3 * moved + walked;
    endfunction

    // Entries in the span and block lists of both calendars of a tenant
    function int far_entries(int port, int tenant);
      int count = 0;
      for (int calendar = 0; calendar < 2; calendar++) begin
        for (int span = 0; span < Spans; span++) begin
          count += span_list[port][tenant][calendar][span].size();
        end
        for (int block = 0; block < Blocks; block++) begin
          count += block_list[port][tenant][calendar][block].size();
        end
      end
      return count;
    endfunction

    // =========================================================================
    // Tag order
    // =========================================================================

    static function bit before_or_at(tag_t a, tag_t b);
      tag_t difference = b - a;
      return difference[TAG_W-1] == 1'b0;
    endfunction

    static function int signed_distance(tag_t key, tag_t origin);
      tag_t difference = key - origin;
      return int'(signed'(difference));
    endfunction

    static function tag_t base_of(tag_t key);
      return key & 32'hFFFF_0000;
    endfunction

    static function int bucket_of(tag_t key);
      return int'(key[BUCKET_SHIFT+:BUCKET_IDX_W]);
    endfunction

    static function int span_of(tag_t key);
      return int'(key[SpanShift+:5]);
    endfunction

    static function int block_of(tag_t key);
      return int'(key[BlockShift+:4]);
    endfunction

    static function bit same_span(tag_t a, tag_t b);
      return (a >> SpanShift) == (b >> SpanShift);
    endfunction

    static function bit same_block(tag_t a, tag_t b);
      return (a >> BlockShift) == (b >> BlockShift);
    endfunction

    function tag_t filed_key(int port, int tcont, int calendar);
      return (calendar == Ready) ? node_finish[port][tcont] : node_start[port][tcont];
    endfunction

    function bit empty(int port, int tenant, int calendar);
      if (late_list[port][tenant][calendar].size() != 0) return 0;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (bucket_list[port][tenant][calendar][bucket].size() != 0) return 0;
      end
      for (int span = 0; span < Spans; span++) begin
        if (span_list[port][tenant][calendar][span].size() != 0) return 0;
      end
      for (int block = 0; block < Blocks; block++) begin
        if (block_list[port][tenant][calendar][block].size() != 0) return 0;
      end
      return 1;
    endfunction

    function bit occupied(int port, int tenant);
      return !empty(port, tenant, Ready) || !empty(port, tenant, Wait);
    endfunction

    // Occupancy of the bucket, span and block lists, bit n for list n
    function logic [BUCKETS-1:0] bucket_map(int port, int tenant, int calendar);
      logic [BUCKETS-1:0] map = '0;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        map[bucket] = bucket_list[port][tenant][calendar][bucket].size() != 0;
      end
      return map;
    endfunction

    function logic [Spans-1:0] span_map(int port, int tenant, int calendar);
      logic [Spans-1:0] map = '0;
      for (int span = 0; span < Spans; span++) begin
        map[span] = span_list[port][tenant][calendar][span].size() != 0;
      end
      return map;
    endfunction

    function logic [Blocks-1:0] block_map(int port, int tenant, int calendar);
      logic [Blocks-1:0] map = '0;
      for (int block = 0; block < Blocks; block++) begin
        map[block] = block_list[port][tenant][calendar][block].size() != 0;
      end
      return map;
    endfunction

    function void rule_error(string message);
      rule_errors++;
      if (rule_errors <= 10) $display("ERROR: calendar model: %s", message);
    endfunction

    // =========================================================================
    // Calendar
    // =========================================================================

    // Append a node to the end of a list, or to the head of the late list
    function void link(int port, int tenant, int calendar, int tcont, list_kind_e kind,
                       int index, bit at_head = 1'b0);
      unique case (kind)
        LIST_BUCKET: bucket_list[port][tenant][calendar][index].push_back(tcont);
        LIST_SPAN:   span_list[port][tenant][calendar][index].push_back(tcont);
        LIST_BLOCK:  block_list[port][tenant][calendar][index].push_back(tcont);
        default: begin
          if (at_head) late_list[port][tenant][calendar].push_front(tcont);
          else late_list[port][tenant][calendar].push_back(tcont);
        end
      endcase
      linked[port][tcont]        = 1;
      node_tenant[port][tcont]   = tenant;
      node_calendar[port][tcont] = calendar;
      node_kind[port][tcont]     = kind;
      node_index[port][tcont]    = index;
    endfunction

    // Place a node by its key relative to the base: behind it in the late
    // list, in the base's span in a bucket, in the base's block in a span
    // list, and in a later block in a block list
    function void place(int port, int tenant, int calendar, int tcont, bit from_walk);
      tag_t key = filed_key(port, tcont, calendar);
      tag_t origin;
      int   distance;
      if (!from_walk && empty(port, tenant, calendar)) begin
        base[port][tenant][calendar] = base_of(key);
      end
      origin   = base[port][tenant][calendar];
      distance = signed_distance(key, origin);
      if (((distance < 0) ? -distance : distance) > farthest_key) begin
        farthest_key = (distance < 0) ? -distance : distance;
      end
      if (distance < 0) begin
        if (from_walk) rule_error($sformatf("walked key %h is behind base %h", key, origin));
        link(port, tenant, calendar, tcont, LIST_LATE, 0);
        late_filed++;
      end else if (same_span(key, origin)) begin
        link(port, tenant, calendar, tcont, LIST_BUCKET, bucket_of(key));
      end else if (same_block(key, origin)) begin
        link(port, tenant, calendar, tcont, LIST_SPAN, span_of(key));
        span_filed++;
      end else begin
        if (from_walk) rule_error($sformatf("walked key %h is beyond the block of %h", key, origin));
        link(port, tenant, calendar, tcont, LIST_BLOCK, block_of(key));
        block_filed++;
      end
    endfunction

    // A T-CONT given back unserved goes to the head of the ready late list
    // whatever its key, and sets the base of an empty calendar first
    function void prepend_late(int port, int tenant, int tcont);
      if (empty(port, tenant, Ready)) begin
        base[port][tenant][Ready] = base_of(filed_key(port, tcont, Ready));
      end
      link(port, tenant, Ready, tcont, LIST_LATE, 0, 1'b1);
      late_prepends++;
    endfunction

    function bit in_late_list(int port, int tenant, int calendar, int tcont);
      return linked[port][tcont] && (node_tenant[port][tcont] == tenant) &&
          (node_calendar[port][tcont] == calendar) && (node_kind[port][tcont] == LIST_LATE);
    endfunction

    function bit unlink(int port, int tcont);
      int tenant;
      int calendar;
      int index;
      int where[$];
      if (!linked[port][tcont]) return 0;
      tenant   = node_tenant[port][tcont];
      calendar = node_calendar[port][tcont];
      index    = node_index[port][tcont];
      unique case (node_kind[port][tcont])
        LIST_BUCKET: begin
          where = bucket_list[port][tenant][calendar][index].find_first_index(entry)
              with (entry == tcont);
          if (where.size() != 0) bucket_list[port][tenant][calendar][index].delete(where[0]);
        end
        LIST_SPAN: begin
          where = span_list[port][tenant][calendar][index].find_first_index(entry)
              with (entry == tcont);
          if (where.size() != 0) span_list[port][tenant][calendar][index].delete(where[0]);
        end
        LIST_BLOCK: begin
          where = block_list[port][tenant][calendar][index].find_first_index(entry)
              with (entry == tcont);
          if (where.size() != 0) block_list[port][tenant][calendar][index].delete(where[0]);
        end
        default: begin
          where = late_list[port][tenant][calendar].find_first_index(entry) with (entry == tcont);
          if (where.size() != 0) late_list[port][tenant][calendar].delete(where[0]);
        end
      endcase
      if (where.size() == 0) rule_error($sformatf("node %0d of port %0d is in no list", tcont, port));
      linked[port][tcont] = 0;
      return 1;
    endfunction

    // Walk a span or block list: every entry is filed again against the
    // moved base, in list order
    function void walk(int port, int tenant, int calendar, list_kind_e kind, int index);
      int entries[$];
      if (kind == LIST_SPAN) begin
        entries = span_list[port][tenant][calendar][index];
        span_list[port][tenant][calendar][index].delete();
        span_walks++;
      end else begin
        entries = block_list[port][tenant][calendar][index];
        block_list[port][tenant][calendar][index].delete();
        block_walks++;
      end
      foreach (entries[entry]) begin
        linked[port][entries[entry]] = 0;
        place(port, tenant, calendar, entries[entry], 1);
        if (kind == LIST_SPAN && node_kind[port][entries[entry]] != LIST_BUCKET) begin
          rule_error($sformatf("span walk left node %0d out of the buckets", entries[entry]));
        end
        walked_entries++;
        cost_walked++;
      end
    endfunction

    // Look up the first entry. An occupied late list holds it and keeps the
    // base. Otherwise the base moves to the first occupied bucket of its
    // span, or else to the next occupied span list of its block, or else to
    // the next occupied block list, and a list reached that way is walked
    // and the lookup goes on from the moved base.
    function void normalize(int port, int tenant, int calendar);
      tag_t origin;
      bit   found;
      if (late_list[port][tenant][calendar].size() != 0) return;
      forever begin
        origin = base[port][tenant][calendar];
        for (int bucket = bucket_of(origin); bucket < BUCKETS; bucket++) begin
          if (bucket_list[port][tenant][calendar][bucket].size() != 0) begin
            base[port][tenant][calendar] = origin + (tag_t'(bucket - bucket_of(origin)) << BUCKET_SHIFT);
            return;
          end
        end
        for (int bucket = 0; bucket < bucket_of(origin); bucket++) begin
          if (bucket_list[port][tenant][calendar][bucket].size() != 0) begin
            rule_error($sformatf("bucket %0d is occupied behind base %h", bucket, origin));
          end
        end
        found = 0;
        for (int span = span_of(origin) + 1; span < Spans && !found; span++) begin
          if (span_list[port][tenant][calendar][span].size() != 0) begin
            base[port][tenant][calendar] = ((origin >> BlockShift) << BlockShift) |
                (tag_t'(span) << SpanShift);
            walk(port, tenant, calendar, LIST_SPAN, span);
            found = 1;
          end
        end
        if (found) continue;
        for (int span = 0; span <= span_of(origin); span++) begin
          if (span_list[port][tenant][calendar][span].size() != 0) begin
            rule_error($sformatf("span list %0d is occupied at or behind base %h", span, origin));
          end
        end
        for (int ahead = 1; ahead <= Blocks && !found; ahead++) begin
          if (block_list[port][tenant][calendar][(block_of(origin)+ahead)%Blocks].size() != 0) begin
            base[port][tenant][calendar] = ((origin >> BlockShift) + tag_t'(ahead)) << BlockShift;
            own_block_walks += int'(ahead == Blocks);
            walk(port, tenant, calendar, LIST_BLOCK, (block_of(origin) + ahead) % Blocks);
            found = 1;
          end
        end
        if (!found) return;
      end
    endfunction

    // =========================================================================
    // Operations
    // =========================================================================

    // An entry of a late list that is inserted again into the same calendar
    // of the same tenant keeps its place and takes the new keys
    function model_result_t insert(int port, int tenant, int tcont, tag_t key_start,
                                   tag_t key_finish, tag_t vtime, bit late = 1'b0);
      model_result_t result;
      int            calendar = (late || before_or_at(key_start, vtime)) ? Ready : Wait;
      bit            keep;
      keep = in_late_list(port, tenant, calendar, tcont);
      result.found             = keep || unlink(port, tcont);
      node_start[port][tcont]  = key_start;
      node_finish[port][tcont] = key_finish;
      if (keep) begin
        late_keeps++;
      end else if (late) begin
        prepend_late(port, tenant, tcont);
      end else begin
        place(port, tenant, calendar, tcont, 0);
      end
      result.tenant     = tenant;
      result.tcont      = tcont;
      result.key_start  = key_start;
      result.key_finish = key_finish;
      result.vtime      = vtime;
      return result;
    endfunction

    function model_result_t remove(int port, int tenant, int tcont, tag_t key_start,
                                   tag_t key_finish, tag_t vtime);
      model_result_t result;
      result.tenant     = tenant;
      result.tcont      = tcont;
      result.key_start  = key_start;
      result.key_finish = key_finish;
      result.vtime      = vtime;
      if (linked[port][tcont]) begin
        result.tenant     = node_tenant[port][tcont];
        result.key_start  = node_start[port][tcont];
        result.key_finish = node_finish[port][tcont];
      end
      result.found = unlink(port, tcont);
      return result;
    endfunction

    // The first entry is the late head, or else the head of the base bucket
    // once the base has moved
    function int first_entry(int port, int tenant, int calendar);
      normalize(port, tenant, calendar);
      if (empty(port, tenant, calendar)) return -1;
      if (late_list[port][tenant][calendar].size() != 0) begin
        return late_list[port][tenant][calendar][0];
      end
      return bucket_list[port][tenant][calendar][bucket_of(base[port][tenant][calendar])][0];
    endfunction

    function void take_first(int port, int tenant, int calendar, int tcont);
      int bucket = bucket_of(base[port][tenant][calendar]);
      if (late_list[port][tenant][calendar].size() != 0) begin
        void'(late_list[port][tenant][calendar].pop_front());
      end else begin
        void'(bucket_list[port][tenant][calendar][bucket].pop_front());
      end
      linked[port][tcont] = 0;
    endfunction

    function model_result_t select(int port, int tenant, tag_t vtime, bit may_raise);
      model_result_t result;
      int            head;
      forever begin
        head = first_entry(port, tenant, Wait);
        while (head >= 0 && before_or_at(
            node_start[port][head], vtime
        )) begin
          take_first(port, tenant, Wait, head);
          place(port, tenant, Ready, head, 0);
          wait_moves++;
          cost_moved++;
          head = first_entry(port, tenant, Wait);
        end
        if (may_raise && empty(port, tenant, Ready) && head >= 0) begin
          if (!before_or_at(node_start[port][head], vtime)) vtime = node_start[port][head];
          vtime_raises++;
          continue;
        end
        break;
      end
      result.tenant = tenant;
      head = first_entry(port, tenant, Ready);
      if (head < 0) begin
        result.found      = 0;
        result.tcont      = 0;
        result.key_start  = '0;
        result.key_finish = '0;
      end else begin
        take_first(port, tenant, Ready, head);
        result.found      = 1;
        result.tcont      = head;
        result.key_start  = node_start[port][head];
        result.key_finish = node_finish[port][head];
      end
      result.vtime = vtime;
      result.aside = 0;
      return result;
    endfunction

    // One pass of a select made with the budget spent. A found entry without
    // an allocation is set aside, and the caller selects again with the
    // virtual time of this answer.
    function model_result_t select_spent(int port, int tenant, tag_t vtime, bit may_raise);
      model_result_t result;
      result = select(port, tenant, vtime, may_raise);
      result.aside = result.found && !allocated[port][result.tcont];
      set_asides += int'(result.aside);
      cost_asides += int'(result.aside);
      return result;
    endfunction

  endclass

endpackage
