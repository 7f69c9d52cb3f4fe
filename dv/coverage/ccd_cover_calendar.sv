// ============================================================================
// ccd_cover_calendar.sv  Calendar base wrap and overflow return
// ============================================================================

module ccd_cover_calendar
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    step_valid,
    input uop_e                    step_kind,
    input logic                    step_from_map,
    input logic [      BASE_W-1:0] step_base,
    input logic [BUCKET_IDX_W-1:0] step_offset
);

  logic [BUCKET_IDX_W:0] bucket_reached;

  assign bucket_reached = {1'b0, step_base[BUCKET_IDX_W-1:0]} + {1'b0, step_offset};

  // The base moves forward past bucket 63 to a lower bucket index
  cover_calendar_wrap: cover property (@(posedge clk)
      rst_n && step_valid && step_kind == UOP_NORMALIZE && step_from_map &&
      bucket_reached[BUCKET_IDX_W]);

  // Overflow entries filed back into the buckets
  cover_calendar_overflow_return: cover property (@(posedge clk)
      rst_n && step_valid && step_kind == UOP_WALK);

endmodule
