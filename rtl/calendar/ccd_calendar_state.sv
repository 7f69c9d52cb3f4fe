// =============================================================================
// ccd_calendar_state.sv
// Occupancy maps, late flags and bases
// =============================================================================

module ccd_calendar_state
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic          [  PORT_W-1:0]              pipe_state_port_s1,
    input  logic          [TENANT_W-1:0]              pipe_state_tenant_s1,
    output tenant_state_t                             state_pipe_tenant_s1,
    input  logic          [  PORT_W-1:0]              plan_state_port_l1,
    input  logic          [TENANT_W-1:0]              plan_state_tenant_l1,
    input  logic          [TENANT_W-1:0]              plan_state_held_tenant_l1,
    output tenant_state_t                             state_plan_tenant_l1,
    output tenant_state_t                             state_plan_held_l1,
    input  state_update_t                             pipe_state_update_s4,
    output logic          [   PORTS-1:0][TENANTS-1:0] cal_tcs_occupied
);

  tenant_state_t tenant_state[PORTS][TENANTS];

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  assign state_pipe_tenant_s1 = tenant_state[pipe_state_port_s1][pipe_state_tenant_s1];
  assign state_plan_tenant_l1 = tenant_state[plan_state_port_l1][plan_state_tenant_l1];
  assign state_plan_held_l1   = tenant_state[plan_state_port_l1][plan_state_held_tenant_l1];

  // ---------------------------------------------------------------------------
  // Update masks
  // ---------------------------------------------------------------------------

  list_mask_t clear_mask_s4;
  list_mask_t set_mask_s4;

  always_comb begin
    clear_mask_s4 = '0;
    set_mask_s4   = '0;
    if (pipe_state_update_s4.clear) begin
      clear_mask_s4 = list_mask(pipe_state_update_s4.clear_list);
    end
    if (pipe_state_update_s4.set) begin
      set_mask_s4 = list_mask(pipe_state_update_s4.target_list);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      for (genvar calendar = 0; calendar < CALENDARS; calendar++) begin : g_calendar
        logic       rebase_hit_s4;
        logic       clear_hit_s4;
        logic       target_hit_s4;
        logic       state_enable_s4;
        cal_state_t state_next_s4;

        assign clear_hit_s4 = pipe_state_update_s4.valid && pipe_state_update_s4.clear &&
            (pipe_state_update_s4.port == PORT_W'(port)) &&
            (pipe_state_update_s4.clear_tenant == TENANT_W'(tenant)) &&
            (pipe_state_update_s4.clear_calendar == cal_sel_e'(calendar));

        assign target_hit_s4 = pipe_state_update_s4.valid &&
            (pipe_state_update_s4.set || pipe_state_update_s4.base_write) &&
            (pipe_state_update_s4.port == PORT_W'(port)) &&
            (pipe_state_update_s4.target_tenant == TENANT_W'(tenant)) &&
            (pipe_state_update_s4.target_calendar == cal_sel_e'(calendar));

        assign rebase_hit_s4 = pipe_state_update_s4.valid && pipe_state_update_s4.rebase &&
            (pipe_state_update_s4.port == PORT_W'(port)) &&
            (pipe_state_update_s4.target_tenant == TENANT_W'(tenant)) &&
            (pipe_state_update_s4.rebase_calendar == cal_sel_e'(calendar));

        assign state_enable_s4 = rebase_hit_s4 || clear_hit_s4 || target_hit_s4;

        // A move within one calendar clears and sets in the same cycle. A base
        // moved by a pop or wait move is written ahead of its list update.
        always_comb begin
          state_next_s4 = tenant_state[port][tenant][calendar];
          if (rebase_hit_s4) begin
            state_next_s4.base = pipe_state_update_s4.rebase_base;
          end
          if (clear_hit_s4) begin
            state_next_s4.map    = state_next_s4.map & ~clear_mask_s4.map;
            state_next_s4.spans  = state_next_s4.spans & ~clear_mask_s4.spans;
            state_next_s4.blocks = state_next_s4.blocks & ~clear_mask_s4.blocks;
            state_next_s4.late   = state_next_s4.late && !clear_mask_s4.late;
          end
          if (target_hit_s4) begin
            state_next_s4.map    = state_next_s4.map | set_mask_s4.map;
            state_next_s4.spans  = state_next_s4.spans | set_mask_s4.spans;
            state_next_s4.blocks = state_next_s4.blocks | set_mask_s4.blocks;
            state_next_s4.late   = state_next_s4.late || set_mask_s4.late;
            if (pipe_state_update_s4.base_write) begin
              state_next_s4.base = pipe_state_update_s4.target_base;
            end
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tenant_state[port][tenant][calendar] <= '0;
          end else if (state_enable_s4) begin
            tenant_state[port][tenant][calendar] <= state_next_s4;
          end
        end
      end

      // Occupancy
      logic occupied_next;

      assign occupied_next = calendar_occupied(
          tenant_state[port][tenant][CAL_SEL_READY]
      ) || calendar_occupied(
          tenant_state[port][tenant][CAL_SEL_WAIT]
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cal_tcs_occupied[port][tenant] <= 1'b0;
        end else begin
          cal_tcs_occupied[port][tenant] <= occupied_next;
        end
      end
    end
  end

endmodule
