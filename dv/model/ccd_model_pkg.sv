// =============================================================================
// ccd_model_pkg.sv
// Transaction-level reference model of the DBA engine
// =============================================================================

package ccd_model_pkg;

  import ccd_pkg::*;

  typedef struct {grant_rec_t rec;} model_rec_t;

  typedef ccd_gps_pkg::ccd_gps ccd_gps;

  // ===========================================================================
  // Constants and records
  // ===========================================================================

  // Signed copies, so that comparisons with negative word counts stay signed
  localparam int MinGrant = MIN_GRANT;
  localparam int FrameWords = FRAME_WORDS;
  localparam int MaxRecords = MAX_RECORDS;
  localparam int SplitSlack = SPLIT_SLACK;
  localparam int HintAhead = HINT_AHEAD;

  localparam int HintTimely = 0;
  localparam int HintLate = 1;
  localparam int HintDropped = 2;

  localparam int CalReady = 0;
  localparam int CalWait = 1;
  localparam int Calendars = 2 * TENANTS;

  // Buckets of one span, span lists of one block, block lists, late list
  localparam int SpanShift = BUCKET_SHIFT + BUCKET_IDX_W;
  localparam int SpanIndexBits = 5;
  localparam int Spans = 1 << SpanIndexBits;
  localparam int BlockShift = SpanShift + SpanIndexBits;
  localparam int BlockIndexBits = 4;
  localparam int Blocks = 1 << BlockIndexBits;
  localparam int SpanList = BUCKETS;
  localparam int BlockList = SpanList + Spans;
  localparam int LateList = BlockList + Blocks;
  localparam int CalLists = LateList + 1;
  localparam int TagOne = 1 << TAG_FRAC;

  localparam int HistSlots = 8;
  localparam int StatRows = TENANTS + 1;
  localparam int Saturate24 = (1 << 24) - 1;

  typedef enum int {
    PLACE_NONE,
    PLACE_READY,
    PLACE_WAIT,
    PLACE_CURRENT,
    PLACE_NEXT,
    PLACE_ASIDE
  } place_e;

  typedef struct {
    int          value;
    logic [15:0] frame;
    logic [15:0] stamp;
    longint      seq;
  } report_entry_t;

  typedef struct {
    // ingest
    int          occ;
    logic [15:0] report_frame;
    bit          report_valid;
    int          acc;
    logic [15:0] move_frame;
    bit          move_held;
    int          est;
    int          age;
    longint      occ_seq;
    longint      count_seq;
    // recorded values
    int          rec_onu;
    int          rec_tenant;
    int          rec_weight_na;
    int          rec_weight_be;
    // buckets
    int          ba;
    int          bn;
    int          bb;
    int          gp;
    int          np;
    // scheduler
    tag_t        s;
    tag_t        f;
    int          na;
    int          be;
    place_e      place;
    int          weight_in;
    int          cal;
    int          cal_list;
    tag_t        cal_key;
    // last build
    int          demand;
    int          guaranteed;
    int          surplus;
    int          offer_na;
    int          offer_be;
  } tcont_state_t;

  // Phase that an overrun cut, and the work of the cut build that took effect
  typedef enum int {
    CUT_NONE,
    CUT_BOUNDARY,
    CUT_PASS,
    CUT_CAPACITY,
    CUT_SURPLUS,
    CUT_PACKING
  } cut_phase_e;

  typedef struct {
    cut_phase_e phase;
    bit         decided;
    int         visits;
    int         dispatches;
    int         takes;
  } cut_t;

  typedef struct {
    int          region_start;
    int          region_end;
    int          payload_start;
    int          words;
    int          tcont;
    int          alloc_id;
    int          profile;
    grant_kind_e kind;
  } region_entry_t;

  // ===========================================================================
  // Tag increment
  // ===========================================================================

  function automatic tag_t tag_inc(int q, int weight);
    int bits;
    int shift;
    longint unsigned product;
    if (weight <= 0 || q <= 0) return '0;
    bits = $clog2(weight + 1);
    shift = (bits > 10) ? bits - 10 : 0;
    product = longint'(q) * longint'(recip_value(weight >> shift));
    return tag_t'(product >> (8 + shift));
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic frame_le(logic [15:0] a, logic [15:0] b);
    return !frame_before(b, a);
  endfunction

  // Entries of an indirect table, zero for no such table
  function automatic int table_rows(int tbl);
    case (tbl)
      int'(TABLE_TCONT):      return TCONTS;
      int'(TABLE_ONU):        return ONUS;
      int'(TABLE_TENANT):     return TENANTS;
      int'(TABLE_PROFILE):    return PROFILES;
      int'(TABLE_PLACEMENT):  return PLACEMENTS;
      int'(TABLE_PORT):       return 1;
      int'(TABLE_STATS_LIVE): return StatRows;
      int'(TABLE_STATS_SNAP): return StatRows;
      default:                return 0;
    endcase
  endfunction

  function automatic bit table_writable(int tbl);
    return tbl >= int'(TABLE_TCONT) && tbl <= int'(TABLE_PORT);
  endfunction

  // ===========================================================================
  // Build state of one port
  // ===========================================================================

  // Everything a build changes.  A copy is kept at each sync so that the build
  // can be run again when the grant history of the frame it read is corrected
  // after an overrun.
  class ccd_model_state;

    tcont_state_t tc[TCONTS];

    // tenant level
    tag_t vtime;
    tag_t start_tag[TENANTS];
    int start_rest[TENANTS];
    int tokens[TENANTS];
    int min_left[TENANTS];
    bit sit_out[TENANTS];
    bit tokens_low[TENANTS];

    // T-CONT level
    tag_t tenant_vtime[TENANTS];
    int weight_sum[TENANTS];
    int current[TENANTS];
    int round_left[TENANTS];
    int round_weight[TENANTS];
    int served[TENANTS];
    int next[TENANTS];
    int aside[TENANTS][$];

    // T-CONTs the last close put back at the head of the late list, in the
    // order they then stand, set-asides first
    int filed_late[TENANTS][$];
    int filed_aside[TENANTS];

    // calendars, index 2 * tenant + kind
    tag_t cal_base[Calendars];
    int cal_count[Calendars];
    int cal_q[Calendars * CalLists][$];

    int visit_start;

    // build counters
    int frames;
    int stale;
    int quiet_placed;
    int quiet_deferred;
    int granted[TENANTS];
    int surplus_total[TENANTS];
    int unmet[TENANTS];
    int starved[TENANTS];

    // scheduler events, counted for the tests that must reach them
    int ev_overflow;
    int ev_span_move;
    int ev_block_wrap;
    int ev_tag_wrap;
    int ev_aside;
    int ev_dispatch;
    int ev_clamp;
    int ev_kept;
    int ev_hold;
    int ev_budget_short;
    int ev_sit_out;
    int ev_walk_moves;
    int ev_walk_steps;
    int ev_walk_longest;
    int ev_walk_select;
    int ev_move_select;
    int ev_block;

    // walks of the last build, and the most entries one select walked in it
    int last_walk_moves;
    int last_walk_steps;
    int last_walk_select;

    // most wait-to-ready moves of one select in the last build, and the
    // entries that select walked
    int last_move_select;
    int last_move_walk;

    // set-asides, holds and the T-CONTs kept at the last hold, by tenant
    int aside_tenant[TENANTS];
    int hold_tenant[TENANTS];
    int hold_left[TENANTS];

    // last build
    int last_surplus[TENANTS];
    int last_capacity;
    int last_budget;
    int last_dispatches;
    int last_takes;
    int last_hmax;
    int errors;

    function new();
      foreach (tc[i]) begin
        tc[i] = '{
            default: 0,
            report_frame: '0,
            move_frame: '0,
            move_held: 1'b0,
            s: '0,
            f: '0,
            cal_key: '0,
            place: PLACE_NONE,
            cal: -1,
            cal_list: -1
        };
      end
      vtime = '0;
      foreach (start_tag[t]) begin
        start_tag[t]     = '0;
        start_rest[t]    = 0;
        tokens[t]        = 0;
        min_left[t]      = 0;
        sit_out[t]       = 1'b0;
        tokens_low[t]    = 1'b1;
        tenant_vtime[t]  = '0;
        weight_sum[t]    = 0;
        current[t]       = -1;
        round_left[t]    = 0;
        round_weight[t]  = 0;
        served[t]        = 0;
        next[t]          = -1;
        granted[t]       = 0;
        surplus_total[t] = 0;
        unmet[t]         = 0;
        starved[t]       = 0;
        last_surplus[t]  = 0;
        aside_tenant[t]  = 0;
        hold_tenant[t]   = 0;
        hold_left[t]     = 0;
        filed_aside[t]   = 0;
      end
      foreach (cal_base[c]) begin
        cal_base[c]  = '0;
        cal_count[c] = 0;
      end
      visit_start     = 0;
      frames          = 0;
      stale           = 0;
      quiet_placed    = 0;
      quiet_deferred  = 0;
      ev_overflow     = 0;
      ev_span_move    = 0;
      ev_block_wrap   = 0;
      ev_tag_wrap     = 0;
      ev_aside        = 0;
      ev_dispatch     = 0;
      ev_clamp        = 0;
      ev_kept         = 0;
      ev_hold         = 0;
      ev_budget_short = 0;
      ev_sit_out      = 0;
      ev_walk_moves   = 0;
      ev_walk_steps   = 0;
      ev_walk_longest = 0;
      ev_walk_select  = 0;
      ev_move_select  = 0;
      ev_block        = 0;
      last_walk_moves  = 0;
      last_walk_steps  = 0;
      last_walk_select = 0;
      last_move_select = 0;
      last_move_walk   = 0;
      last_capacity   = 0;
      last_budget     = 0;
      last_dispatches = 0;
      last_takes      = 0;
      last_hmax       = 0;
      errors          = 0;
    endfunction

  endclass

  `include "ccd_model_calendar.svh"
  `include "ccd_model_port.svh"

  // ===========================================================================
  // Model of the block
  // ===========================================================================

  // Calls must come in bus and stream order.  A transfer in the cycle of a
  // sync of its port carries the old count and is passed before sync().
  class ccd_model;

    ccd_model_port port_model[PORTS];
    local bit init_is_done;
    local int irq_global;
    local int qw_frame_value;
    local int qw_length_value;
    local int qw_alloc_value;

    function new();
      foreach (port_model[p]) port_model[p] = new(p);
      reset();
    endfunction

    function void reset();
      foreach (port_model[p]) port_model[p].reset();
      init_is_done    = 1'b0;
      irq_global      = 0;
      qw_frame_value  = 0;
      qw_length_value = 0;
      qw_alloc_value  = 0;
    endfunction

    local function bit port_ok(int port);
      return port >= 0 && port < PORTS;
    endfunction

    // -------------------------------------------------------------------------
    // Host
    // -------------------------------------------------------------------------

    // Codes go in the order BUSY, BAD_TABLE, BAD_INDEX, BAD_VALUE.  A port
    // outside the block is an index error.
    function result_e ind_write(int port, int tbl, int index, logic [31:0] data[4]);
      result_e res;
      if (!init_is_done) res = RESULT_BUSY;
      else if (port_ok(port)) res = port_model[port].write_entry(tbl, index, data);
      else if (!table_writable(tbl)) res = RESULT_BAD_TABLE;
      else res = RESULT_BAD_INDEX;
      if (res != RESULT_OK) irq_global |= 1 << IRQ_REFUSED;
      return res;
    endfunction

    function void ind_read(int port, int tbl, int index, bit active, output logic [31:0] data[4],
                           output result_e res);
      foreach (data[w]) data[w] = '0;
      if (!init_is_done) res = RESULT_BUSY;
      else if (port_ok(port)) port_model[port].read_entry(tbl, index, active, data, res);
      else if (table_rows(tbl) == 0) res = RESULT_BAD_TABLE;
      else res = RESULT_BAD_INDEX;
      if (res != RESULT_OK) irq_global |= 1 << IRQ_REFUSED;
    endfunction

    function result_e command(int port, cmd_op_e op, int stamp);
      result_e res;
      if (op != CMD_COMMIT && op != CMD_DISCARD && op != CMD_QUIET) res = RESULT_BAD_VALUE;
      else if (!init_is_done) res = RESULT_BUSY;
      else if (!port_ok(port)) res = RESULT_BAD_INDEX;
      else if (op == CMD_QUIET)
        res = port_model[port].quiet_request(
            qw_frame_value, qw_length_value, qw_alloc_value, stamp
        );
      else res = port_model[port].host_command(op, stamp);
      if (res != RESULT_OK) irq_global |= 1 << IRQ_REFUSED;
      return res;
    endfunction

    function void qw_set(int frame, int length, int alloc_id);
      qw_frame_value  = frame & 16'hFFFF;
      qw_length_value = length & 16'hFFFF;
      qw_alloc_value  = alloc_id & 14'h3FFF;
    endfunction

    function void copy_done(int port);
      if (port_ok(port)) port_model[port].copy_busy = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Input streams
    // -------------------------------------------------------------------------

    function void report(int port, logic [63:0] tdata, int stamp);
      if (port_ok(port)) port_model[port].report(tdata, stamp);
    endfunction

    function int hint(int port, logic [63:0] tdata, int stamp);
      if (!port_ok(port)) return HintDropped;
      return port_model[port].hint(tdata, stamp);
    endfunction

    // -------------------------------------------------------------------------
    // Frames
    // -------------------------------------------------------------------------

    function void sync(int port);
      if (port_ok(port)) port_model[port].sync(init_is_done);
    endfunction

    function void init_done();
      init_is_done = 1'b1;
      irq_global |= 1 << IRQ_INIT_DONE;
    endfunction

    function void predicted_map(int port, output grant_rec_t recs[$], output int frame);
      recs.delete();
      frame = -1;
      if (port_ok(port)) port_model[port].predicted_map(recs, frame);
    endfunction

    // A build cut before its packing phase is run again from the copy taken
    // at its sync, up to the point the cut gives, and so is the build after it
    function void replay_cut(int port, cut_t cut);
      if (port_ok(port)) port_model[port].replay_cut(cut);
    endfunction

    // Dispatches and takes of step 3 that the build before the last sync
    // made, as the model has it before any replay
    function void build_counts(int port, output int dispatches, output int takes);
      dispatches = 0;
      takes      = 0;
      if (!port_ok(port) || port_model[port].saved == null) return;
      dispatches = port_model[port].saved.last_dispatches;
      takes      = port_model[port].saved.last_takes;
    endfunction

    function int replays(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].replays;
    endfunction

    // A map closed by an abort record must be passed here before the next
    // sync of its port and before predicted_map() of the following frame, so
    // that the build which read its history is run again.
    function void sent_map(int port, int frame, grant_rec_t recs[$]);
      if (port_ok(port)) port_model[port].sent_map(frame, recs);
    endfunction

    // -------------------------------------------------------------------------
    // Status
    // -------------------------------------------------------------------------

    function int irq_status();
      int value;
      value = irq_global;
      foreach (port_model[p]) value |= port_model[p].irq;
      return value;
    endfunction

    function void irq_clear(int mask);
      irq_global &= ~mask;
      foreach (port_model[p]) port_model[p].irq &= ~mask;
    endfunction

    function int status();
      int value;
      value = int'(init_is_done);
      foreach (port_model[p]) begin
        value |= int'(port_model[p].commit_pending) << (8 + p);
        value |= int'(port_model[p].copy_busy) << (16 + p);
        value |= int'(port_model[p].qw_pending) << (24 + p);
      end
      return value;
    endfunction

    function int port_flags(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].flags;
    endfunction

    function int frame_count(int port);
      if (!port_ok(port)) return 0;
      return int'(port_model[port].frame_count);
    endfunction

    function void stats(int port, bit snapshot, int index, output logic [31:0] data[4]);
      foreach (data[w]) data[w] = '0;
      if (port_ok(port) && index >= 0 && index < StatRows)
        port_model[port].stats_row(snapshot, index, data);
    endfunction

    function int build_count(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].builds;
    endfunction

    function int errors();
      int count;
      count = 0;
      foreach (port_model[p]) count += port_model[p].st.errors + port_model[p].host_errors;
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Introspection
    // -------------------------------------------------------------------------

    function int tenant_of(int port, int tcont);
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return -1;
      return int'(port_model[port].active_tcont(tcont).tenant);
    endfunction

    function int demand_bound(int port, int tcont);
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return 0;
      return port_model[port].st.tc[tcont].demand + int'(port_model[port].active_tcont(
          tcont
      ).fixed);
    endfunction

    function int guaranteed_words(int port, int tcont);
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return 0;
      return port_model[port].st.tc[tcont].guaranteed;
    endfunction

    function int surplus_words(int port, int tenant);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return 0;
      return port_model[port].st.last_surplus[tenant];
    endfunction

    function int hmax(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].hmax_of(port_model[port].active);
    endfunction

    function int capacity(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].st.last_capacity;
    endfunction

    function int budget(int port);
      if (!port_ok(port)) return 0;
      return port_model[port].st.last_budget;
    endfunction

    function int tcont_surplus(int port, int tcont);
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return 0;
      return port_model[port].st.tc[tcont].surplus;
    endfunction

    // Surplus demand NA and BE of the last pass
    function void surplus_offer(int port, int tcont, output int na, output int be);
      na = 0;
      be = 0;
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return;
      na = port_model[port].st.tc[tcont].offer_na;
      be = port_model[port].st.tc[tcont].offer_be;
    endfunction

    // Scheduler events since reset: overflow (insertions into a span or a
    // block list) and block (into a block list), span_move (base moves into
    // another span), block_wrap (base moves to a block list whose index is at
    // or below that of the base's block), tag_wrap, aside, dispatch, clamp, hold, sit_out, kept (a
    // pass reinsert left in its place in a late list), walk (span and block
    // lists walked) and walk_step (entries those walks moved), walk_longest,
    // the longest list walked, walk_select, the most entries walked by one
    // select, and move_select, the most entries one select moved from the
    // wait calendar to the ready calendar
    function int events(int port, string name);
      if (!port_ok(port)) return 0;
      case (name)
        "overflow":     return port_model[port].st.ev_overflow;
        "block":        return port_model[port].st.ev_block;
        "walk_select":  return port_model[port].st.ev_walk_select;
        "move_select":  return port_model[port].st.ev_move_select;
        "span_move":    return port_model[port].st.ev_span_move;
        "block_wrap":   return port_model[port].st.ev_block_wrap;
        "tag_wrap":     return port_model[port].st.ev_tag_wrap;
        "aside":        return port_model[port].st.ev_aside;
        "dispatch":     return port_model[port].st.ev_dispatch;
        "clamp":        return port_model[port].st.ev_clamp;
        "kept":         return port_model[port].st.ev_kept;
        "hold":         return port_model[port].st.ev_hold;
        "budget_short": return port_model[port].st.ev_budget_short;
        "sit_out":      return port_model[port].st.ev_sit_out;
        "walk":         return port_model[port].st.ev_walk_moves;
        "walk_step":    return port_model[port].st.ev_walk_steps;
        "walk_longest": return port_model[port].st.ev_walk_longest;
        default:        $fatal(1, "model: no event named %s", name);
      endcase
      return 0;
    endfunction

    // Walks of the last build of a port: lists walked, entries walked and the
    // most entries walked by one select
    function void build_walks(int port, output int moves, output int steps, output int most);
      moves = 0;
      steps = 0;
      most  = 0;
      if (!port_ok(port)) return;
      moves = port_model[port].st.last_walk_moves;
      steps = port_model[port].st.last_walk_steps;
      most  = port_model[port].st.last_walk_select;
    endfunction

    // Wait-to-ready moves of the last build of a port: the most entries one
    // select moved, and the entries walked by the first select that moved them
    function void build_moves(int port, output int most, output int walked);
      most   = 0;
      walked = 0;
      if (!port_ok(port)) return;
      most   = port_model[port].st.last_move_select;
      walked = port_model[port].st.last_move_walk;
    endfunction

    // Entries of the span and block lists of a tenant's ready or wait calendar
    function int overflow_entries(int port, int tenant, int kind);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return 0;
      return cal_overflow_size(port_model[port].st, 2 * tenant + kind);
    endfunction

    // Events of one tenant since reset: aside, hold, and held, the T-CONTs
    // left in its calendars or as its next T-CONT at its last hold
    function int tenant_events(int port, int tenant, string name);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return 0;
      case (name)
        "aside": return port_model[port].st.aside_tenant[tenant];
        "hold":  return port_model[port].st.hold_tenant[tenant];
        "held":  return port_model[port].st.hold_left[tenant];
        default: $fatal(1, "model: no tenant event named %s", name);
      endcase
      return 0;
    endfunction

    // T-CONTs the last close of a port put back at the head of a tenant's
    // late list, in the order they then stand there, and how many of them
    // were set aside
    function void tenant_filed(int port, int tenant, output int tconts[$], output int asides);
      tconts.delete();
      asides = 0;
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return;
      tconts = port_model[port].st.filed_late[tenant];
      asides = port_model[port].st.filed_aside[tenant];
    endfunction

    // T-CONTs of a tenant held by the scheduler, in a calendar, current or next
    function int tenant_queued(int port, int tenant);
      int count;
      count = 0;
      if (!port_ok(port)) return 0;
      for (int i = 0; i < TCONTS; i++) begin
        if (int'(port_model[port].active_tcont(i).tenant) != tenant) continue;
        if (port_model[port].st.tc[i].place != PLACE_NONE) count++;
      end
      return count;
    endfunction

    // Tenant start tag ahead of the port virtual time, in tag units
    function longint tenant_lead(int port, int tenant);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return 0;
      return longint'($signed(port_model[port].st.start_tag[tenant] - port_model[port].st.vtime));
    endfunction

    // T-CONT finish tag f[i] and tenant virtual time v[t]
    function tag_t tcont_finish(int port, int tcont);
      if (!port_ok(port) || tcont < 0 || tcont >= TCONTS) return '0;
      return port_model[port].st.tc[tcont].f;
    endfunction

    function tag_t tenant_virtual_time(int port, int tenant);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return '0;
      return port_model[port].st.tenant_vtime[tenant];
    endfunction

    // Tenant charge remainder r[t]
    function int tenant_remainder(int port, int tenant);
      if (!port_ok(port) || tenant < 0 || tenant >= TENANTS) return 0;
      return port_model[port].st.start_rest[tenant];
    endfunction

  endclass

endpackage
