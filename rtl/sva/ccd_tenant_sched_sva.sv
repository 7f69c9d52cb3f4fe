// ============================================================================
// ccd_tenant_sched_sva.sv  Checker for the tenant scheduler
// ============================================================================

module ccd_tenant_sched_sva
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic         [PORT_W-1:0]              seq_wheel_port,
    input logic                                   tns_pck_alloc_valid,
    input alloc_req_t                             tns_pck_alloc,
    input logic                                   tns_pck_query_valid,
    input logic         [PORT_W-1:0]              tns_pck_query_port,
    input logic                                   tns_tcs_cmd_valid,
    input sched_cmd_t                             tns_tcs_cmd,
    input logic         [ PORTS-1:0]              tns_seq_done,
    input logic                                   tns_sts_stat_valid,
    input tenant_stat_t                           tns_sts_stat,
    input logic         [ CAP_W-1:0]              capacity           [PORTS],
    input logic         [ CAP_W-1:0]              charge_overhead_s5,
    input logic         [PORT_W-1:0]              port_s0,
    input logic         [PORT_W-1:0]              port_s3,
    input tag_t                                   tenant_start       [PORTS][TENANTS],
    input logic         [ PORTS-1:0][TENANTS-1:0] start_write_s7,
    input tag_t                                   start_read_s7
);

  localparam logic [PORT_W-1:0] QueryOffset = PORT_W'(3);
  localparam logic [PORT_W-1:0] CommandOffset = PORT_W'(5);

  // ==========================================================================
  // Dispatches
  // ==========================================================================

  // Every dispatch grants at least 16 words or ends a round
  grant_or_round_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH |->
      tns_tcs_cmd.words >= WORD_W'(MIN_GRANT) || tns_tcs_cmd.end_round);

  dispatch_pairs_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid <-> (tns_tcs_cmd_valid && tns_tcs_cmd.op == SCHED_DISPATCH));

  dispatch_matches_allocation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |-> tns_pck_alloc.port == tns_tcs_cmd.port &&
      tns_pck_alloc.tenant == tns_tcs_cmd.tenant && tns_pck_alloc.words == tns_tcs_cmd.words);

  surplus_not_guaranteed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |-> !tns_pck_alloc.guaranteed);

  within_capacity_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid |->
      (CAP_W + 1)'(tns_pck_alloc.words) + (CAP_W + 1)'(charge_overhead_s5) <=
      (CAP_W + 1)'(capacity[tns_pck_alloc.port]));

  // ==========================================================================
  // Port wheel slots
  // ==========================================================================

  // The local wheel copies must track the wheel
  local_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_s0 == seq_wheel_port);

  turn_wheel_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_s3 == seq_wheel_port - QueryOffset);

  query_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_query_valid |-> tns_pck_query_port == seq_wheel_port - QueryOffset);

  command_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_tcs_cmd_valid |-> tns_tcs_cmd.port == seq_wheel_port - CommandOffset);

  stat_on_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_sts_stat_valid |-> tns_sts_stat.port == seq_wheel_port - CommandOffset);

  // ==========================================================================
  // Early tag read
  // ==========================================================================

  // The start tag read at stage 5 must still be the stored one at the write
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      start_read_current_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        start_write_s7[port][tenant] |-> start_read_s7 == tenant_start[port][tenant]);
    end
  end

  start_write_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_write_s7));

  // Unused
  logic unused_fields;
  assign unused_fields = ^{tns_pck_alloc, tns_sts_stat};

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tns_pck_alloc_valid,
        tns_pck_query_valid,
        tns_tcs_cmd_valid,
        tns_seq_done,
        tns_sts_stat_valid
      }
  ));

endmodule

bind ccd_tenant_sched ccd_tenant_sched_sva u_ccd_tenant_sched_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_wheel_port     (seq_wheel_port),
    .tns_pck_alloc_valid(tns_pck_alloc_valid),
    .tns_pck_alloc      (tns_pck_alloc),
    .tns_pck_query_valid(tns_pck_query_valid),
    .tns_pck_query_port (tns_pck_query_port),
    .tns_tcs_cmd_valid  (tns_tcs_cmd_valid),
    .tns_tcs_cmd        (tns_tcs_cmd),
    .tns_seq_done       (tns_seq_done),
    .tns_sts_stat_valid (tns_sts_stat_valid),
    .tns_sts_stat       (tns_sts_stat),
    .capacity           (capacity),
    .charge_overhead_s5 (charge_s5.overhead),
    .port_s0            (port_s0),
    .port_s3            (port_s3),
    .tenant_start       (tenant_start),
    .start_write_s7     (start_write_s7),
    .start_read_s7      (tag_s7.start)
);
