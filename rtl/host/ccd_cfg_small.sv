// =============================================================================
// ccd_cfg_small.sv
// Tenant, profile, placement and port tables in registers
// =============================================================================

// A flip loads the active copy from the shadow and a discard loads the shadow
// from the active copy, both in one cycle, so these tables need no copy walk.
module ccd_cfg_small
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host access
    input  logic                         bank_small_write_valid,
    input  table_e                       bank_small_table,
    input  logic           [ PORT_W-1:0] bank_small_port,
    input  logic           [PLACE_W-1:0] bank_small_index,
    input  logic                         bank_small_active,
    input  tenant_cfg_t                  bank_small_tenant,
    input  profile_cfg_t                 bank_small_profile,
    input  placement_cfg_t               bank_small_placement,
    input  port_cfg_t                    bank_small_port_cfg,
    input  logic                         bank_small_read_valid,
    output tenant_cfg_t                  small_bank_tenant,
    output profile_cfg_t                 small_bank_profile,
    output placement_cfg_t               small_bank_placement,
    output port_cfg_t                    small_bank_port_cfg,

    // Generation control
    input logic [PORTS-1:0] bank_small_flip,
    input logic [PORTS-1:0] bank_small_discard,

    // Active tables
    output tenant_cfg_t [PORTS-1:0][TENANTS-1:0] cfg_all_tenant,
    output profile_cfg_t [PORTS-1:0][PROFILES-1:0] cfg_all_profile,
    output placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement,
    output port_cfg_t [PORTS-1:0] cfg_all_port,
    output logic [PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax,

    // Shadow tables for the admission check
    output tenant_cfg_t [PORTS-1:0][TENANTS-1:0] small_adm_tenant,
    output profile_cfg_t [PORTS-1:0][PROFILES-1:0] small_adm_profile,
    output placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] small_adm_placement,
    output port_cfg_t [PORTS-1:0] small_adm_port
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  tenant_cfg_t [PORTS-1:0][TENANTS-1:0] tenant_shadow_q;
  tenant_cfg_t [PORTS-1:0][TENANTS-1:0] tenant_active_q;
  profile_cfg_t [PORTS-1:0][PROFILES-1:0] profile_shadow_q;
  profile_cfg_t [PORTS-1:0][PROFILES-1:0] profile_active_q;
  placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] placement_shadow_q;
  placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] placement_active_q;
  port_cfg_t [PORTS-1:0] port_shadow_q;
  port_cfg_t [PORTS-1:0] port_active_q;
  logic [PORTS-1:0][OVERHEAD_W-1:0] hmax_q;

  assign cfg_all_tenant = tenant_active_q;
  assign cfg_all_profile = profile_active_q;
  assign cfg_all_placement = placement_active_q;
  assign cfg_all_port = port_active_q;
  assign cfg_all_hmax = hmax_q;

  assign small_adm_tenant = tenant_shadow_q;
  assign small_adm_profile = profile_shadow_q;
  assign small_adm_placement = placement_shadow_q;
  assign small_adm_port = port_shadow_q;

  function automatic logic [OVERHEAD_W-1:0] largest_overhead(profile_cfg_t [PROFILES-1:0] profiles);
    logic [OVERHEAD_W-1:0] low_pair;
    logic [OVERHEAD_W-1:0] high_pair;
    low_pair  = (profiles[0].overhead > profiles[1].overhead) ? profiles[0].overhead :
        profiles[1].overhead;
    high_pair = (profiles[2].overhead > profiles[3].overhead) ? profiles[2].overhead :
        profiles[3].overhead;
    return (low_pair > high_pair) ? low_pair : high_pair;
  endfunction

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic write_here;

    assign write_here = bank_small_write_valid && (bank_small_port == PORT_W'(port));

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tenant_shadow_q[port][tenant] <= '0;
        end else if (bank_small_discard[port]) begin
          tenant_shadow_q[port][tenant] <= tenant_active_q[port][tenant];
        end else if (write_here && bank_small_table == TABLE_TENANT &&
                     bank_small_index == PLACE_W'(tenant)) begin
          tenant_shadow_q[port][tenant] <= bank_small_tenant;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tenant_active_q[port][tenant] <= '0;
        end else if (bank_small_flip[port]) begin
          tenant_active_q[port][tenant] <= tenant_shadow_q[port][tenant];
        end
      end
    end

    for (genvar profile = 0; profile < PROFILES; profile++) begin : g_profile
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          profile_shadow_q[port][profile] <= '0;
        end else if (bank_small_discard[port]) begin
          profile_shadow_q[port][profile] <= profile_active_q[port][profile];
        end else if (write_here && bank_small_table == TABLE_PROFILE &&
                     bank_small_index == PLACE_W'(profile)) begin
          profile_shadow_q[port][profile] <= bank_small_profile;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          profile_active_q[port][profile] <= '0;
        end else if (bank_small_flip[port]) begin
          profile_active_q[port][profile] <= profile_shadow_q[port][profile];
        end
      end
    end

    for (genvar placement = 0; placement < PLACEMENTS; placement++) begin : g_placement
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          placement_shadow_q[port][placement] <= '0;
        end else if (bank_small_discard[port]) begin
          placement_shadow_q[port][placement] <= placement_active_q[port][placement];
        end else if (write_here && bank_small_table == TABLE_PLACEMENT &&
                     bank_small_index == PLACE_W'(placement)) begin
          placement_shadow_q[port][placement] <= bank_small_placement;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          placement_active_q[port][placement] <= '0;
        end else if (bank_small_flip[port]) begin
          placement_active_q[port][placement] <= placement_shadow_q[port][placement];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_shadow_q[port] <= PORT_CFG_RESET;
      end else if (bank_small_discard[port]) begin
        port_shadow_q[port] <= port_active_q[port];
      end else if (write_here && bank_small_table == TABLE_PORT) begin
        port_shadow_q[port] <= bank_small_port_cfg;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_active_q[port] <= PORT_CFG_RESET;
      end else if (bank_small_flip[port]) begin
        port_active_q[port] <= port_shadow_q[port];
      end
    end

    // HMAX follows the active profiles in the cycle of the flip
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hmax_q[port] <= '0;
      end else if (bank_small_flip[port]) begin
        hmax_q[port] <= largest_overhead(profile_shadow_q[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host reads, one cycle
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_bank_tenant    <= '0;
      small_bank_profile   <= '0;
      small_bank_placement <= '0;
      small_bank_port_cfg  <= '0;
    end else if (bank_small_read_valid) begin
      small_bank_tenant    <= bank_small_active ?
          tenant_active_q[bank_small_port][bank_small_index] :
          tenant_shadow_q[bank_small_port][bank_small_index];
      small_bank_profile   <= bank_small_active ?
          profile_active_q[bank_small_port][bank_small_index[PROFILE_W-1:0]] :
          profile_shadow_q[bank_small_port][bank_small_index[PROFILE_W-1:0]];
      small_bank_placement <= bank_small_active ?
          placement_active_q[bank_small_port][bank_small_index] :
          placement_shadow_q[bank_small_port][bank_small_index];
      small_bank_port_cfg  <= bank_small_active ? port_active_q[bank_small_port] :
          port_shadow_q[bank_small_port];
    end
  end

endmodule
