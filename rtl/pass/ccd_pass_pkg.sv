// =============================================================================
// ccd_pass_pkg.sv
// Ingest and SLA table entries, demand channel
// =============================================================================

package ccd_pass_pkg;

  import ccd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned HIST_IDX_W = 2;
  localparam int unsigned ACC_W = OCC_W;
  localparam int unsigned SURPLUS_SUM_W = SURPLUS_W + 1;
  localparam int unsigned POLL_CNT_W = 7;
  localparam int unsigned REGIONS = PLACEMENTS + 1;
  localparam int unsigned REGION_CNT_W = 5;
  localparam int unsigned VISIT_W = TCONT_W + 1;

  localparam logic [OCC_W-1:0] OCC_MAX = '1;
  localparam logic [WORD_W-1:0] WORD_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ===========================================================================
  // Ingest table entry
  // ===========================================================================

  // Newest record of a kind with the latest stamp, not yet usable
  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] stamp;
    logic [FRAME_W-1:0] frame;
    logic [OCC_W-1:0]   value;
  } occ_pending_t;

  // Newest record of a kind stamped before the next visit
  typedef struct packed {
    logic               fresh;
    logic [FRAME_W-1:0] frame;
    logic [OCC_W-1:0]   value;
  } occ_use_t;

  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] stamp;
    logic [FRAME_W-1:0] frame;
    logic [WORD_W-1:0]  value;
  } rcv_pending_t;

  typedef struct packed {
    logic               fresh;
    logic [FRAME_W-1:0] frame;
    logic [WORD_W-1:0]  value;
  } rcv_use_t;

  typedef struct packed {
    occ_pending_t                   occ_pending;
    occ_use_t                       occ_use;
    rcv_pending_t                   rcv_pending;
    rcv_use_t                       rcv_use;
    logic                           report_valid;
    logic [OCC_W-1:0]               report_occ;
    logic [ACC_W-1:0]               acc;
    logic [WORD_W-1:0]              est;
    logic                           move_valid;
    logic [FRAME_W-1:0]             move_frame;
    logic [FRAME_W-1:0]             visit_build;
    logic [HISTORY-1:0][WORD_W-1:0] history;
    logic [AGE_W-1:0]               age;
  } ingest_entry_t;

  localparam int unsigned INGEST_ENTRY_W = $bits(ingest_entry_t);

  // ===========================================================================
  // Ingest operations
  // ===========================================================================

  // Report record after the input checks
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [TCONT_W-1:0] tcont;
    logic               received;
    logic [FRAME_W-1:0] frame;
    logic [OCC_W-1:0]   value;
    logic [FRAME_W-1:0] stamp;
  } ingest_record_t;

  typedef struct packed {
    logic [HIST_IDX_W-1:0] slot;
    logic [TCONT_W-1:0]    tcont;
    logic [WORD_W-1:0]     words;
  } ingest_hist_t;

  typedef enum logic [1:0] {
    LANE_OP_NONE   = 2'd0,
    LANE_OP_RECORD = 2'd1,
    LANE_OP_HIST   = 2'd2,
    LANE_OP_DEMAND = 2'd3
  } lane_op_e;

  // Demand visit context inside the ingest lane
  typedef struct packed {
    logic [FRAME_W-1:0] build;
    logic               reporting;
    logic               clear;
  } demand_ctx_t;

  // ===========================================================================
  // SLA table entry
  // ===========================================================================

  typedef struct packed {
    logic [WORD_W-1:0]    assured_bucket;
    logic [BUCKET_W-1:0]  nonassured_bucket;
    logic [BUCKET_W-1:0]  besteffort_bucket;
    logic [BUCKET_W-1:0]  planned;
    logic [SURPLUS_W-1:0] offered;
    logic [ONU_W-1:0]     onu;
    logic [TENANT_W-1:0]  tenant;
    logic [WEIGHT_W-1:0]  weight_na;
    logic [WEIGHT_W-1:0]  weight_be;
  } sla_entry_t;

  localparam int unsigned SLA_ENTRY_W = $bits(sla_entry_t);

endpackage
