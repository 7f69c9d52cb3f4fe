// ============================================================================
// ccd_sched_pkg.sv  Messages between the two scheduler levels
// ============================================================================

package ccd_sched_pkg;

  import ccd_pkg::*;

  localparam int unsigned ROUND_W = 16;
  localparam int unsigned INC_WORD_W = 16;
  localparam int unsigned DEMAND_W = 28;
  localparam int unsigned WEIGHT_TOTAL_W = 11;

  // Tag choice of a pass update
  typedef enum logic [2:0] {
    REBASE_HOLD   = 3'd0,
    REBASE_FRESH  = 3'd1,
    REBASE_KEEP   = 3'd2,
    REBASE_RESUME = 3'd3,
    REBASE_IDLE   = 3'd4
  } rebase_mode_e;

  // ==========================================================================
  // Tenant scheduler to T-CONT scheduler
  // ==========================================================================

  typedef enum logic [2:0] {
    SCHED_DISPATCH  = 3'd0,
    SCHED_PROMOTE   = 3'd1,
    SCHED_SET_ASIDE = 3'd2,
    SCHED_SELECT    = 3'd3,
    SCHED_END_PHASE = 3'd4
  } sched_op_e;

  // Take that follows a round end when the T-CONT does not continue
  typedef enum logic [1:0] {
    TAKE_NONE      = 2'd0,
    TAKE_PROMOTE   = 2'd1,
    TAKE_SET_ASIDE = 2'd2,
    TAKE_SELECT    = 2'd3
  } sched_take_e;

  typedef struct packed {
    sched_op_e           op;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [WORD_W-1:0]   words;
    logic                end_round;
    sched_take_e         take;
    logic                spent;       // the select skips T-CONTs without an allocation
  } sched_cmd_t;

  // ==========================================================================
  // T-CONT scheduler to tenant scheduler, per port and tenant
  // ==========================================================================

  typedef struct packed {
    logic [TCONT_W-1:0]    tcont;
    logic [ONU_W-1:0]      onu;
    logic [PROFILE_W-1:0]  profile;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [ROUND_W-1:0]    round_left;
    logic [SURPLUS_W-1:0]  na;
    logic [SURPLUS_W-1:0]  be;
  } current_info_t;

  // ==========================================================================
  // Per-tenant statistics beat at the end of a surplus phase
  // ==========================================================================

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [STAT_W-1:0]   surplus_words;
    logic [STAT_W-1:0]   unmet_words;
    logic                starved;
  } tenant_stat_t;

  // ==========================================================================
  // Round arithmetic
  // ==========================================================================

  // Weight of a round, stored weight plus one
  function automatic logic [WEIGHT_VAL_W-1:0] round_weight(
      logic [SURPLUS_W-1:0] na, logic [WEIGHT_W-1:0] weight_na, logic [WEIGHT_W-1:0] weight_be);
    return (na != '0) ? WEIGHT_VAL_W'(weight_na) + 1'b1 : WEIGHT_VAL_W'(weight_be) + 1'b1;
  endfunction

  // Round length: max_alloc, or all that is left when the cut would leave a tail under 16
  function automatic logic [ROUND_W-1:0] round_length(
      logic [SURPLUS_W-1:0] na, logic [SURPLUS_W-1:0] be, logic [WORD_W-1:0] max_alloc);
    logic [SURPLUS_W:0] total;
    logic [SURPLUS_W:0] rest;
    total = {1'b0, na} + {1'b0, be};
    if (total <= (SURPLUS_W + 1)'(max_alloc)) return ROUND_W'(total);
    rest = total - (SURPLUS_W + 1)'(max_alloc);
    if (rest < (SURPLUS_W + 1)'(MIN_GRANT)) return ROUND_W'(total);
    return max_alloc;
  endfunction

endpackage
