// ============================================================================
// ccd_cover_tenant.sv  Weight change on the tenant holding the head tag
// ============================================================================

module ccd_cover_tenant
  import ccd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input tenant_cfg_t [PORTS-1:0][TENANTS-1:0] tenant_cfg,
    input tag_t        [PORTS-1:0][TENANTS-1:0] tenant_start
);

  tenant_cfg_t [PORTS-1:0][TENANTS-1:0] tenant_cfg_last_q;
  logic                                 running_q;
  logic                                 head_weight_change;

  always @(posedge clk) begin
    tenant_cfg_last_q <= tenant_cfg;
    running_q         <= rst_n;
  end

  // Head tenant: the enabled tenant whose start tag is first in tag order
  always_comb begin
    head_weight_change = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      int   head;
      head = -1;
      for (int t = 0; t < TENANTS; t++) begin
        if (!tenant_cfg_last_q[p][t].enable) continue;
        if (head < 0 || !tag_le(tenant_start[p][head], tenant_start[p][t])) head = t;
      end
      if (head >= 0 && tenant_cfg[p][head].enable &&
          tenant_cfg[p][head].weight != tenant_cfg_last_q[p][head].weight)
        head_weight_change = 1'b1;
    end
  end

  cover_head_weight_change: cover property (@(posedge clk)
      rst_n && running_q && head_weight_change);

endmodule
