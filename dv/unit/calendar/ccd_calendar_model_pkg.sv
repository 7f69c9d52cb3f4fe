// =============================================================================
// ccd_calendar_model_pkg.sv
// Behavioural model of the ready and wait calendars
// =============================================================================

package ccd_calendar_model_pkg;

  import ccd_pkg::*;

  localparam int Ready = 0;
  localparam int Wait = 1;
  localparam int Horizon = BUCKETS << BUCKET_SHIFT;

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

    bit   linked         [PORTS][ TCONTS];
    int   node_tenant    [PORTS][ TCONTS];
    int   node_calendar  [PORTS][ TCONTS];
    tag_t node_start     [PORTS][ TCONTS];
    tag_t node_finish    [PORTS][ TCONTS];
    tag_t base           [PORTS][TENANTS] [2];
    int   bucket_list    [PORTS][TENANTS] [2] [BUCKETS] [$];
    int   overflow_list  [PORTS][TENANTS] [2] [      $];
    int   late_list      [PORTS][TENANTS] [2] [      $];
    bit   allocated      [PORTS][ TCONTS];

    // Statistics of what the stream reached
    int   overflow_filed;
    int   late_filed;
    int   late_walk_filed;
    int   late_prepends;
    int   late_keeps;
    int   walk_returns;
    int   wait_moves;
    int   vtime_raises;
    int   set_asides;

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

    function tag_t filed_key(int port, int tcont, int calendar);
      return (calendar == Ready) ? node_finish[port][tcont] : node_start[port][tcont];
    endfunction

    function bit empty(int port, int tenant, int calendar);
      if (overflow_list[port][tenant][calendar].size() != 0) return 0;
      if (late_list[port][tenant][calendar].size() != 0) return 0;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if (bucket_list[port][tenant][calendar][bucket].size() != 0) return 0;
      end
      return 1;
    endfunction

    function bit occupied(int port, int tenant);
      return !empty(port, tenant, Ready) || !empty(port, tenant, Wait);
    endfunction

    // =========================================================================
    // Calendar
    // =========================================================================

    // Place a node by its key relative to the base
    function void place(int port, int tenant, int calendar, int tcont, bit from_walk);
      tag_t key = filed_key(port, tcont, calendar);
      int   distance;
      if (!from_walk && empty(port, tenant, calendar)) begin
        base[port][tenant][calendar] = base_of(key);
      end
      distance = signed_distance(key, base[port][tenant][calendar]);
      if (distance < 0) begin
        late_list[port][tenant][calendar].push_back(tcont);
        late_filed++;
        late_walk_filed += int'(from_walk);
      end else if (distance >= Horizon) begin
        overflow_list[port][tenant][calendar].push_back(tcont);
        overflow_filed++;
      end else begin
        bucket_list[port][tenant][calendar][bucket_of(key)].push_back(tcont);
      end
      linked[port][tcont]        = 1;
      node_tenant[port][tcont]   = tenant;
      node_calendar[port][tcont] = calendar;
    endfunction

    // A T-CONT given back unserved goes to the head of the ready late list
    // whatever its key, and sets the base of an empty calendar first
    function void prepend_late(int port, int tenant, int tcont);
      if (empty(port, tenant, Ready)) begin
        base[port][tenant][Ready] = base_of(filed_key(port, tcont, Ready));
      end
      late_list[port][tenant][Ready].push_front(tcont);
      late_prepends++;
      linked[port][tcont]        = 1;
      node_tenant[port][tcont]   = tenant;
      node_calendar[port][tcont] = Ready;
    endfunction

    function bit in_late_list(int port, int tenant, int calendar, int tcont);
      int where[$];
      where = late_list[port][tenant][calendar].find_first_index(entry) with (entry == tcont);
      return where.size() != 0;
    endfunction

    function bit unlink(int port, int tcont);
      int tenant;
      int calendar;
      int where[$];
      if (!linked[port][tcont]) return 0;
      tenant = node_tenant[port][tcont];
      calendar = node_calendar[port][tcont];
      where = overflow_list[port][tenant][calendar].find_first_index(entry) with (entry == tcont);
      if (where.size() != 0) begin
        overflow_list[port][tenant][calendar].delete(where[0]);
      end else begin
        where = late_list[port][tenant][calendar].find_first_index(entry) with (entry == tcont);
        if (where.size() != 0) late_list[port][tenant][calendar].delete(where[0]);
      end
      for (int bucket = 0; bucket < BUCKETS && where.size() == 0; bucket++) begin
        where = bucket_list[port][tenant][calendar][bucket].find_first_index(entry)
            with (entry == tcont);
        if (where.size() != 0) bucket_list[port][tenant][calendar][bucket].delete(where[0]);
      end
      linked[port][tcont] = 0;
      return 1;
    endfunction

    // Find the first entry: move the base, then bring overflow entries in.
    // An occupied late list holds the first entry and keeps the base.
    function void normalize(int port, int tenant, int calendar);
      int first;
      bit moved;
      int kept[$];
      int previous[$];
      tag_t key;
      if (late_list[port][tenant][calendar].size() != 0) return;
      first = bucket_of(base[port][tenant][calendar]);
      if (bucket_list[port][tenant][calendar][first].size() != 0) return;
      moved = 0;
      for (int step = 1; step < BUCKETS; step++) begin
        if (bucket_list[port][tenant][calendar][(first+step)%BUCKETS].size() != 0) begin
          base[port][tenant][calendar] += tag_t'(step) << BUCKET_SHIFT;
          moved = 1;
          break;
        end
      end
      if (!moved) begin
        if (overflow_list[port][tenant][calendar].size() == 0) return;
        base[port][tenant][calendar] =
            base_of(filed_key(port, overflow_list[port][tenant][calendar][0], calendar));
      end
      previous = overflow_list[port][tenant][calendar];
      overflow_list[port][tenant][calendar].delete();
      foreach (previous[index]) begin
        key = filed_key(port, previous[index], calendar);
        if (signed_distance(key, base[port][tenant][calendar]) >= Horizon) begin
          kept.push_back(previous[index]);
        end else begin
          place(port, tenant, calendar, previous[index], 1);
          walk_returns++;
        end
      end
      overflow_list[port][tenant][calendar] = kept;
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
      keep = linked[port][tcont] && (node_tenant[port][tcont] == tenant) &&
          (node_calendar[port][tcont] == calendar) && in_late_list(port, tenant, calendar, tcont);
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
      return result;
    endfunction

  endclass

endpackage
