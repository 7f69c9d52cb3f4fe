// ============================================================================
// ccd_tag_inc.sv  Pipelined tag increment INC(q, W)
// ============================================================================

module ccd_tag_inc
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  caller_inc_valid_s0,
    input  logic [    WSUM_W-1:0] caller_inc_weight_s0,
    input  logic [INC_WORD_W-1:0] caller_inc_words_s1,
    output logic                  inc_caller_valid_s3,
    output tag_t                  inc_caller_value_s3
);

  // ==========================================================================
  // Reciprocal table
  // ==========================================================================

  localparam int unsigned ShiftW = 3;
  localparam int unsigned LowW = 11;
  localparam int unsigned HighW = RECIP_W - LowW;
  localparam int unsigned ProductW = INC_WORD_W + RECIP_W;
  localparam int unsigned BaseShift = 8;

  typedef logic [RECIP_N-1:0][RECIP_W-1:0] recip_table_t;

  function automatic recip_table_t build_recip_table();
    recip_table_t table_value;
    for (int unsigned n = 0; n < RECIP_N; n++) begin
      table_value[n] = recip_value(n);
    end
    return table_value;
  endfunction

  localparam recip_table_t RecipTable = build_recip_table();

  // ==========================================================================
  // Stage 0: exponent and table lookup
  // ==========================================================================

  logic [ShiftW-1:0] exponent_s0;
  logic [RECIP_IN_W-1:0] index_s0;

  always_comb begin
    exponent_s0 = '0;
    for (int unsigned bit_index = RECIP_IN_W; bit_index < WSUM_W; bit_index++) begin
      if (caller_inc_weight_s0[bit_index]) exponent_s0 = ShiftW'(bit_index - RECIP_IN_W + 1);
    end
    index_s0 = RECIP_IN_W'(caller_inc_weight_s0 >> exponent_s0);
  end

  logic               valid_s1;
  logic [RECIP_W-1:0] recip_s1;
  logic [ ShiftW-1:0] exponent_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= caller_inc_valid_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_s1    <= '0;
      exponent_s1 <= '0;
    end else if (caller_inc_valid_s0) begin
      recip_s1    <= RecipTable[index_s0];
      exponent_s1 <= exponent_s0;
    end
  end

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================

  logic                        valid_s2;
  logic [ INC_WORD_W+LowW-1:0] product_low_s2;
  logic [INC_WORD_W+HighW-1:0] product_high_s2;
  logic [          ShiftW-1:0] exponent_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_low_s2  <= '0;
      product_high_s2 <= '0;
      exponent_s2     <= '0;
    end else if (valid_s1) begin
      product_low_s2  <= caller_inc_words_s1 * recip_s1[LowW-1:0];
      product_high_s2 <= caller_inc_words_s1 * recip_s1[RECIP_W-1:LowW];
      exponent_s2     <= exponent_s1;
    end
  end

  // ==========================================================================
  // Stage 2: sum and shift
  // ==========================================================================

  logic [ProductW-1:0] product_s2;
  tag_t                shifted_s2;

  // The product is at most 2^36, so the shifted value always fits a tag
  assign product_s2 = ProductW'(product_low_s2) + (ProductW'(product_high_s2) << LowW);
  assign shifted_s2 = TAG_W'(product_s2 >> (BaseShift + 32'(exponent_s2)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_caller_valid_s3 <= 1'b0;
    end else begin
      inc_caller_valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_caller_value_s3 <= '0;
    end else if (valid_s2) begin
      inc_caller_value_s3 <= shifted_s2;
    end
  end

endmodule
