// ============================================================================
// ccd_tenant_accounts.sv  Tenant tokens, minimum rates and statistics
// ============================================================================

module ccd_tenant_accounts
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  tenant_cfg_t  [   PORTS-1:0][TENANTS-1:0]             cfg_all_tenant,
    input  logic                                                 sla_tns_pass_valid,
    input  logic         [  PORT_W-1:0]                          sla_tns_pass_port,
    input  logic         [TENANT_W-1:0]                          sla_tns_pass_tenant,
    input  logic         [  WORD_W-1:0]                          sla_tns_pass_guaranteed,
    input  logic         [ SURPLUS_W:0]                          sla_tns_pass_surplus,
    input  logic         [   PORTS-1:0]                          tns_accounts_boundary_first,
    input  logic         [   PORTS-1:0]                          tns_accounts_surplus_first,
    input  logic                                                 tns_accounts_sit_out,
    input  logic         [  PORT_W-1:0]                          tns_accounts_sit_out_port,
    input  logic         [TENANT_W-1:0]                          tns_accounts_sit_out_tenant,
    input  logic                                                 tns_accounts_valid_s5,
    input  charge_t                                              tns_accounts_charge_s5,
    output logic         [   PORTS-1:0][TENANTS-1:0][WORD_W-1:0] accounts_tns_tokens,
    output logic         [   PORTS-1:0][TENANTS-1:0][WORD_W-1:0] accounts_tns_min_left,
    output logic         [   PORTS-1:0][TENANTS-1:0]             accounts_tns_sit_out,
    output logic                                                 tns_sts_stat_valid,
    output tenant_stat_t                                         tns_sts_stat
);

  charge_t charge_s5;
  assign charge_s5 = tns_accounts_charge_s5;

  logic [    WORD_W:0] guaranteed_sum[PORTS][TENANTS];
  logic [DEMAND_W-1:0] demand_sum    [PORTS][TENANTS];
  logic [    WORD_W:0] surplus_sum   [PORTS][TENANTS];

  function automatic logic [WORD_W:0] saturate_add(logic [WORD_W:0] sum, logic [WORD_W-1:0] add);
    logic [WORD_W+1:0] wide;
    wide = {1'b0, sum} + (WORD_W + 2)'(add);
    return wide[WORD_W+1] ? '1 : wide[WORD_W:0];
  endfunction

  // ==========================================================================
  // Per port and tenant
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic own_s5;
    logic pass_here;

    assign own_s5 = tns_accounts_valid_s5 && charge_s5.port == PORT_W'(port);
    assign pass_here = sla_tns_pass_valid && sla_tns_pass_port == PORT_W'(port);

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic              own_tenant_s5;
      logic              boundary_first;
      logic              surplus_first;
      logic              sit_out_here;
      logic [WORD_W-1:0] config_max_rate;
      logic [WORD_W-1:0] config_min_rate;

      assign own_tenant_s5 = own_s5 && charge_s5.tenant == TENANT_W'(tenant);
      assign boundary_first = tns_accounts_boundary_first[port];
      assign surplus_first = tns_accounts_surplus_first[port];
      assign sit_out_here = tns_accounts_sit_out && tns_accounts_sit_out_port == PORT_W'(port) &&
                            tns_accounts_sit_out_tenant == TENANT_W'(tenant);
      assign config_max_rate = cfg_all_tenant[port][tenant].max_rate;
      assign config_min_rate = cfg_all_tenant[port][tenant].min_rate;

      // Tokens, minimum rate and sit-out
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accounts_tns_tokens[port][tenant]   <= '0;
          accounts_tns_min_left[port][tenant] <= '0;
          accounts_tns_sit_out[port][tenant]  <= 1'b0;
        end else if (boundary_first) begin
          accounts_tns_tokens[port][tenant]  <= config_max_rate;
          accounts_tns_sit_out[port][tenant] <= 1'b0;
        end else if (surplus_first) begin
          accounts_tns_min_left[port][tenant] <=
              (guaranteed_sum[port][tenant] < (WORD_W + 1)'(config_min_rate)) ?
              config_min_rate - WORD_W'(guaranteed_sum[port][tenant]) : '0;
        end else if (own_tenant_s5 && charge_s5.dispatch) begin
          accounts_tns_tokens[port][tenant] <= accounts_tns_tokens[port][tenant] - charge_s5.words;
          accounts_tns_min_left[port][tenant] <=
              (accounts_tns_min_left[port][tenant] > charge_s5.words) ?
              accounts_tns_min_left[port][tenant] - charge_s5.words : '0;
        end else if (sit_out_here) begin
          accounts_tns_sit_out[port][tenant] <= 1'b1;
        end
      end

      // Statistics accumulators
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          guaranteed_sum[port][tenant] <= '0;
          demand_sum[port][tenant]     <= '0;
        end else if (boundary_first) begin
          guaranteed_sum[port][tenant] <= '0;
          demand_sum[port][tenant]     <= '0;
        end else if (pass_here && sla_tns_pass_tenant == TENANT_W'(tenant)) begin
          guaranteed_sum[port][tenant] <= saturate_add(
              guaranteed_sum[port][tenant], sla_tns_pass_guaranteed
          );
          demand_sum[port][tenant] <= demand_sum[port][tenant] + DEMAND_W'(sla_tns_pass_surplus);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          surplus_sum[port][tenant] <= '0;
        end else if (boundary_first) begin
          surplus_sum[port][tenant] <= '0;
        end else if (own_tenant_s5 && charge_s5.dispatch) begin
          surplus_sum[port][tenant] <= surplus_sum[port][tenant] + (WORD_W + 1)'(charge_s5.words);
        end
      end
    end
  end

  // ==========================================================================
  // Statistics beat
  // ==========================================================================

  logic [  PORT_W-1:0] stats_port_s5;
  logic [TENANT_W-1:0] stats_tenant_s5;
  logic [    WORD_W:0] stats_surplus_s5;
  logic [DEMAND_W-1:0] stats_demand_s5;

  assign stats_port_s5 = charge_s5.port;
  assign stats_tenant_s5 = charge_s5.tenant;
  assign stats_surplus_s5 = surplus_sum[stats_port_s5][stats_tenant_s5];
  assign stats_demand_s5 = demand_sum[stats_port_s5][stats_tenant_s5];
  assign tns_sts_stat_valid = tns_accounts_valid_s5 && charge_s5.turn == TURN_STATS;
  assign tns_sts_stat = '{
          port: stats_port_s5,
          tenant: stats_tenant_s5,
          surplus_words: STAT_W'(stats_surplus_s5),
          unmet_words:
          (
          stats_demand_s5 > DEMAND_W'(stats_surplus_s5)
          ) ?
          STAT_W'(stats_demand_s5 - DEMAND_W'(stats_surplus_s5))
          : '0,
          starved: (stats_demand_s5 != '0) && (stats_surplus_s5 == '0)
      };

  logic unused_fields;
  assign unused_fields = ^charge_s5;

endmodule
