// ============================================================================
// ccd_tenant_charge_sva.sv  Checker for the exact tenant charge
// ============================================================================

module ccd_tenant_charge_sva
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input tenant_cfg_t [   PORTS-1:0][TENANTS-1:0]               cfg_all_tenant,
    input logic        [   PORTS-1:0][TENANTS-1:0][WEIGHT_W-1:0] remainder_stored,
    input logic        [   PORTS-1:0][TENANTS-1:0][WEIGHT_W-1:0] weight_before,
    input logic                                                  tns_tags_valid_s4,
    input turn_t                                                 tns_tags_turn_s4,
    input logic                                                  tns_tags_valid_s5,
    input charge_t                                               tns_tags_charge_s5,
    input logic        [   PORTS-1:0][TENANTS-1:0]               start_write_s7,
    input tag_t                                                  charge_s7,
    input logic        [WEIGHT_W-1:0]                            remainder_charged_s7
);

  // The largest dispatch: max_alloc of 4,096 words and a tail under 16
  localparam int unsigned ChargeWordsMax = 4111;

  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic [TENANT_W-1:0]     tenant;
    logic [WEIGHT_W-1:0]     remainder;
    logic [WEIGHT_VAL_W-1:0] weight;
    logic [WORD_W-1:0]       words;
  } expect_t;

  // ==========================================================================
  // Remainder below the weight
  // ==========================================================================

  // The remainder of a weight the boundary has not yet seen reads as zero.
  // These checks run in simulation only, because the tag unit is cut from
  // the tenant scheduler proof.
`ifndef FORMAL
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic [WEIGHT_W-1:0] remainder_now;
      assign remainder_now = (weight_before[port][tenant] == cfg_all_tenant[port][tenant].weight) ?
                             remainder_stored[port][tenant] : '0;

      remainder_below_weight_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        cfg_all_tenant[port][tenant].enable |->
          remainder_now <= WEIGHT_W'(cfg_all_tenant[port][tenant].weight));
    end
  end

  // ==========================================================================
  // Each charge against an exact division
  // ==========================================================================

  expect_t expect_s5;
  expect_t expect_s6;
  expect_t expect_s7;
  logic    [PORT_W-1:0] port_s4;
  logic    [TENANT_W-1:0] tenant_s4;

  assign port_s4   = tns_tags_turn_s4.port;
  assign tenant_s4 = tns_tags_turn_s4.tenant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_s5 <= '0;
      expect_s6 <= '0;
      expect_s7 <= '0;
    end else begin
      if (tns_tags_valid_s4) begin
        expect_s5 <= '{
            port: port_s4,
            tenant: tenant_s4,
            remainder:
            (
            weight_before[port_s4][tenant_s4] == cfg_all_tenant[port_s4][tenant_s4].weight
            ) ?
            remainder_stored[port_s4][tenant_s4]
            : '0,
            weight: tns_tags_turn_s4.weight,
            words: '0
        };
      end
      if (tns_tags_valid_s5) begin
        expect_s6       <= expect_s5;
        expect_s6.words <= tns_tags_charge_s5.tenant_words;
      end
      expect_s7 <= expect_s6;
    end
  end

  longint unsigned dividend_s7;
  assign dividend_s7 = longint'(expect_s7.words) * 4096 + longint'(expect_s7.remainder);

  charge_words_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tags_valid_s5 && tns_tags_charge_s5.dispatch |->
      tns_tags_charge_s5.tenant_words <= WORD_W'(ChargeWordsMax));

  charge_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_write_s7 != '0 |->
      start_write_s7[expect_s7.port][expect_s7.tenant] && expect_s7.weight != '0 &&
      longint'(charge_s7) == dividend_s7 / longint'(expect_s7.weight) &&
      longint'(remainder_charged_s7) == dividend_s7 % longint'(expect_s7.weight));
`endif

endmodule

bind ccd_tenant_tags ccd_tenant_charge_sva u_ccd_tenant_charge_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_all_tenant      (cfg_all_tenant),
    .remainder_stored    (remainder_stored),
    .weight_before       (weight_before),
    .tns_tags_valid_s4   (tns_tags_valid_s4),
    .tns_tags_turn_s4    (tns_tags_turn_s4),
    .tns_tags_valid_s5   (tns_tags_valid_s5),
    .tns_tags_charge_s5  (tns_tags_charge_s5),
    .start_write_s7      (start_write_s7),
    .charge_s7           (charge_s7),
    .remainder_charged_s7(remainder_charged_s7)
);
