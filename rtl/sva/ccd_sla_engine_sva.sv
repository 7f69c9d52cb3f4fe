// =============================================================================
// ccd_sla_engine_sva.sv
// Checker for the pass
// =============================================================================

module ccd_sla_engine_sva
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic               [       PORT_W-1:0]                   seq_wheel_port,
    input ccd_pkg::phase_e    [        PORTS-1:0]                   seq_all_phase,
    input logic               [        PORTS-1:0]                   seq_all_abort,
    input logic                                                     sla_seq_init_done,
    input logic               [        PORTS-1:0]                   sla_seq_done,
    input logic               [        PORTS-1:0][CUT_VISITS_W-1:0] sla_seq_visits,
    input logic                                                     sla_cfg_tcont_req_valid,
    input logic               [       PORT_W-1:0]                   sla_cfg_tcont_req_port,
    input logic               [      TCONT_W-1:0]                   sla_cfg_tcont_req_index,
    input logic                                                     cfg_sla_tcont_rsp_valid,
    input logic                                                     ing_sla_dem_rsp_valid,
    input ccd_pkg::port_cfg_t [        PORTS-1:0]                   cfg_all_port,
    input logic                                                     sla_pck_alloc_valid,
    input logic                                                     sla_pck_alloc_guaranteed,
    input logic               [       WORD_W-1:0]                   sla_pck_alloc_words,
    input logic                                                     sla_tns_pass_valid,
    input logic               [       WORD_W-1:0]                   sla_tns_pass_guaranteed,
    input logic               [SURPLUS_SUM_W-1:0]                   sla_tns_pass_surplus,
    input logic                                                     sla_tcs_op_valid,
    input logic                                                     sla_tcs_op_ready,
    input ccd_pkg::pass_op_t                                        sla_tcs_op,
    // Internal
    input logic                                                     sweep_active,
    input logic               [             15:0]                   pipe_valid,
    input logic               [        PORTS-1:0]                   pass_begin,
    input logic               [        PORTS-1:0]                   port_issue,
    input logic               [        PORTS-1:0]                   port_poll,
    input logic               [        PORTS-1:0][  POLL_CNT_W-1:0] poll_count,
    input logic               [        PORTS-1:0][     VISIT_W-1:0] visit_count,
    input logic                                                     op_push_s15,
    input logic                                                     op_queue_ready,
    input logic               [         WORD_W:0]                   grant_s14,
    input logic               [     BUCKET_W-1:0]                   nonassured_bucket_s10,
    input logic               [     BUCKET_W-1:0]                   charge_na_s10,
    input logic                                                     buckets_valid_s10
);

  localparam int unsigned DemandStage = 8;
  localparam int unsigned DecisionStage = 14;
  localparam int unsigned ConfigLatency = 3;

  // Cycles since reset release, saturating at the longest look-back
  logic [1:0] released_cycles;

  ccd_release_count_sva #(
      .LIMIT(ConfigLatency)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released_cycles)
  );

  // ===========================================================================
  // Reads
  // ===========================================================================

  config_request_in_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_cfg_tcont_req_valid |-> (sla_cfg_tcont_req_port == seq_wheel_port));

  config_response_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_sla_tcont_rsp_valid == ((released_cycles >= 2'(ConfigLatency)) &&
                                $past(sla_cfg_tcont_req_valid, ConfigLatency)));

  demand_response_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_sla_dem_rsp_valid == pipe_valid[DemandStage]);

  no_visit_before_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) sla_cfg_tcont_req_valid |-> !sweep_active);

  init_done_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) sla_seq_init_done |=> sla_seq_init_done);

  // ===========================================================================
  // Grants and surplus
  // ===========================================================================

  grant_fits_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_valid[DecisionStage] |-> !grant_s14[WORD_W]);

  alloc_at_least_min_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_pck_alloc_valid |-> sla_pck_alloc_guaranteed && (sla_pck_alloc_words >= WORD_W'(MIN_GRANT)));

  guaranteed_zero_or_min_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tns_pass_valid |->
    (sla_tns_pass_guaranteed == '0) || (sla_tns_pass_guaranteed >= WORD_W'(MIN_GRANT)));

  surplus_zero_or_min_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tns_pass_valid |->
    (sla_tns_pass_surplus == '0) || (sla_tns_pass_surplus >= SURPLUS_SUM_W'(MIN_GRANT)));

  tenant_pass_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tns_pass_valid |-> (sla_tns_pass_guaranteed != '0) || (sla_tns_pass_surplus != '0));

  // The charge never takes more than the offer left in the bucket
  nonassured_charge_covered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    buckets_valid_s10 |-> (charge_na_s10 <= nonassured_bucket_s10));

  // ===========================================================================
  // Scheduler operations
  // ===========================================================================

  op_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tcs_op_valid && !sla_tcs_op_ready |=> sla_tcs_op_valid && $stable(
      sla_tcs_op
  ));

  op_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) sla_tcs_op_valid |-> !$isunknown(
      sla_tcs_op
  ));

  op_leave_without_surplus_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tcs_op_valid |-> (sla_tcs_op.leave == ((sla_tcs_op.na == '0) && (sla_tcs_op.be == '0))));

  op_surplus_zero_or_min_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_tcs_op_valid |->
    ((SURPLUS_SUM_W'(sla_tcs_op.na) + SURPLUS_SUM_W'(sla_tcs_op.be)) == '0) ||
    ((SURPLUS_SUM_W'(sla_tcs_op.na) + SURPLUS_SUM_W'(sla_tcs_op.be)) >=
     SURPLUS_SUM_W'(MIN_GRANT)));

  op_queue_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_push_s15 |-> op_queue_ready);

  // ===========================================================================
  // Visits
  // ===========================================================================

  // One visit per T-CONT and build, tracked from the start of each pass
  logic [PORTS-1:0][TCONTS-1:0] visited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (pass_begin[port]) begin
          visited[port] <= '0;
        end else if (port_issue[port]) begin
          visited[port][sla_cfg_tcont_req_index] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    one_visit_per_build_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_issue[port] |-> !visited[port][sla_cfg_tcont_req_index]);

    visit_only_in_pass_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_issue[port] |-> (seq_all_phase[port] == PHASE_PASS) || seq_all_abort[port]);

    visits_bounded_a :
    assert property (@(posedge clk) disable iff (!rst_n) int'(visit_count[port]) <= TCONTS);

    // A done in the abort cycle reports a pass that ended in the sync cycle
    done_after_every_visit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      sla_seq_done[port] |-> ((seq_all_phase[port] == PHASE_PASS) || seq_all_abort[port]) &&
      (visited[port] == '1));

    polls_within_budget_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_poll[port] |-> ({1'b0, poll_count[port]} < cfg_all_port[port].poll_budget));

    // The visit count of a cut pass holds from the cycle after the abort
    // until the next pass begins
    logic visits_frozen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        visits_frozen <= 1'b0;
      end else begin
        visits_frozen <= seq_all_abort[port] || (visits_frozen && !pass_begin[port]);
      end
    end

    cut_visits_frozen_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      visits_frozen && !pass_begin[port] |=> $stable(
        sla_seq_visits[port]
    ));
  end

endmodule

bind ccd_sla_engine ccd_sla_engine_sva u_ccd_sla_engine_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .seq_wheel_port          (seq_wheel_port),
    .seq_all_phase           (seq_all_phase),
    .seq_all_abort           (seq_all_abort),
    .sla_seq_init_done       (sla_seq_init_done),
    .sla_seq_done            (sla_seq_done),
    .sla_seq_visits          (sla_seq_visits),
    .sla_cfg_tcont_req_valid (sla_cfg_tcont_req_valid),
    .sla_cfg_tcont_req_port  (sla_cfg_tcont_req_port),
    .sla_cfg_tcont_req_index (sla_cfg_tcont_req_index),
    .cfg_sla_tcont_rsp_valid (cfg_sla_tcont_rsp_valid),
    .ing_sla_dem_rsp_valid   (ing_sla_dem_rsp_valid),
    .cfg_all_port            (cfg_all_port),
    .sla_pck_alloc_valid     (sla_pck_alloc_valid),
    .sla_pck_alloc_guaranteed(sla_pck_alloc.guaranteed),
    .sla_pck_alloc_words     (sla_pck_alloc.words),
    .sla_tns_pass_valid      (sla_tns_pass_valid),
    .sla_tns_pass_guaranteed (sla_tns_pass_guaranteed),
    .sla_tns_pass_surplus    (sla_tns_pass_surplus),
    .sla_tcs_op_valid        (sla_tcs_op_valid),
    .sla_tcs_op_ready        (sla_tcs_op_ready),
    .sla_tcs_op              (sla_tcs_op),
    .sweep_active            (sweep_active),
    .pipe_valid              (pipe_valid),
    .pass_begin              (pass_begin),
    .port_issue              (port_issue),
    .port_poll               (port_poll),
    .poll_count              (poll_count),
    .visit_count             (visit_count),
    .op_push_s15             (op_push_s15),
    .op_queue_ready          (op_queue_ready),
    .grant_s14               (grant_s14),
    .nonassured_bucket_s10   (u_buckets.nonassured_bucket_s10),
    .charge_na_s10           (u_buckets.charge_na_s10),
    .buckets_valid_s10       (u_buckets.stage_valid[10])
);
