// ============================================================================
// ccd_pkg.sv  Shared widths, records, table entries and states
// ============================================================================

package ccd_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PORTS        = 8;
  localparam int unsigned TCONTS       = 1024;
  localparam int unsigned ONUS         = 256;
  localparam int unsigned TENANTS      = 16;
  localparam int unsigned PROFILES     = 4;
  localparam int unsigned PLACEMENTS   = 16;
  localparam int unsigned FRAME_WORDS  = 38880;
  localparam int unsigned MIN_GRANT    = 16;
  localparam int unsigned MAX_RECORDS  = 256;
  localparam int unsigned DEADLINE     = 34000;
  localparam int unsigned HINT_AHEAD   = 4;
  localparam int unsigned HISTORY      = 4;
  localparam int unsigned SPLIT_SLACK  = 31;

  localparam int unsigned PORT_W       = 3;
  localparam int unsigned TCONT_W      = 10;
  localparam int unsigned TCONT_IN_W   = 12;
  localparam int unsigned ONU_W        = 8;
  localparam int unsigned TENANT_W     = 4;
  localparam int unsigned PROFILE_W    = 2;
  localparam int unsigned PLACE_W      = 4;
  localparam int unsigned FRAME_W      = 16;
  localparam int unsigned WORD_W       = 16;
  localparam int unsigned ALLOC_ID_W   = 14;
  localparam int unsigned OVERHEAD_W   = 8;
  localparam int unsigned WEIGHT_W     = 6;
  localparam int unsigned WEIGHT_VAL_W = 7;
  localparam int unsigned OCC_W        = 24;
  localparam int unsigned BUCKET_W     = 17;
  localparam int unsigned SURPLUS_W    = 17;
  localparam int unsigned WSUM_W       = 17;
  localparam int unsigned AGE_W        = 8;
  localparam int unsigned RECORD_CNT_W = 9;
  localparam int unsigned CAP_W        = 17;
  localparam int unsigned STAT_W       = 32;

  // ==========================================================================
  // Scheduling arithmetic
  // ==========================================================================

  localparam int unsigned TAG_W        = 32;
  localparam int unsigned TAG_FRAC     = 12;
  localparam int unsigned BUCKET_SHIFT = 16;
  localparam int unsigned BUCKETS      = 64;
  localparam int unsigned BUCKET_IDX_W = 6;
  localparam int unsigned SPANS        = 32;
  localparam int unsigned SPAN_IDX_W   = 5;
  localparam int unsigned BLOCKS       = 16;
  localparam int unsigned BLOCK_IDX_W  = 4;
  localparam int unsigned RECIP_W      = 21;
  localparam int unsigned RECIP_N      = 1024;
  localparam int unsigned RECIP_IN_W   = 10;

  typedef logic [TAG_W-1:0] tag_t;

  // Wrap-safe order: a is at or before b
  function automatic logic tag_le(tag_t a, tag_t b);
    tag_t diff;
    diff = b - a;
    return ~diff[TAG_W-1];
  endfunction

  function automatic tag_t tag_max(tag_t a, tag_t b);
    return tag_le(b, a) ? a : b;
  endfunction

  function automatic tag_t tag_min(tag_t a, tag_t b);
    return tag_le(a, b) ? a : b;
  endfunction

  // Reciprocal table entry, round(2^20 / n); constant use only
  function automatic logic [RECIP_W-1:0] recip_value(int unsigned n);
    if (n == 0) return '0;
    return RECIP_W'(((1 << 20) + (n / 2)) / n);
  endfunction

  // Frame numbers compare on their signed 16-bit difference
  function automatic logic frame_before(logic [FRAME_W-1:0] a, logic [FRAME_W-1:0] b);
    logic [FRAME_W-1:0] diff;
    diff = a - b;
    return diff[FRAME_W-1];
  endfunction

  // ==========================================================================
  // Input records
  // ==========================================================================

  typedef enum logic [3:0] {
    KIND_NONE      = 4'd0,
    KIND_OCCUPANCY = 4'd1,
    KIND_RECEIVED  = 4'd2,
    KIND_HINT      = 4'd3
  } in_kind_e;

  typedef struct packed {
    logic [3:0]            kind;
    logic [FRAME_W-1:0]    frame;
    logic [TCONT_IN_W-1:0] tcont;
    logic [7:0]            reserved;
    logic [OCC_W-1:0]      value;
  } report_rec_t;

  typedef struct packed {
    logic [3:0]            kind;
    logic [FRAME_W-1:0]    frame;
    logic [TCONT_IN_W-1:0] tcont;
    logic [15:0]           reserved;
    logic [WORD_W-1:0]     words;
  } hint_rec_t;

  // ==========================================================================
  // Grant record
  // ==========================================================================

  typedef enum logic [1:0] {
    GRANT_ALLOC = 2'd0,
    GRANT_QUIET = 2'd1,
    GRANT_EMPTY = 2'd2,
    GRANT_ABORT = 2'd3
  } grant_kind_e;

  typedef struct packed {
    grant_kind_e           kind;
    logic [PORT_W-1:0]     port;
    logic [PROFILE_W-1:0]  profile;
    logic [TCONT_W-1:0]    tcont;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [WORD_W-1:0]     start;
    logic [WORD_W-1:0]     size;
    logic                  first;
  } grant_rec_t;

  // ==========================================================================
  // Configuration entries
  // ==========================================================================

  typedef enum logic [3:0] {
    TABLE_TCONT      = 4'd0,
    TABLE_ONU        = 4'd1,
    TABLE_TENANT     = 4'd2,
    TABLE_PROFILE    = 4'd3,
    TABLE_PLACEMENT  = 4'd4,
    TABLE_PORT       = 4'd5,
    TABLE_STATS_LIVE = 4'd8,
    TABLE_STATS_SNAP = 4'd9
  } table_e;

  typedef struct packed {
    logic [WEIGHT_W-1:0]   weight_be;
    logic [WEIGHT_W-1:0]   weight_na;
    logic                  reporting;
    logic                  enable;
    logic [TENANT_W-1:0]   tenant;
    logic [ONU_W-1:0]      onu;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [WORD_W-1:0]     besteffort;
    logic [WORD_W-1:0]     nonassured;
    logic [WORD_W-1:0]     assured;
    logic [WORD_W-1:0]     fixed;
  } tcont_cfg_t;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
  } onu_cfg_t;

  typedef struct packed {
    logic [WORD_W-1:0]   max_rate;
    logic [WORD_W-1:0]   min_rate;
    logic [WEIGHT_W-1:0] weight;
    logic                enable;
  } tenant_cfg_t;

  typedef struct packed {
    logic [OVERHEAD_W-1:0] overhead;
  } profile_cfg_t;

  typedef struct packed {
    logic [7:0]         phase;
    logic [2:0]         period_log;
    logic               cooperative;
    logic               enable;
    logic [TCONT_W-1:0] tcont;
    logic [WORD_W-1:0]  words;
    logic [WORD_W-1:0]  start;
  } placement_cfg_t;

  typedef struct packed {
    logic [7:0]        poll_budget;
    logic [7:0]        poll_interval;
    logic [WORD_W-1:0] max_alloc;
    logic [WORD_W-1:0] grain;
  } port_cfg_t;

  localparam port_cfg_t PORT_CFG_RESET = '{
      poll_budget:   8'd4,
      poll_interval: 8'd16,
      max_alloc:     16'd1024,
      grain:         16'd64
  };

  localparam int unsigned GRAIN_MIN     = 32;
  localparam int unsigned GRAIN_MAX     = 4096;
  localparam int unsigned MAX_ALLOC_MIN = 32;
  localparam int unsigned POLL_BUDGET_MAX = 64;

  // ==========================================================================
  // Host commands and result codes
  // ==========================================================================

  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_COMMIT  = 2'd1,
    CMD_DISCARD = 2'd2,
    CMD_QUIET   = 2'd3
  } cmd_op_e;

  typedef enum logic [3:0] {
    RESULT_OK        = 4'd0,
    RESULT_BUSY      = 4'd1,
    RESULT_BAD_TABLE = 4'd2,
    RESULT_BAD_INDEX = 4'd3,
    RESULT_BAD_VALUE = 4'd4
  } result_e;

  typedef enum logic [1:0] {
    IND_NONE  = 2'd0,
    IND_READ  = 2'd1,
    IND_WRITE = 2'd2
  } ind_op_e;

  // Interrupt causes, bit positions of IRQ_STATUS
  localparam int unsigned IRQ_INIT_DONE       = 0;
  localparam int unsigned IRQ_OVERRUN         = 1;
  localparam int unsigned IRQ_COMMIT_DONE     = 2;
  localparam int unsigned IRQ_COMMIT_REJECTED = 3;
  localparam int unsigned IRQ_DROPPED         = 4;
  localparam int unsigned IRQ_STALE           = 5;
  localparam int unsigned IRQ_LATE_HINT       = 6;
  localparam int unsigned IRQ_QUIET_PLACED    = 7;
  localparam int unsigned IRQ_QUIET_DEFERRED  = 8;
  localparam int unsigned IRQ_REFUSED         = 9;
  localparam int unsigned IRQ_CAUSES          = 10;

  // Register offsets
  localparam logic [11:0] REG_ID         = 12'h000;
  localparam logic [11:0] REG_CAPS       = 12'h004;
  localparam logic [11:0] REG_STATUS     = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_CMD        = 12'h014;
  localparam logic [11:0] REG_CMD_RESULT = 12'h018;
  localparam logic [11:0] REG_IND_ADDR   = 12'h020;
  localparam logic [11:0] REG_IND_CMD    = 12'h024;
  localparam logic [11:0] REG_IND_STATUS = 12'h028;
  localparam logic [11:0] REG_IND_DATA0  = 12'h030;
  localparam logic [11:0] REG_QW_FRAME   = 12'h040;
  localparam logic [11:0] REG_QW_PARAM   = 12'h044;
  localparam logic [11:0] REG_PORT_BASE  = 12'h100;
  localparam logic [31:0] BLOCK_ID       = 32'h4343_4401;

  // ==========================================================================
  // Build phases
  // ==========================================================================

  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_BOUNDARY = 3'd1,
    PHASE_PASS     = 3'd2,
    PHASE_CAPACITY = 3'd3,
    PHASE_SURPLUS  = 3'd4,
    PHASE_PACKING  = 3'd5
  } phase_e;

  // Cut counts of a build, as PORT_CUT holds them
  localparam int unsigned CUT_VISITS_W     = TCONT_W + 1;
  localparam int unsigned CUT_TAKES_W      = TENANT_W + 1;
  localparam int unsigned CUT_DISPATCHES_W = 12;

  typedef struct packed {
    logic [CUT_DISPATCHES_W-1:0] dispatches;
    logic [CUT_TAKES_W-1:0]      takes;
    logic [CUT_VISITS_W-1:0]     visits;
    logic                        decided;
    phase_e                      phase;
  } cut_status_t;

  typedef struct packed {
    logic [CUT_DISPATCHES_W-1:0] dispatches;
    logic [CUT_TAKES_W-1:0]      takes;
  } tenant_cut_t;

  // ==========================================================================
  // Messages between units
  // ==========================================================================

  // Pass to T-CONT scheduler, one per visited T-CONT
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [TCONT_W-1:0]    tcont;
    logic [TENANT_W-1:0]   tenant;
    logic [TENANT_W-1:0]   old_tenant;
    logic [WEIGHT_W-1:0]   weight_na;
    logic [WEIGHT_W-1:0]   weight_be;
    logic [SURPLUS_W-1:0]  na;
    logic [SURPLUS_W-1:0]  be;
    logic                  leave;
    logic                  tenant_changed;
    logic                  weight_changed;
    logic                  alloc;         // the visit made a guaranteed allocation
    logic [ONU_W-1:0]      onu;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
  } pass_op_t;

  // Allocation growth, from the pass or a surplus dispatch
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [TCONT_W-1:0]    tcont;
    logic [ONU_W-1:0]      onu;
    logic [TENANT_W-1:0]   tenant;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [WORD_W-1:0]     words;
    logic                  guaranteed;
  } alloc_req_t;

  // Reserved region of one port-frame
  typedef struct packed {
    grant_kind_e           kind;
    logic [WORD_W-1:0]     region_start;
    logic [WORD_W-1:0]     region_end;
    logic [WORD_W-1:0]     payload_start;
    logic [WORD_W-1:0]     words;
    logic [TCONT_W-1:0]    tcont;
    logic [TENANT_W-1:0]   tenant;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [PROFILE_W-1:0]  profile;
  } region_t;

  // Packer to map writer
  typedef struct packed {
    grant_rec_t          rec;
    logic [FRAME_W-1:0]  frame;
    logic [TENANT_W-1:0] tenant;
    logic                last;
  } map_rec_t;

  // Map writer to report ingest
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [FRAME_W-1:0] frame;
    logic [TCONT_W-1:0] tcont;
    logic [WORD_W-1:0]  words;
  } hist_update_t;

  // Calendar operations
  typedef enum logic [1:0] {
    CAL_INSERT   = 2'd0,
    CAL_REMOVE   = 2'd1,
    CAL_REINSERT = 2'd2,
    CAL_SELECT   = 2'd3
  } cal_op_e;

  typedef struct packed {
    cal_op_e             op;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [TCONT_W-1:0]  tcont;
    tag_t                key_start;
    logic [TAG_W-1:0]    key_finish;
    tag_t                vtime;
    logic                spent;       // select with the budget spent
    logic                late;        // close filing, ready late list
  } cal_req_t;

  typedef struct packed {
    cal_op_e             op;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic                found;
    logic [TCONT_W-1:0]  tcont;
    tag_t                key_start;
    tag_t                key_finish;
    tag_t                vtime;
    logic                aside;       // set aside, the select goes on
    logic                has;         // the T-CONT found holds an allocation
  } cal_resp_t;

endpackage
