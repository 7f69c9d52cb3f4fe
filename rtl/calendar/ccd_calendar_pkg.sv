// =============================================================================
// ccd_calendar_pkg.sv
// Calendar node, list and pipeline types
// =============================================================================

package ccd_calendar_pkg;

  import ccd_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CALENDARS = 2;
  localparam int unsigned BASE_W = TAG_W - BUCKET_SHIFT;
  localparam int unsigned LISTS = BUCKETS + SPANS + BLOCKS + 1;
  localparam int unsigned LIST_DEPTH = TENANTS * CALENDARS * LISTS;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_IDX_W = BUCKET_IDX_W;

  // Fields of the base: bucket, span within the block, block number. The
  // block number keeps the top bit of the tag, which the list index drops.
  localparam int unsigned SPAN_LSB = BUCKET_IDX_W;
  localparam int unsigned BLOCK_LSB = BUCKET_IDX_W + SPAN_IDX_W;
  localparam int unsigned BLOCK_NUM_W = BASE_W - BLOCK_LSB;
  localparam int unsigned SPAN_SHIFT = BUCKET_SHIFT + SPAN_LSB;
  localparam int unsigned BLOCK_SHIFT = BUCKET_SHIFT + BLOCK_LSB;
  // Eight groups of the occupancy map, fewer below 16 buckets
  localparam int unsigned GROUPS = (BUCKETS >= 16) ? 8 : BUCKETS / 2;
  localparam int unsigned GROUP_W = BUCKETS / GROUPS;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_W);
  localparam int unsigned WHEEL_AHEAD = 3;
  localparam int unsigned QUEUE_DEPTH = 2;

  // ===========================================================================
  // Lists and nodes
  // ===========================================================================

  typedef enum logic {
    CAL_SEL_READY = 1'b0,
    CAL_SEL_WAIT  = 1'b1
  } cal_sel_e;

  typedef enum logic [1:0] {
    LIST_BUCKET = 2'd0,
    LIST_SPAN   = 2'd1,
    LIST_BLOCK  = 2'd2,
    LIST_LATE   = 2'd3
  } list_kind_e;

  // A late list has index zero
  typedef struct packed {
    list_kind_e            kind;
    logic [LIST_IDX_W-1:0] index;
  } list_t;

  typedef struct packed {
    logic               valid;
    logic [TCONT_W-1:0] index;
  } link_t;

  typedef struct packed {
    logic                linked;
    logic [TENANT_W-1:0] tenant;
    cal_sel_e            calendar;
    list_t               list;
    tag_t                key_start;
    tag_t                key_finish;
  } node_info_t;

  localparam int unsigned INFO_W = $bits(node_info_t);
  localparam int unsigned LINK_W = $bits(link_t);

  // Calendar registers of one tenant and calendar
  typedef struct packed {
    logic [BUCKETS-1:0] map;
    logic [SPANS-1:0]   spans;
    logic [BLOCKS-1:0]  blocks;
    logic               late;
    logic [BASE_W-1:0]  base;
  } cal_state_t;

  typedef cal_state_t [CALENDARS-1:0] tenant_state_t;

  // Occupancy bits of the lists of one calendar
  typedef struct packed {
    logic [BUCKETS-1:0] map;
    logic [SPANS-1:0]   spans;
    logic [BLOCKS-1:0]  blocks;
    logic               late;
  } list_mask_t;

  // Bucket lists first, then the span, block and late lists
  function automatic logic [LIST_ADDR_W-1:0] list_address(logic [TENANT_W-1:0] tenant,
                                                          cal_sel_e calendar, list_t list);
    logic [LIST_ADDR_W-1:0] address;
    unique case (list.kind)
      LIST_SPAN: begin
        address = LIST_ADDR_W'(TENANTS * CALENDARS * BUCKETS) +
            LIST_ADDR_W'({tenant, calendar, list.index[SPAN_IDX_W-1:0]});
      end
      LIST_BLOCK: begin
        address = LIST_ADDR_W'(TENANTS * CALENDARS * (BUCKETS + SPANS)) +
            LIST_ADDR_W'({tenant, calendar, list.index[BLOCK_IDX_W-1:0]});
      end
      LIST_LATE: begin
        address = LIST_ADDR_W'(TENANTS * CALENDARS * (BUCKETS + SPANS + BLOCKS)) +
            LIST_ADDR_W'({tenant, calendar});
      end
      default: begin
        address = LIST_ADDR_W'({tenant, calendar, list.index[BUCKET_IDX_W-1:0]});
      end
    endcase
    return address;
  endfunction

  localparam list_t LATE_LIST = '{kind: LIST_LATE, index: '0};

  // Occupancy bit of one list
  function automatic list_mask_t list_mask(list_t list);
    list_mask_t mask;
    mask = '0;
    unique case (list.kind)
      LIST_SPAN:  mask.spans[list.index[SPAN_IDX_W-1:0]] = 1'b1;
      LIST_BLOCK: mask.blocks[list.index[BLOCK_IDX_W-1:0]] = 1'b1;
      LIST_LATE:  mask.late = 1'b1;
      default:    mask.map[list.index[BUCKET_IDX_W-1:0]] = 1'b1;
    endcase
    return mask;
  endfunction

  // Occupancy of any list of a calendar
  function automatic logic calendar_occupied(cal_state_t state);
    logic unused_base;
    unused_base = ^state.base;
    return (|state.map) || (|state.spans) || (|state.blocks) || state.late;
  endfunction

  // Index of the lowest set bit, zero when none is set. Every list index fits
  // a bucket index, so narrower vectors are passed zero-extended and their
  // index is truncated.
  function automatic logic [BUCKET_IDX_W-1:0] first_set(logic [BUCKETS-1:0] bits);
    logic [BUCKET_IDX_W-1:0] index;
    index = '0;
    for (int position = BUCKETS - 1; position >= 0; position--) begin
      if (bits[position]) begin
        index = BUCKET_IDX_W'(position);
      end
    end
    return index;
  endfunction

  // Key by which a node is filed in a calendar
  function automatic tag_t filed_key(cal_sel_e calendar, tag_t key_start, tag_t key_finish);
    return (calendar == CAL_SEL_READY) ? key_finish : key_start;
  endfunction

  // ===========================================================================
  // RAM accesses
  // ===========================================================================

  localparam int unsigned INFO_CLIENTS = 3;
  localparam int unsigned PREV_CLIENTS = 5;
  localparam int unsigned NEXT_CLIENTS = 5;
  localparam int unsigned LIST_CLIENTS = 6;

  typedef struct packed {
    logic               enable;
    logic               write;
    logic [PORT_W-1:0]  port;
    logic [TCONT_W-1:0] address;
    node_info_t         data;
  } info_access_t;

  typedef struct packed {
    logic               enable;
    logic               write;
    logic [PORT_W-1:0]  port;
    logic [TCONT_W-1:0] address;
    link_t              data;
  } link_access_t;

  typedef struct packed {
    logic [TCONT_W-1:0] head;
    logic [TCONT_W-1:0] tail;
  } list_entry_t;

  localparam int unsigned LIST_W = $bits(list_entry_t);

  typedef struct packed {
    logic                   enable;
    logic                   write;
    logic [PORT_W-1:0]      port;
    logic [LIST_ADDR_W-1:0] address;
    list_entry_t            data;
  } list_access_t;

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  typedef enum logic [2:0] {
    UOP_INSERT    = 3'd0,
    UOP_REMOVE    = 3'd1,
    UOP_START     = 3'd2,
    UOP_NORMALIZE = 3'd3,
    UOP_WALK      = 3'd4,
    UOP_MOVE      = 3'd5,
    UOP_POP       = 3'd6,
    UOP_EMPTY     = 3'd7
  } uop_e;

  // One operation of one port turn. A pop or empty answer with wait_check
  // set first checks the head of wait_list, the first wait list, and moves
  // that entry instead when it is due. A pop with spent set answers an entry without an
  // allocation as set aside, and the select goes on. An insert with late set
  // puts its node at the head of the ready late list.
  typedef struct packed {
    uop_e                    kind;
    cal_op_e                 op;
    logic [PORT_W-1:0]       port;
    logic [TENANT_W-1:0]     tenant;
    logic [TCONT_W-1:0]      node;
    logic                    node_valid;
    cal_sel_e                calendar;
    logic                    from_map;
    logic                    wait_check;
    list_t                   wait_list;
    logic [BASE_W-1:0]       base;
    logic                    may_raise;
    logic                    spent;
    logic                    late;
    tag_t                    key_start;
    tag_t                    key_finish;
    tag_t                    vtime;
  } uop_t;

  // Request queued for the issue cycle of its port
  typedef struct packed {
    cal_req_t request;
    logic     may_raise;
  } held_t;

  // Calendar register update, applied at the end of stage 4
  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic                clear;
    logic [TENANT_W-1:0] clear_tenant;
    cal_sel_e            clear_calendar;
    list_t               clear_list;
    logic                set;
    logic                base_write;
    logic [TENANT_W-1:0] target_tenant;
    cal_sel_e            target_calendar;
    list_t               target_list;
    logic [BASE_W-1:0]   target_base;
    logic                rebase;
    cal_sel_e            rebase_calendar;
    logic [BASE_W-1:0]   rebase_base;
  } state_update_t;

  // Unlink result handed to the link stages
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [TCONT_W-1:0]  node;
    logic                remove;
    logic                insert;
    logic                emptied;
    logic                was_head;
    logic                was_tail;
    logic [TCONT_W-1:0]  prev_index;
    logic [TCONT_W-1:0]  next_index;
    logic                merge;
    logic                prepend;
    logic                keep;
    logic                rewrite_old;
    logic                old_held;
    list_entry_t         old_entry;
    logic [TENANT_W-1:0] old_tenant;
    cal_sel_e            old_calendar;
    list_t               old_list;
    logic [TENANT_W-1:0] target_tenant;
    cal_sel_e            target_calendar;
    list_t               target_list;
    logic                target_occupied;
    logic                base_write;
    logic [BASE_W-1:0]   base;
    logic                rebase;
    cal_sel_e            rebase_calendar;
    logic [BASE_W-1:0]   rebase_base;
    logic                late_unlink;
    node_info_t          info;
    logic                respond;
    cal_resp_t           response;
  } link_stage_t;

  // Select context update from the pipeline
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic               walk_write;
    logic               walk_active;
    cal_sel_e           walk_calendar;
    logic [TCONT_W-1:0] cursor;
    logic               vtime_write;
    tag_t               vtime;
    logic               wait_done;
    logic               finish;
    logic               restart;
  } select_update_t;

endpackage
