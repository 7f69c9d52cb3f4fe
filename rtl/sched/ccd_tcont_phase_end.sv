// ============================================================================
// ccd_tcont_phase_end.sv  Per-port sequence closing a surplus phase
// ============================================================================

module ccd_tcont_phase_end
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    tcs_phase_cmd_valid,
    input  sched_cmd_t                              tcs_phase_cmd,
    input  logic         [PORT_W-1:0]               tcs_phase_port_s0,
    input  logic                                    tcs_phase_take_s0,
    input  logic         [ PORTS-1:0][ TENANTS-1:0] tcs_phase_current_valid,
    input  logic         [ PORTS-1:0][ TENANTS-1:0] tcs_phase_current_served,
    input  logic         [ PORTS-1:0][ TENANTS-1:0] tcs_phase_next_valid,
    input  logic         [ PORTS-1:0][ TENANTS-1:0] tcs_phase_select_pending,
    input  aside_count_t [ PORTS-1:0]               tcs_phase_aside_count,
    input  logic         [ PORTS-1:0]               tcs_phase_port_idle,
    output phase_end_e   [ PORTS-1:0]               phase_tcs_state,
    output logic         [ PORTS-1:0][TENANT_W-1:0] phase_tcs_tenant,
    output logic                                    phase_tcs_ready_s0,
    output logic         [ PORTS-1:0]               phase_tcs_done
);

  // ==========================================================================
  // Step of the slot port
  // ==========================================================================

  logic       [  PORT_W-1:0] port_s0;
  phase_end_e                state_s0;
  logic       [TENANT_W-1:0] tenant_s0;
  logic                      current_s0;
  logic                      served_s0;
  logic                      next_s0;
  logic                      pending_s0;
  logic                      ready_s0;
  logic                      wait_s0;

  assign port_s0    = tcs_phase_port_s0;
  assign state_s0   = phase_tcs_state[port_s0];
  assign tenant_s0  = phase_tcs_tenant[port_s0];
  assign current_s0 = tcs_phase_current_valid[port_s0][tenant_s0];
  assign served_s0  = tcs_phase_current_served[port_s0][tenant_s0];
  assign next_s0    = tcs_phase_next_valid[port_s0][tenant_s0];
  assign pending_s0 = tcs_phase_select_pending[port_s0][tenant_s0];

  // A step of a tenant waits until its selection has returned, and a step
  // with nothing to do moves on without a slot.
  always_comb begin
    ready_s0 = 1'b0;
    wait_s0  = 1'b0;
    unique case (state_s0)
      PHASE_END_CURRENT: begin
        ready_s0 = current_s0 && served_s0 && !pending_s0;
        wait_s0  = pending_s0;
      end
      PHASE_END_NEXT: begin
        ready_s0 = next_s0 && !pending_s0;
        wait_s0  = pending_s0;
      end
      PHASE_END_RESTORE: begin
        ready_s0 = current_s0 && !served_s0 && !pending_s0;
        wait_s0  = pending_s0;
      end
      PHASE_END_ASIDE: ready_s0 = tcs_phase_aside_count[port_s0] != '0;
      default:         ;
    endcase
  end

  assign phase_tcs_ready_s0 = ready_s0;

  // ==========================================================================
  // Sequence per port
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic slot;
    logic start;
    logic step;

    assign slot = tcs_phase_port_s0 == PORT_W'(port);
    assign start = tcs_phase_cmd_valid && tcs_phase_cmd.port == PORT_W'(port) &&
                   tcs_phase_cmd.op == SCHED_END_PHASE;
    assign step = slot && (tcs_phase_take_s0 || (!ready_s0 && !wait_s0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_tcs_state[port]  <= PHASE_END_IDLE;
        phase_tcs_tenant[port] <= '0;
        phase_tcs_done[port]   <= 1'b0;
      end else begin
        phase_tcs_done[port] <= 1'b0;
        unique case (phase_tcs_state[port])
          PHASE_END_IDLE: begin
            if (start) begin
              phase_tcs_state[port]  <= PHASE_END_SETTLE;
              phase_tcs_tenant[port] <= '0;
            end
          end
          // The close is handed over before the port's last command and
          // answers have settled, and starts only once they have
          PHASE_END_SETTLE: begin
            if (tcs_phase_port_idle[port]) phase_tcs_state[port] <= PHASE_END_CURRENT;
          end
          // Rounds that received words, then the next and the unserved
          // current T-CONTs, each a pass over the tenants
          PHASE_END_CURRENT, PHASE_END_NEXT, PHASE_END_RESTORE: begin
            if (step) begin
              phase_tcs_tenant[port] <= phase_tcs_tenant[port] + 1'b1;
              if (phase_tcs_tenant[port] == TENANT_W'(TENANTS - 1)) begin
                unique case (phase_tcs_state[port])
                  PHASE_END_CURRENT: phase_tcs_state[port] <= PHASE_END_NEXT;
                  PHASE_END_NEXT:    phase_tcs_state[port] <= PHASE_END_RESTORE;
                  default:           phase_tcs_state[port] <= PHASE_END_ASIDE;
                endcase
              end
            end
          end
          PHASE_END_ASIDE: begin
            if (slot && tcs_phase_aside_count[port] == '0) begin
              phase_tcs_state[port] <= PHASE_END_FINISH;
            end
          end
          default: begin
            if (tcs_phase_port_idle[port]) begin
              phase_tcs_state[port] <= PHASE_END_IDLE;
              phase_tcs_done[port]  <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  logic unused_command;
  assign unused_command = ^{tcs_phase_cmd.tenant, tcs_phase_cmd.words, tcs_phase_cmd.end_round,
                           tcs_phase_cmd.take, tcs_phase_cmd.spent};

endmodule
