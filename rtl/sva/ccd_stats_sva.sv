// =============================================================================
// ccd_stats_sva.sv
// Checker for the statistics counters
// =============================================================================

module ccd_stats_sva
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sts_seq_init_done,

    input logic                map_sts_grant_valid,
    input logic [  PORT_W-1:0] map_sts_grant_port,
    input logic [TENANT_W-1:0] map_sts_grant_tenant,
    input logic                tns_sts_tenant_valid,
    input logic [  PORT_W-1:0] tns_sts_tenant_port,
    input logic [TENANT_W-1:0] tns_sts_tenant_index,
    input logic [  STAT_W-1:0] tns_sts_tenant_surplus,

    input logic reg_sts_read_valid,
    input logic sts_reg_read_done,
    input logic sweep_active_q,

    input logic [PORT_W-1:0] seq_wheel_port,
    input logic [ PORTS-1:0] flush_port_q,
    input logic [ PORTS-1:0] build_q,
    input logic [ PORTS-1:0] accepted_q,
    input logic [ PORTS-1:0] snapshot_active_q
);

  localparam int ReadLimit = 24;
  localparam int FlushInterval = TENANTS * PORTS;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  grant_valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(map_sts_grant_valid));

  grant_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_sts_grant_valid |-> !$isunknown(
      {map_sts_grant_port, map_sts_grant_tenant}
  ));

  tenant_valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tns_sts_tenant_valid));

  tenant_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) tns_sts_tenant_valid |-> !$isunknown(
      {tns_sts_tenant_port, tns_sts_tenant_index}
  ));

  // The surplus accumulators hold two beats, so one tenant of one port may
  // report at most once per flush interval of 128 cycles.
  int since_beat_q[PORTS][TENANTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int tenant = 0; tenant < TENANTS; tenant++) begin
          since_beat_q[port][tenant] <= FlushInterval;
        end
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        for (int tenant = 0; tenant < TENANTS; tenant++) begin
          if (tns_sts_tenant_valid && tns_sts_tenant_port == PORT_W'(port) &&
              tns_sts_tenant_index == TENANT_W'(tenant)) begin
            since_beat_q[port][tenant] <= 0;
          end else if (since_beat_q[port][tenant] < FlushInterval) begin
            since_beat_q[port][tenant] <= since_beat_q[port][tenant] + 1;
          end
        end
      end
    end
  end

  surplus_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_sts_tenant_valid |-> tns_sts_tenant_surplus < STAT_W'(2 ** SURPLUS_W));

  tenant_beat_rate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_sts_tenant_valid |-> since_beat_q[tns_sts_tenant_port][tns_sts_tenant_index] >=
      FlushInterval);

  // ---------------------------------------------------------------------------
  // Host reads
  // ---------------------------------------------------------------------------

  logic read_open_q;
  int   read_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q   <= 1'b0;
      read_waited_q <= 0;
    end else begin
      if (reg_sts_read_valid) begin
        read_open_q <= 1'b1;
      end else if (sts_reg_read_done) begin
        read_open_q <= 1'b0;
      end
      read_waited_q <= read_open_q ? read_waited_q + 1 : 0;
    end
  end

  read_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) reg_sts_read_valid |-> sts_seq_init_done);

  one_read_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) reg_sts_read_valid |-> !read_open_q);

  read_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_waited_q <= ReadLimit);

  read_answer_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n) sts_reg_read_done |-> read_open_q);

  sweep_ends_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_active_q |=> !sweep_active_q);

  // ---------------------------------------------------------------------------
  // Flush wheel
  // ---------------------------------------------------------------------------

  flush_on_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_port_q == (sweep_active_q ? '0 : (PORTS'(1) << seq_wheel_port)));

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------

  // The copy takes exactly one build off the port entry, which must be the
  // build of the accepting sync and already counted.
  logic [PORTS-1:0] build_armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_armed_q <= '0;
    end else begin
      build_armed_q <= (build_armed_q & ~accepted_q) | build_q;
    end
  end

  commit_after_its_build_a :
  assert property (@(posedge clk) disable iff (!rst_n) (accepted_q & ~build_armed_q) == '0);

  no_build_during_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (build_q & (accepted_q | snapshot_active_q)) == '0);

endmodule

bind ccd_stats ccd_stats_sva u_ccd_stats_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sts_seq_init_done     (sts_seq_init_done),
    .map_sts_grant_valid   (map_sts_grant_valid),
    .map_sts_grant_port    (map_sts_grant_port),
    .map_sts_grant_tenant  (map_sts_grant_tenant),
    .tns_sts_tenant_valid  (tns_sts_stat_valid),
    .tns_sts_tenant_port   (beat.port),
    .tns_sts_tenant_index  (beat.tenant),
    .tns_sts_tenant_surplus(beat.surplus_words),
    .reg_sts_read_valid    (reg_sts_read_valid),
    .sts_reg_read_done     (sts_reg_read_done),
    .sweep_active_q        (sweep_active_q),
    .seq_wheel_port        (seq_wheel_port),
    .flush_port_q          (flush_port_q),
    .build_q               (build_q),
    .accepted_q            (accepted_q),
    .snapshot_active_q     (snapshot_active_q)
);
