// =============================================================================
// ccd_report_ingest_sva.sv
// Checker for the report ingest
// =============================================================================

module ccd_report_ingest_sva
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_axis_report_tvalid,
    input logic                                s_axis_report_tready,
    input logic                   [      63:0] s_axis_report_tdata,
    input logic                   [PORT_W-1:0] s_axis_report_tid,
    input logic                   [PORT_W-1:0] seq_wheel_port,
    input logic                                seq_all_init_done,
    input ccd_pkg::phase_e        [ PORTS-1:0] seq_all_phase,
    input logic                                ing_seq_init_done,
    input logic                   [ PORTS-1:0] ing_seq_done,
    input logic                                map_ing_hist_valid,
    input logic                   [PORT_W-1:0] map_ing_hist_port,
    input logic                                sla_ing_dem_req_valid,
    input logic                   [PORT_W-1:0] sla_ing_dem_req_port,
    input logic                                ing_sla_dem_rsp_valid,
    input logic                   [ OCC_W-1:0] ing_sla_dem_rsp_demand,
    input logic                                ing_evt_stale,
    // Internal
    input logic                                sweep_active,
    input logic                                input_push_s1,
    input logic                                report_fifo_ready,
    input logic                   [ PORTS-1:0] hist_fifo_ready,
    input logic                                lane_b_record_s0,
    input logic                                lane_a_record_s0,
    input ccd_pass_pkg::lane_op_e              lane_b_op_s1,
    input ccd_pass_pkg::lane_op_e              lane_a_op_s1,
    input ccd_pass_pkg::lane_op_e              lane_a_op_s3,
    input logic                                lane_a_reporting_s3,
    input logic                   [ OCC_W-1:0] lane_a_report_occ_s3,
    input logic                   [ PORTS-1:0] bank_enable,
    input logic                   [ PORTS-1:0] fence_open,
    input logic                   [       7:0] accepted_count,
    input logic                   [       7:0] processed_count
);

  localparam logic [PORT_W-1:0] LaneAOffset = PORT_W'(4);
  localparam int unsigned InFlightMax = 5;
  localparam int unsigned DemandLatency = 4;

  // Cycles since reset release, saturating at the longest look-back
  logic [2:0] released_cycles;

  ccd_release_count_sva #(
      .LIMIT(DemandLatency)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released_cycles)
  );

  // ===========================================================================
  // Report stream
  // ===========================================================================

  ready_low_until_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !seq_all_init_done |-> !s_axis_report_tready);

  ready_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_report_tready));

  transfer_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_report_tvalid && s_axis_report_tready |->
    !$isunknown(
      {s_axis_report_tdata, s_axis_report_tid}
  ));

  // Room for the record in the input register is kept by the ready
  report_push_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) input_push_s1 |-> report_fifo_ready);

  report_in_flight_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    8'(accepted_count - processed_count) <= 8'(InFlightMax));

  // ===========================================================================
  // History and demand channels
  // ===========================================================================

  // At most one history update per port and turn keeps each queue from filling
  hist_queue_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_ing_hist_valid |-> hist_fifo_ready[map_ing_hist_port]);

  demand_request_in_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_ing_dem_req_valid |-> (sla_ing_dem_req_port == PORT_W'(seq_wheel_port - LaneAOffset)));

  demand_response_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_sla_dem_rsp_valid == ((released_cycles >= 3'(DemandLatency)) &&
                              $past(sla_ing_dem_req_valid, DemandLatency)));

  demand_response_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ing_sla_dem_rsp_valid |-> !$isunknown(
      ing_sla_dem_rsp_demand
  ));

  // The entry update takes an unknown operation as no operation, which is
  // only allowed before reset
  lane_op_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lane_b_op_s1, lane_a_op_s1}));

  no_demand_before_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) sla_ing_dem_req_valid |-> !sweep_active);

  // Demand never exceeds the report, or the 16-bit estimate
  demand_within_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_a_op_s3 == LANE_OP_DEMAND) && lane_a_reporting_s3 |=>
    (ing_sla_dem_rsp_demand <= $past(
      lane_a_report_occ_s3
  )));

  demand_within_estimate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_a_op_s3 == LANE_OP_DEMAND) && !lane_a_reporting_s3 |=>
    (ing_sla_dem_rsp_demand <= OCC_W'(WORD_MAX)));

  stale_only_on_visit_a :
  assert property (@(posedge clk) disable iff (!rst_n) ing_evt_stale |-> ing_sla_dem_rsp_valid);

  // ===========================================================================
  // Banks and lanes
  // ===========================================================================

  one_record_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_b_record_s0 && lane_a_record_s0));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [PORT_W-1:0] offset;

    assign offset = seq_wheel_port - PORT_W'(port);

    bank_slot_plan_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_enable[port] && !sweep_active |-> offset inside {3'd0, 3'd2, 3'd4, 3'd7});

    done_in_boundary_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_seq_done[port] |-> (seq_all_phase[port] == PHASE_BOUNDARY));

    done_closes_fence_a :
    assert property (@(posedge clk) disable iff (!rst_n) ing_seq_done[port] |-> !fence_open[port]);
  end

  init_done_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) ing_seq_init_done |=> ing_seq_init_done);

  init_done_after_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) ing_seq_init_done |-> !sweep_active);

endmodule

bind ccd_report_ingest ccd_report_ingest_sva u_ccd_report_ingest_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axis_report_tvalid  (s_axis_report_tvalid),
    .s_axis_report_tready  (s_axis_report_tready),
    .s_axis_report_tdata   (s_axis_report_tdata),
    .s_axis_report_tid     (s_axis_report_tid),
    .seq_wheel_port        (seq_wheel_port),
    .seq_all_init_done     (seq_all_init_done),
    .seq_all_phase         (seq_all_phase),
    .ing_seq_init_done     (ing_seq_init_done),
    .ing_seq_done          (ing_seq_done),
    .map_ing_hist_valid    (map_ing_hist_valid),
    .map_ing_hist_port     (map_ing_hist.port),
    .sla_ing_dem_req_valid (sla_ing_dem_req_valid),
    .sla_ing_dem_req_port  (sla_ing_dem_req_port),
    .ing_sla_dem_rsp_valid (ing_sla_dem_rsp_valid),
    .ing_sla_dem_rsp_demand(ing_sla_dem_rsp_demand),
    .ing_evt_stale         (ing_evt_stale),
    .sweep_active          (sweep_active),
    .input_push_s1         (input_push_s1),
    .report_fifo_ready     (report_fifo_ready),
    .hist_fifo_ready       (hist_fifo_ready),
    .lane_b_record_s0      (lane_b_record_s0),
    .lane_a_record_s0      (lane_a_record_s0),
    .lane_b_op_s1          (lane_b_op_s1),
    .lane_a_op_s1          (lane_a_op_s1),
    .lane_a_op_s3          (lane_a_op_s3),
    .lane_a_reporting_s3   (lane_a_reporting_s3),
    .lane_a_report_occ_s3  (lane_a_entry_s3.report_occ),
    .bank_enable           (bank_enable),
    .fence_open            (fence_open),
    .accepted_count        (accepted_count),
    .processed_count       (processed_count)
);
