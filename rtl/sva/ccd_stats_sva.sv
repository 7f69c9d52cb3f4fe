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

    input logic   [PORT_W-1:0]              seq_wheel_port,
    input logic   [ PORTS-1:0]              frame_sync,
    input phase_e [ PORTS-1:0]              seq_all_phase,
    input logic   [ PORTS-1:0]              cfg_all_flip,
    input logic   [ PORTS-1:0]              flush_port_q,
    input logic   [ PORTS-1:0]              accepted_q,
    input logic   [ PORTS-1:0]              rejected_q,
    input logic   [ PORTS-1:0]              overrun_q,
    input logic   [       4:0][  PORTS-1:0] sync_delay_q,
    input logic   [       2:0][  PORTS-1:0] build_delay_q,
    input logic   [       2:0][  PORTS-1:0] overrun_delay_q,
    input logic   [ PORTS-1:0]              tenant_copy_armed_q,
    input logic   [ PORTS-1:0][TENANTS-1:0] tenant_copy_pending_q,
    input logic   [ PORTS-1:0]              port_copy_pending_q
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

  // Cycles from a sync to its capture, in which no count of the sync itself
  // may reach the port counters
  logic [PORTS-1:0] before_capture;
  logic [PORTS-1:0] copy_window;
  logic [PORTS-1:0] cut_q;

  assign before_capture = frame_sync | sync_delay_q[0] | sync_delay_q[1] | sync_delay_q[2] |
      sync_delay_q[3];

  // Overrun at the latest sync of the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      cut_q <= (cut_q & ~frame_sync) | overrun_q;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_window
    assign copy_window[port] = (tenant_copy_armed_q[port] &&
        (seq_all_phase[port] != PHASE_BOUNDARY || cut_q[port])) || (|tenant_copy_pending_q[port]);

    flip_in_boundary_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_all_flip[port] |-> seq_all_phase[port] == PHASE_BOUNDARY);

    copies_done_before_next_flip_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      accepted_q[port] |-> !tenant_copy_armed_q[port] && !port_copy_pending_q[port] &&
        tenant_copy_pending_q[port] == '0);
  end

  // Copies end within the limit of the specification
  localparam int CopyLimit = 400;

  int since_sync_q[PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        since_sync_q[port] <= CopyLimit + 1;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (frame_sync[port]) begin
          since_sync_q[port] <= 0;
        end else if (since_sync_q[port] <= CopyLimit) begin
          since_sync_q[port] <= since_sync_q[port] + 1;
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_limit
    copy_in_time_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (tenant_copy_armed_q[port] || port_copy_pending_q[port] ||
       tenant_copy_pending_q[port] != '0) |-> since_sync_q[port] < CopyLimit);
  end

  build_after_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n) (build_delay_q[2] & before_capture) == '0);

  overrun_after_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n) (overrun_delay_q[2] & before_capture) == '0);

  commit_after_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((accepted_q | rejected_q) & (before_capture | sync_delay_q[4])) == '0);

  grant_outside_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_sts_grant_valid |-> !copy_window[map_sts_grant_port]);

  // Only the beats of a build cut by an overrun may meet the copy, since
  // which of them the snapshot holds is not specified.
  beat_outside_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_sts_tenant_valid |-> !copy_window[tns_sts_tenant_port] || cut_q[tns_sts_tenant_port]);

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
    .frame_sync            (frame_sync),
    .seq_all_phase         (seq_all_phase),
    .cfg_all_flip          (cfg_all_flip),
    .flush_port_q          (flush_port_q),
    .accepted_q            (accepted_q),
    .rejected_q            (rejected_q),
    .overrun_q             (overrun_q),
    .tenant_copy_armed_q   (tenant_copy_armed_q),
    .sync_delay_q          (sync_delay_q),
    .build_delay_q         (build_delay_q),
    .overrun_delay_q       (overrun_delay_q),
    .tenant_copy_pending_q (tenant_copy_pending_q),
    .port_copy_pending_q   (port_copy_pending_q)
);
