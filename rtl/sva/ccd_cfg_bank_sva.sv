// =============================================================================
// ccd_cfg_bank_sva.sv
// Checker for the configuration bank
// =============================================================================

module ccd_cfg_bank_sva
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [PORT_W-1:0] seq_wheel_port,
    input logic   [PORT_W-1:0] wheel_port_q,
    input phase_e [ PORTS-1:0] seq_all_phase,
    input logic   [ PORTS-1:0] seq_all_phase_start,
    input logic                cfg_seq_init_done,
    input logic   [ PORTS-1:0] cfg_seq_done,
    input logic   [ PORTS-1:0] cfg_seq_decided,

    input logic               sla_cfg_tcont_req_valid,
    input logic [ PORT_W-1:0] sla_cfg_tcont_req_port,
    input logic [TCONT_W-1:0] sla_cfg_tcont_req_index,
    input logic               cfg_sla_tcont_rsp_valid,

    input logic [PORTS-1:0] cfg_all_flip,

    input logic                 reg_cfg_ind_valid,
    input ind_op_e              reg_cfg_ind_op,
    input logic    [PORT_W-1:0] reg_cfg_ind_port,
    input logic                 cfg_reg_ind_done,
    input result_e              cfg_reg_ind_result,
    input logic                 reg_cfg_cmd_valid,
    input cmd_op_e              reg_cfg_cmd_op,
    input logic                 cfg_reg_cmd_done,
    input logic    [ PORTS-1:0] cfg_reg_commit_pending,
    input logic    [ PORTS-1:0] cfg_reg_copy_busy,

    input logic cfg_evt_commit_done,
    input logic cfg_evt_commit_rejected,

    input logic             bank_large_op_valid,
    input logic             bank_small_write_valid,
    input logic             request_write,
    input logic [PORTS-1:0] flip_q,
    input logic [PORTS-1:0] discard_q,
    input logic             bank_adm_start,
    input logic             adm_bank_done
);

  localparam int IndirectLimit = 64;
  localparam int AdmissionLimit = 64;
  localparam int PassLatency = 3;

  // Cycles since reset release, saturating at the longest look-back
  logic [1:0] released_cycles;

  ccd_release_count_sva #(
      .LIMIT(PassLatency)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released_cycles)
  );

  // ---------------------------------------------------------------------------
  // Pass reads
  // ---------------------------------------------------------------------------

  pass_in_own_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_cfg_tcont_req_valid |-> sla_cfg_tcont_req_port == seq_wheel_port);

  // The local copy of the wheel matches the sequencer's in every cycle
  wheel_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) wheel_port_q == seq_wheel_port);

  pass_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_cfg_tcont_req_valid |-> cfg_seq_init_done);

  pass_valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sla_cfg_tcont_req_valid));

  pass_request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) sla_cfg_tcont_req_valid |-> !$isunknown(
      sla_cfg_tcont_req_index
  ));

  pass_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_cfg_tcont_req_valid |-> ##PassLatency cfg_sla_tcont_rsp_valid);

  pass_response_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_sla_tcont_rsp_valid |->
      (released_cycles >= 2'(PassLatency)) && $past(sla_cfg_tcont_req_valid, PassLatency));

  // ---------------------------------------------------------------------------
  // Boundary and generations
  // ---------------------------------------------------------------------------

  one_decision_per_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cfg_seq_decided));

  flip_is_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_all_flip & ~cfg_seq_decided) == '0);

  done_is_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_seq_done & ~cfg_seq_decided) == '0);

  // A decision in the cycle of the next boundary start or the one before it
  // belongs to the cut build and gives no done. Every other decision ends
  // the boundary phase of its build.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic       boundary_begins;
    logic [1:0] boundary_begun_q;

    assign boundary_begins = seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_begun_q <= '0;
      end else begin
        boundary_begun_q <= {boundary_begun_q[0], boundary_begins};
      end
    end

    no_done_for_cut_decision_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      boundary_begun_q != '0 |-> !cfg_seq_done[port]);

    done_unless_cut_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_seq_decided[port] && !cfg_seq_done[port] |-> boundary_begun_q != '0);
  end

  commit_events_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cfg_evt_commit_done && cfg_evt_commit_rejected));

  flip_needs_pending_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flip_q & ~({PORTS{released_cycles != '0}} & $past(cfg_reg_commit_pending))) == '0);

  pending_and_copy_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_reg_commit_pending & cfg_reg_copy_busy) == '0);

  discard_only_when_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (released_cycles == '0) ||
    ((discard_q & ($past(cfg_reg_commit_pending) | $past(cfg_reg_copy_busy))) == '0));

  copy_follows_flip_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (released_cycles == '0) || ((($past(flip_q) | $past(discard_q)) & ~cfg_reg_copy_busy) == '0));

  // ---------------------------------------------------------------------------
  // Host requests
  // ---------------------------------------------------------------------------

  no_write_into_closed_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_large_op_valid || bank_small_write_valid) && request_write |->
      !cfg_reg_commit_pending[reg_cfg_ind_port] && !cfg_reg_copy_busy[reg_cfg_ind_port]);

  closed_write_is_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_cfg_ind_valid && reg_cfg_ind_op == IND_WRITE &&
      (cfg_reg_commit_pending[reg_cfg_ind_port] || cfg_reg_copy_busy[reg_cfg_ind_port]) |=>
      cfg_reg_ind_done && cfg_reg_ind_result == RESULT_BUSY);

  admission_one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_adm_start |-> reg_cfg_cmd_valid && reg_cfg_cmd_op == CMD_COMMIT);

  int   indirect_waited_q;
  logic indirect_open_q;
  int   admission_waited_q;
  logic admission_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      indirect_open_q    <= 1'b0;
      indirect_waited_q  <= 0;
      admission_open_q   <= 1'b0;
      admission_waited_q <= 0;
    end else begin
      if (reg_cfg_ind_valid) begin
        indirect_open_q <= 1'b1;
      end else if (cfg_reg_ind_done) begin
        indirect_open_q <= 1'b0;
      end
      indirect_waited_q <= indirect_open_q ? indirect_waited_q + 1 : 0;
      if (bank_adm_start) begin
        admission_open_q <= 1'b1;
      end else if (adm_bank_done) begin
        admission_open_q <= 1'b0;
      end
      admission_waited_q <= admission_open_q ? admission_waited_q + 1 : 0;
    end
  end

  indirect_request_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cfg_ind_valid |-> !indirect_open_q);

  indirect_within_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) indirect_waited_q <= IndirectLimit);

  admission_start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) bank_adm_start |-> !admission_open_q);

  admission_within_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) admission_waited_q <= AdmissionLimit);

  command_answered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_reg_cmd_done |->
      (released_cycles != '0) && ($past(reg_cfg_cmd_valid) || $past(adm_bank_done)));

endmodule

bind ccd_cfg_bank ccd_cfg_bank_sva u_ccd_cfg_bank_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .seq_wheel_port         (seq_wheel_port),
    .wheel_port_q           (wheel_port_q),
    .seq_all_phase          (seq_all_phase),
    .seq_all_phase_start    (seq_all_phase_start),
    .cfg_seq_init_done      (cfg_seq_init_done),
    .cfg_seq_done           (cfg_seq_done),
    .cfg_seq_decided        (cfg_seq_decided),
    .sla_cfg_tcont_req_valid(sla_cfg_tcont_req_valid),
    .sla_cfg_tcont_req_port (sla_cfg_tcont_req_port),
    .sla_cfg_tcont_req_index(sla_cfg_tcont_req_index),
    .cfg_sla_tcont_rsp_valid(cfg_sla_tcont_rsp_valid),
    .cfg_all_flip           (cfg_all_flip),
    .reg_cfg_ind_valid      (reg_cfg_ind_valid),
    .reg_cfg_ind_op         (reg_cfg_ind_op),
    .reg_cfg_ind_port       (reg_cfg_ind_port),
    .cfg_reg_ind_done       (cfg_reg_ind_done),
    .cfg_reg_ind_result     (cfg_reg_ind_result),
    .reg_cfg_cmd_valid      (reg_cfg_cmd_valid),
    .reg_cfg_cmd_op         (reg_cfg_cmd_op),
    .cfg_reg_cmd_done       (cfg_reg_cmd_done),
    .cfg_reg_commit_pending (cfg_reg_commit_pending),
    .cfg_reg_copy_busy      (cfg_reg_copy_busy),
    .cfg_evt_commit_done    (cfg_evt_commit_done),
    .cfg_evt_commit_rejected(cfg_evt_commit_rejected),
    .bank_large_op_valid    (bank_large_op_valid),
    .bank_small_write_valid (bank_small_write_valid),
    .request_write          (request_write),
    .flip_q                 (flip_q),
    .discard_q              (discard_q),
    .bank_adm_start         (bank_adm_start),
    .adm_bank_done          (adm_bank_done)
);
