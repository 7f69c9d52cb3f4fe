// =============================================================================
// ccd_sla_buckets.sv
// Bucket charge, refill, guaranteed grant and surplus split
// =============================================================================

// Six stages from the demand response to the split: one wide add or compare
// per stage.
module ccd_sla_buckets
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Stage 8
    input  logic                     sla_buckets_valid_s8,
    input  logic [        OCC_W-1:0] sla_buckets_demand_s8,
    input  logic [       WORD_W-1:0] sla_buckets_granted_s8,
    input  logic [       WORD_W-1:0] sla_buckets_assured_bucket_s8,
    input  logic [     BUCKET_W-1:0] sla_buckets_nonassured_bucket_s8,
    input  logic [     BUCKET_W-1:0] sla_buckets_besteffort_bucket_s8,
    input  logic [     BUCKET_W-1:0] sla_buckets_planned_s8,
    input  logic [    SURPLUS_W-1:0] sla_buckets_offered_s8,
    // Later stages
    input  logic [       WORD_W-1:0] sla_buckets_fixed_s9,
    input  logic [       WORD_W-1:0] sla_buckets_nonassured_s11,
    input  logic [       WORD_W-1:0] sla_buckets_besteffort_s11,
    // Stage 14
    output logic [       WORD_W-1:0] buckets_sla_assured_bucket_s14,
    output logic [     BUCKET_W-1:0] buckets_sla_nonassured_bucket_s14,
    output logic [     BUCKET_W-1:0] buckets_sla_besteffort_bucket_s14,
    output logic [         WORD_W:0] buckets_sla_guaranteed_s14,
    output logic [    SURPLUS_W-1:0] buckets_sla_na_s14,
    output logic [    SURPLUS_W-1:0] buckets_sla_be_s14,
    output logic [SURPLUS_SUM_W-1:0] buckets_sla_surplus_s14
);

  localparam int unsigned ChargeWidth = BUCKET_W + 1;
  localparam int unsigned RestWidth = OCC_W + 1;
  localparam int unsigned RefillWidth = BUCKET_W + 1;
  localparam logic [OCC_W-1:0] MinGrant = OCC_W'(MIN_GRANT);

  logic [14:9] stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[13:9], sla_buckets_valid_s8};
    end
  end

  // ===========================================================================
  // Stage 8: charge difference and assured take
  // ===========================================================================

  logic [ChargeWidth-1:0] charge_diff_s8;
  logic [  RestWidth-1:0] take_diff_s8;
  logic [      OCC_W-1:0] take_s8;

  assign charge_diff_s8 = ChargeWidth'(sla_buckets_granted_s8) -
      ChargeWidth'(sla_buckets_planned_s8);

  // a = min(BA, D), dropped below the smallest grant
  assign take_diff_s8 = RestWidth'(sla_buckets_demand_s8) -
      RestWidth'(sla_buckets_assured_bucket_s8);
  assign take_s8 = take_diff_s8[RestWidth-1] ? sla_buckets_demand_s8 :
      OCC_W'(sla_buckets_assured_bucket_s8);

  logic [ChargeWidth-1:0] charge_diff_s9;
  logic [     WORD_W-1:0] take_s9;
  logic [      OCC_W-1:0] demand_s9;
  logic [     WORD_W-1:0] assured_bucket_s9;
  logic [   BUCKET_W-1:0] nonassured_bucket_s9;
  logic [   BUCKET_W-1:0] besteffort_bucket_s9;
  logic [  SURPLUS_W-1:0] offered_s9;

  always_ff @(posedge clk) begin
    if (sla_buckets_valid_s8) begin
      charge_diff_s9       <= charge_diff_s8;
      take_s9              <= (take_s8 < MinGrant) ? '0 : take_s8[WORD_W-1:0];
      demand_s9            <= sla_buckets_demand_s8;
      assured_bucket_s9    <= sla_buckets_assured_bucket_s8;
      nonassured_bucket_s9 <= sla_buckets_nonassured_bucket_s8;
      besteffort_bucket_s9 <= sla_buckets_besteffort_bucket_s8;
      offered_s9           <= sla_buckets_offered_s8;
    end
  end

  // ===========================================================================
  // Stage 9: split of the charge, grant and rest
  // ===========================================================================

  logic [   BUCKET_W-1:0] charge_s9;
  logic [ChargeWidth-1:0] charge_over_s9;

  // S = max(0, G(k) - GP), n = min(S, NP) and the excess S - n from one subtract
  assign charge_s9 = charge_diff_s9[ChargeWidth-1] ? '0 : charge_diff_s9[BUCKET_W-1:0];
  assign charge_over_s9 = ChargeWidth'(charge_s9) - ChargeWidth'(offered_s9);

  logic [BUCKET_W-1:0] charge_na_s10;
  logic [BUCKET_W-1:0] charge_be_s10;
  logic [  WORD_W-1:0] assured_bucket_s10;
  logic [  WORD_W:0]   guaranteed_s10;
  logic [   OCC_W-1:0] rest_s10;
  logic [BUCKET_W-1:0] nonassured_bucket_s10;
  logic [BUCKET_W-1:0] besteffort_bucket_s10;

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      charge_na_s10 <= charge_over_s9[ChargeWidth-1] ? charge_s9 : offered_s9;
      charge_be_s10 <= charge_over_s9[ChargeWidth-1] ? '0 : charge_over_s9[BUCKET_W-1:0];
      assured_bucket_s10 <= assured_bucket_s9 - take_s9;
      guaranteed_s10 <= (WORD_W + 1)'(sla_buckets_fixed_s9) + (WORD_W + 1)'(take_s9);
      rest_s10 <= demand_s9 - OCC_W'(take_s9);
      nonassured_bucket_s10 <= nonassured_bucket_s9;
      besteffort_bucket_s10 <= besteffort_bucket_s9;
    end
  end

  // ===========================================================================
  // Stage 10: charge
  // ===========================================================================

  logic [ChargeWidth-1:0] besteffort_left_s10;

  assign besteffort_left_s10 = ChargeWidth'(besteffort_bucket_s10) - ChargeWidth'(charge_be_s10);

  logic [BUCKET_W-1:0] nonassured_bucket_s11;
  logic [BUCKET_W-1:0] besteffort_bucket_s11;
  logic [  WORD_W-1:0] assured_bucket_s11;
  logic [  WORD_W:0]   guaranteed_s11;
  logic [   OCC_W-1:0] rest_s11;

  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      nonassured_bucket_s11 <= nonassured_bucket_s10 - charge_na_s10;
      besteffort_bucket_s11 <= besteffort_left_s10[ChargeWidth-1] ? '0 :
          besteffort_left_s10[BUCKET_W-1:0];
      assured_bucket_s11 <= assured_bucket_s10;
      guaranteed_s11 <= guaranteed_s10;
      rest_s11 <= rest_s10;
    end
  end

  // ===========================================================================
  // Stage 11: refill
  // ===========================================================================

  logic [RefillWidth-1:0] nonassured_sum_s11;
  logic [RefillWidth-1:0] besteffort_sum_s11;
  logic [RefillWidth-1:0] nonassured_cap_s11;
  logic [RefillWidth-1:0] besteffort_cap_s11;

  assign nonassured_sum_s11 = RefillWidth'(nonassured_bucket_s11) +
      RefillWidth'(sla_buckets_nonassured_s11);
  assign besteffort_sum_s11 = RefillWidth'(besteffort_bucket_s11) +
      RefillWidth'(sla_buckets_besteffort_s11);
  assign nonassured_cap_s11 = {1'b0, sla_buckets_nonassured_s11, 1'b0};
  assign besteffort_cap_s11 = {1'b0, sla_buckets_besteffort_s11, 1'b0};

  logic [BUCKET_W-1:0] nonassured_bucket_s12;
  logic [BUCKET_W-1:0] besteffort_bucket_s12;
  logic [  WORD_W-1:0] assured_bucket_s12;
  logic [  WORD_W:0]   guaranteed_s12;
  logic [   OCC_W-1:0] rest_s12;

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      nonassured_bucket_s12 <= (nonassured_sum_s11 > nonassured_cap_s11) ?
          nonassured_cap_s11[BUCKET_W-1:0] : nonassured_sum_s11[BUCKET_W-1:0];
      besteffort_bucket_s12 <= (besteffort_sum_s11 > besteffort_cap_s11) ?
          besteffort_cap_s11[BUCKET_W-1:0] : besteffort_sum_s11[BUCKET_W-1:0];
      assured_bucket_s12 <= assured_bucket_s11;
      guaranteed_s12 <= guaranteed_s11;
      rest_s12 <= rest_s11;
    end
  end

  // ===========================================================================
  // Stage 12: non-assured offer
  // ===========================================================================

  logic [RestWidth-1:0] rest_over_s12;

  // NA = min(rest, BN) and rest - NA from one subtract
  assign rest_over_s12 = RestWidth'(rest_s12) - RestWidth'(nonassured_bucket_s12);

  logic [SURPLUS_W-1:0] na_s13;
  logic [    OCC_W-1:0] rest_after_na_s13;
  logic [ BUCKET_W-1:0] nonassured_bucket_s13;
  logic [ BUCKET_W-1:0] besteffort_bucket_s13;
  logic [   WORD_W-1:0] assured_bucket_s13;
  logic [     WORD_W:0] guaranteed_s13;

  always_ff @(posedge clk) begin
    if (stage_valid[12]) begin
      na_s13 <= rest_over_s12[RestWidth-1] ? SURPLUS_W'(rest_s12) : nonassured_bucket_s12;
      rest_after_na_s13 <= rest_over_s12[RestWidth-1] ? '0 : rest_over_s12[OCC_W-1:0];
      nonassured_bucket_s13 <= nonassured_bucket_s12;
      besteffort_bucket_s13 <= besteffort_bucket_s12;
      assured_bucket_s13 <= assured_bucket_s12;
      guaranteed_s13 <= guaranteed_s12;
    end
  end

  // ===========================================================================
  // Stage 13: best-effort offer and surplus
  // ===========================================================================

  logic [SURPLUS_W-1:0] be_s13;

  assign be_s13 = (rest_after_na_s13 < OCC_W'(besteffort_bucket_s13)) ?
      SURPLUS_W'(rest_after_na_s13) : besteffort_bucket_s13;

  always_ff @(posedge clk) begin
    if (stage_valid[13]) begin
      buckets_sla_na_s14 <= na_s13;
      buckets_sla_be_s14 <= be_s13;
      buckets_sla_surplus_s14 <= SURPLUS_SUM_W'(na_s13) + SURPLUS_SUM_W'(be_s13);
      buckets_sla_assured_bucket_s14 <= assured_bucket_s13;
      buckets_sla_nonassured_bucket_s14 <= nonassured_bucket_s13;
      buckets_sla_besteffort_bucket_s14 <= besteffort_bucket_s13;
      buckets_sla_guaranteed_s14 <= guaranteed_s13;
    end
  end

  // Unused
  logic unused_stage_valid;
  assign unused_stage_valid = stage_valid[14];

endmodule
