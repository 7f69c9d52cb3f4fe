// =============================================================================
// ccd_tenant_select_formal.sv
// Proof harness of the tenant winner selection
// =============================================================================

module ccd_tenant_select_formal
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tns_select_valid_s0,
    input logic [TENANTS-1:0]                   tns_select_candidate_s0,
    input logic [TENANTS-1:0]                   tns_select_eligible_s0,
    input logic [TENANTS-1:0]                   tns_select_min_rate_s0,
    input tag_t [TENANTS-1:0]                   tns_select_start_s0,
    input tag_t [TENANTS-1:0]                   tns_select_increment_s0,
    input tag_t                                 tns_select_vtime_s0,
    input logic [TENANTS-1:0][WEIGHT_VAL_W-1:0] tns_select_weight_s0
);

  localparam int unsigned Stages = 3;

  logic                      select_tns_valid_s3;
  logic                      select_tns_winner_valid_s3;
  logic [      TENANT_W-1:0] select_tns_winner_index_s3;
  logic                      select_tns_from_min_s3;
  tag_t                      select_tns_vtime_step_s3;
  logic [WEIGHT_TOTAL_W-1:0] select_tns_weight_total_s3;

  ccd_tenant_select #(
      .WEIGHT_TOTAL_W(WEIGHT_TOTAL_W)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tns_select_valid_s0       (tns_select_valid_s0),
      .tns_select_candidate_s0   (tns_select_candidate_s0),
      .tns_select_eligible_s0    (tns_select_eligible_s0),
      .tns_select_min_rate_s0    (tns_select_min_rate_s0),
      .tns_select_start_s0       (tns_select_start_s0),
      .tns_select_increment_s0   (tns_select_increment_s0),
      .tns_select_vtime_s0       (tns_select_vtime_s0),
      .tns_select_weight_s0      (tns_select_weight_s0),
      .select_tns_valid_s3       (select_tns_valid_s3),
      .select_tns_winner_valid_s3(select_tns_winner_valid_s3),
      .select_tns_winner_index_s3(select_tns_winner_index_s3),
      .select_tns_from_min_s3    (select_tns_from_min_s3),
      .select_tns_vtime_step_s3  (select_tns_vtime_step_s3),
      .select_tns_weight_total_s3(select_tns_weight_total_s3)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Requests in flight
  // ===========================================================================

  logic [Stages-1:0]              valid_delay;
  logic [Stages-1:0][TENANTS-1:0] candidate_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[Stages-2:0], tns_select_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    candidate_delay <= {candidate_delay[Stages-2:0], tns_select_candidate_s0};
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every request is answered three cycles later, and a winner is always one
  // of the candidates of its request
  always_comb begin
    if (rst_n && started) begin
      assert (select_tns_valid_s3 == valid_delay[Stages-1]);
      if (select_tns_valid_s3 && select_tns_winner_valid_s3) begin
        assert (candidate_delay[Stages-1][select_tns_winner_index_s3]);
      end
      if (select_tns_valid_s3) begin
        assert (select_tns_winner_valid_s3 == (candidate_delay[Stages-1] != '0));
      end
    end
  end

endmodule
