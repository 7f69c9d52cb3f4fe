// =============================================================================
// ccd_placer_sva.sv
// Checker for the placer
// =============================================================================

module ccd_placer_sva
  import ccd_pkg::*;
#(
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic    [PORT_W-1:0]                       seq_wheel_port,
    input logic                                       seq_all_init_done,
    input phase_e  [ PORTS-1:0]                       seq_all_phase,
    input logic    [ PORTS-1:0]                       seq_all_phase_start,
    input logic    [ PORTS-1:0]                       seq_all_abort,
    input logic    [ PORTS-1:0]                       plc_seq_done,
    input logic                                       plc_cfg_tcont_req_valid,
    input logic    [PORT_W-1:0]                       plc_cfg_tcont_req_port,
    input logic                                       cfg_plc_tcont_rsp_valid,
    input logic                                       fetch_due,
    input logic    [       3:1]                       boundary_step,
    input logic                                       boundary_load,
    input logic                                       s_axis_hint_tvalid,
    input logic                                       s_axis_hint_tready,
    input logic    [      63:0]                       s_axis_hint_tdata,
    input logic    [PORT_W-1:0]                       s_axis_hint_tid,
    input logic                                       reg_plc_quiet_valid,
    input logic                                       plc_reg_quiet_done,
    input result_e                                    plc_reg_quiet_result,
    input logic                                       request_held,
    input region_t [ PORTS-1:0][     RegionSlots-1:0] plc_all_region,
    input logic    [ PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count,
    input logic    [ PORTS-1:0]                       plc_tns_cap_valid,
    input logic                                       plc_evt_late,
    input logic                                       plc_evt_dropped,
    input logic                                       plc_evt_quiet_placed,
    input logic                                       plc_evt_quiet_deferred
);

  // ---------------------------------------------------------------------------
  // Hint stream
  // ---------------------------------------------------------------------------

  ready_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_hint_tready == seq_all_init_done);

  hint_valid_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_hint_tvalid && !s_axis_hint_tready
    |=> s_axis_hint_tvalid && $stable(
      {s_axis_hint_tdata, s_axis_hint_tid}
  ));

  one_hint_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(plc_evt_late && plc_evt_dropped));

  // ---------------------------------------------------------------------------
  // T-CONT fetch and region builder
  // ---------------------------------------------------------------------------

  fetch_in_own_wheel_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    plc_cfg_tcont_req_valid |-> (plc_cfg_tcont_req_port == seq_wheel_port));

  fetch_in_boundary_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    plc_cfg_tcont_req_valid |-> (seq_all_phase[plc_cfg_tcont_req_port] == PHASE_BOUNDARY));

  fetch_answered_in_three_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_due |-> cfg_plc_tcont_rsp_valid);

  fetch_no_stray_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_plc_tcont_rsp_valid |-> fetch_due);

  // The candidates of one load are read until step 4
  builder_loads_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary_step[1] |-> !boundary_step[2] && !boundary_step[3]);

  // ---------------------------------------------------------------------------
  // Quiet-window requests
  // ---------------------------------------------------------------------------

  one_request_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) reg_plc_quiet_valid |-> !request_held);

  quiet_result_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    plc_reg_quiet_done |-> (plc_reg_quiet_result inside {RESULT_OK, RESULT_BUSY}));

  one_quiet_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(plc_evt_quiet_placed && plc_evt_quiet_deferred));

  // ---------------------------------------------------------------------------
  // Phases and regions
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    // A done in the abort cycle reports work that ended in the sync cycle,
    // which the sequencer counts for the cut build
    done_in_own_phases_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      plc_seq_done[port] |-> (seq_all_phase[port] inside {PHASE_BOUNDARY, PHASE_CAPACITY}));

    capacity_in_capacity_phase_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      plc_tns_cap_valid[port]
      |-> plc_seq_done[port]
          && ((seq_all_phase[port] == PHASE_CAPACITY) || seq_all_abort[port]));

    // A boundary done reports a job loaded after the build's late start with
    // no abort since
    logic job_own;

    ccd_late_own_sva u_job_own (
        .clk                (clk),
        .rst_n              (rst_n),
        .boundary_late_start(seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY)),
        .build_abort        (seq_all_abort[port]),
        .work_begins        (boundary_load && (seq_wheel_port == PORT_W'(port))),
        .work_own           (job_own)
    );

    boundary_done_own_job_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      plc_seq_done[port] && (seq_all_phase[port] == PHASE_BOUNDARY) |-> job_own);

    region_count_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(plc_all_region_count[port]) <= RegionSlots);

    // Admission keeps placements apart and a window goes into a gap, so the
    // list is ordered and free of overlaps.
    for (genvar slot = 0; slot + 1 < RegionSlots; slot++) begin : g_slot
      regions_ordered_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        (int'(plc_all_region_count[port]) > slot + 1)
        |-> (plc_all_region[port][slot].region_end
             <= plc_all_region[port][slot+1].region_start));
    end

    for (genvar slot = 0; slot < RegionSlots; slot++) begin : g_inside
      region_inside_frame_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        (int'(plc_all_region_count[port]) > slot)
        |-> (int'(plc_all_region[port][slot].region_end) <= FRAME_WORDS)
            && (plc_all_region[port][slot].region_start
                <= plc_all_region[port][slot].payload_start));
    end
  end

endmodule

bind ccd_placer ccd_placer_sva u_ccd_placer_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .seq_wheel_port         (seq_wheel_port),
    .seq_all_init_done      (seq_all_init_done),
    .seq_all_phase          (seq_all_phase),
    .seq_all_phase_start    (seq_all_phase_start),
    .seq_all_abort          (seq_all_abort),
    .plc_seq_done           (plc_seq_done),
    .plc_cfg_tcont_req_valid(plc_cfg_tcont_req_valid),
    .plc_cfg_tcont_req_port (plc_cfg_tcont_req_port),
    .cfg_plc_tcont_rsp_valid(cfg_plc_tcont_rsp_valid),
    .fetch_due              (fetch_valid[3]),
    .boundary_step          (boundary_step[3:1]),
    .boundary_load          (boundary_load),
    .s_axis_hint_tvalid     (s_axis_hint_tvalid),
    .s_axis_hint_tready     (s_axis_hint_tready),
    .s_axis_hint_tdata      (s_axis_hint_tdata),
    .s_axis_hint_tid        (s_axis_hint_tid),
    .reg_plc_quiet_valid    (reg_plc_quiet_valid),
    .plc_reg_quiet_done     (plc_reg_quiet_done),
    .plc_reg_quiet_result   (plc_reg_quiet_result),
    .request_held           (u_capacity.request_held),
    .plc_all_region         (plc_all_region),
    .plc_all_region_count   (plc_all_region_count),
    .plc_tns_cap_valid      (plc_tns_cap_valid),
    .plc_evt_late           (plc_evt_late),
    .plc_evt_dropped        (plc_evt_dropped),
    .plc_evt_quiet_placed   (plc_evt_quiet_placed),
    .plc_evt_quiet_deferred (plc_evt_quiet_deferred)
);
