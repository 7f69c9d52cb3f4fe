// ============================================================================
// ccd_tcont_pkg.sv  Types shared by the T-CONT scheduler modules
// ============================================================================

package ccd_tcont_pkg;

  import ccd_pkg::*;
  import ccd_sched_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned TCS_STAGES = 8;
  localparam int unsigned TCS_CAL_QUEUE_DEPTH = 4;
  localparam int unsigned TCS_CAL_PUSHES = 2;
  localparam int unsigned TCS_CAL_COUNT_W = $clog2(TCS_CAL_QUEUE_DEPTH + 1);
  localparam int unsigned TCS_OUTSTANDING_W = 6;
  localparam int unsigned TCS_ASIDE_COUNT_W = TCONT_W + 1;
  localparam int unsigned TCS_ANSWER_DEPTH = 4;
  localparam int unsigned TCS_ANSWER_W = $clog2(TCS_ANSWER_DEPTH + 1);
  localparam int unsigned TCS_ALLOC_COUNT_W = 11;

  typedef logic [TCS_STAGES-1:1] stage_valid_t;
  typedef logic [TCS_CAL_COUNT_W-1:0] cal_count_t;
  typedef logic [TCS_CAL_PUSHES-1:0] cal_push_t;
  typedef logic [TCS_OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [TCS_ASIDE_COUNT_W-1:0] aside_count_t;
  typedef logic [TCS_ANSWER_W-1:0] answer_count_t;
  typedef logic [TCS_ALLOC_COUNT_W-1:0] alloc_count_t;

  // ==========================================================================
  // Tag table entry and round state
  // ==========================================================================

  typedef struct packed {
    tag_t                  start;
    tag_t                  finish;
    logic [SURPLUS_W-1:0]  na;
    logic [SURPLUS_W-1:0]  be;
    logic [WEIGHT_W-1:0]   weight_na;
    logic [WEIGHT_W-1:0]   weight_be;
    logic [TENANT_W-1:0]   tenant;
    logic [ONU_W-1:0]      onu;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic                  scheduled;
  } tag_entry_t;

  // Round state of a current T-CONT
  typedef struct packed {
    logic [TCONT_W-1:0]      tcont;
    logic [ONU_W-1:0]        onu;
    logic [PROFILE_W-1:0]    profile;
    logic [ALLOC_ID_W-1:0]   alloc_id;
    logic [ROUND_W-1:0]      round_left;
    logic [ROUND_W-1:0]      served;
    logic [WEIGHT_VAL_W-1:0] round_weight;
    logic [SURPLUS_W-1:0]    na;
    logic [SURPLUS_W-1:0]    be;
    logic [WEIGHT_W-1:0]     weight_na;
    logic [WEIGHT_W-1:0]     weight_be;
  } round_t;

  // Calendar request as queued
  typedef struct packed {
    logic     may_raise;
    cal_req_t request;
  } queued_req_t;

  // ==========================================================================
  // Operations
  // ==========================================================================

  typedef enum logic [3:0] {
    OP_PASS      = 4'd0,
    OP_DISPATCH  = 4'd1,
    OP_ROUND_END = 4'd2,
    OP_PROMOTE   = 4'd3,
    OP_SET_ASIDE = 4'd4,
    OP_SELECT    = 4'd5,
    OP_RETURN    = 4'd6,
    OP_DRAIN     = 4'd7,
    OP_ASIDE     = 4'd8,
    OP_RESTORE   = 4'd9
  } tcs_op_e;

  typedef enum logic [2:0] {
    PHASE_END_IDLE    = 3'd0,
    PHASE_END_CURRENT = 3'd1,
    PHASE_END_NEXT    = 3'd2,
    PHASE_END_ASIDE   = 3'd3,
    PHASE_END_FINISH  = 3'd4,
    PHASE_END_SETTLE  = 3'd5,
    PHASE_END_RESTORE = 3'd6
  } phase_end_e;

  // Pipeline payload
  typedef struct packed {
    tcs_op_e             op;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [TCONT_W-1:0]  tcont;
    logic [TCONT_W-1:0]  take_tcont;
    logic [WORD_W-1:0]   words;
    logic                closing;
    sched_take_e         take;
    logic                spent;
    logic                empty;        // take answered at once on a zero allocation count
    pass_op_t            pass;
    round_t              round;
  } op_t;

  // Results of the decision stage
  typedef struct packed {
    tag_entry_t              entry;
    logic                    write_entry;
    rebase_mode_e            mode;
    logic                    first_valid;
    cal_op_e                 first_op;
    logic [TENANT_W-1:0]     first_tenant;
    logic                    sub_valid;
    logic [TENANT_W-1:0]     sub_tenant;
    logic [WEIGHT_VAL_W-1:0] sub_weight;
    logic                    add_valid;
    logic [TENANT_W-1:0]     add_tenant;
    logic [WEIGHT_VAL_W-1:0] add_weight;
    logic                    keep;
    tag_t                    old_start;
    tag_t                    old_finish;
  } decision_t;

endpackage
