// =============================================================================
// ccd_frame_seq_sva.sv
// Checker for the frame sequencer
// =============================================================================

module ccd_frame_seq_sva
  import ccd_pkg::*;
#(
    parameter  int UNITS      = 12,
    parameter  int FLIP_UNIT  = 0,
    localparam int FirstPhase = int'(PHASE_BOUNDARY),
    localparam int LastPhase  = int'(PHASE_PACKING)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic        [           PORTS-1:0]              frame_sync,
    input logic        [LastPhase:FirstPhase][  UNITS-1:0] top_seq_phase_members,
    input logic        [               UNITS-1:0][PORTS-1:0] unit_seq_done,
    input logic        [          PORT_W-1:0]              seq_wheel_port,
    input logic                                            seq_all_init_done,
    input logic        [           PORTS-1:0][FRAME_W-1:0] seq_all_frame,
    input logic        [           PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input phase_e      [           PORTS-1:0]              seq_all_phase,
    input logic        [           PORTS-1:0]              seq_all_phase_start,
    input logic        [           PORTS-1:0]              seq_all_phase_start_late,
    input logic        [           PORTS-1:0]              seq_all_abort,
    input logic                                            seq_evt_overrun,
    input logic                                            seq_evt_build,
    input logic        [           PORTS-1:0]              seq_reg_overrun,
    input logic        [           PORTS-1:0]              seq_reg_cut_write,
    input cut_status_t [           PORTS-1:0]              seq_reg_cut
);

  localparam int CutWriteDelay = 3;

  // Cycles since reset release, saturating at the longest look-back
  logic [1:0] released_cycles;

  ccd_release_count_sva #(
      .LIMIT(CutWriteDelay)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released_cycles)
  );

  wheel_steps_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> seq_wheel_port == $past(
      seq_wheel_port
  ) + 1'b1);

  init_done_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_init_done |=> seq_all_init_done);

  // Every phase waits for at least one unit
  phases_have_members_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_phase_start != '0 |-> (top_seq_phase_members[PHASE_BOUNDARY] != '0)
    && (top_seq_phase_members[PHASE_PASS] != '0) && (top_seq_phase_members[PHASE_CAPACITY] != '0)
    && (top_seq_phase_members[PHASE_SURPLUS] != '0)
    && (top_seq_phase_members[PHASE_PACKING] != '0));


  events_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_evt_overrun, seq_evt_build, seq_all_phase_start, seq_all_abort}
  ));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    frame_counts_sync_a :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 seq_all_frame[port] == $past(
        seq_all_frame[port]
    ) + FRAME_W'($past(
        frame_sync[port]
    )));

    phase_legal_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_phase[port] inside {PHASE_IDLE, PHASE_BOUNDARY, PHASE_PASS, PHASE_CAPACITY,
                                  PHASE_SURPLUS, PHASE_PACKING});

    start_not_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_phase_start[port] |-> (seq_all_phase[port] != PHASE_IDLE));

    build_after_init_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY)
      |-> (released_cycles != '0) && $past(seq_all_init_done) &&
          (seq_all_build[port] == seq_all_frame[port]));

    boundary_follows_sync_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_sync[port] && seq_all_init_done
      |=> seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY));

    abort_starts_boundary_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_abort[port] |-> seq_all_phase_start[port]
      && (seq_all_phase[port] == PHASE_BOUNDARY) && seq_reg_overrun[port]);

    phase_moves_with_start_a :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 (seq_all_phase[port] != $past(
        seq_all_phase[port]
    )) |-> seq_all_phase_start[port] || (seq_all_phase[port] == PHASE_IDLE));

    phase_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (released_cycles != '0) && seq_all_phase_start[port] && !seq_all_abort[port] &&
      !$past(frame_sync[port]) |->
        (seq_all_phase[port] == phase_e'($past(seq_all_phase[port]) + 1'b1)));

    // The cut status is written four cycles after the abort of its overrun
    cut_write_after_abort_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_abort[port] |-> ##3 seq_reg_cut_write[port]);

    cut_write_has_abort_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_reg_cut_write[port] |->
        (released_cycles >= 2'(CutWriteDelay)) && $past(seq_all_abort[port], CutWriteDelay));

    cut_phase_known_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_reg_cut_write[port] |-> seq_reg_cut[port].phase != PHASE_IDLE);

    // A count of a phase that the cut build did not start is zero
    logic pass_started;
    logic surplus_started;
    logic cut_pass_started;
    logic cut_surplus_started;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_started        <= 1'b0;
        surplus_started     <= 1'b0;
        cut_pass_started    <= 1'b0;
        cut_surplus_started <= 1'b0;
      end else begin
        if (seq_all_abort[port]) begin
          cut_pass_started    <= pass_started;
          cut_surplus_started <= surplus_started;
        end
        if (seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY)) begin
          pass_started    <= 1'b0;
          surplus_started <= 1'b0;
        end else if (seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_PASS)) begin
          pass_started <= 1'b1;
        end else if (seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_SURPLUS)) begin
          surplus_started <= 1'b1;
        end
      end
    end

    cut_counts_of_started_phases_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_reg_cut_write[port]
      |-> (cut_pass_started || (seq_reg_cut[port].visits == '0))
          && (cut_surplus_started
              || ((seq_reg_cut[port].takes == '0) && (seq_reg_cut[port].dispatches == '0))));

    // Work of a cut build ends at the latest in the abort cycle, so a done
    // counts for every phase but in the abort cycle
    logic [UNITS-1:0] done_port;
    logic [UNITS-1:0] done_counted;
    logic [UNITS-1:0] counted_q;

    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
      assign done_port[unit] = unit_seq_done[unit][port];
    end

    assign done_counted = seq_all_abort[port] ? '0 : done_port;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counted_q <= '0;
      end else begin
        counted_q <= (seq_all_phase_start[port] ? '0 : counted_q) | done_counted;
      end
    end

    no_cut_done_after_abort_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(seq_all_abort[port]) || $past(seq_all_abort[port], 2) |-> done_port == '0);

    phase_ends_on_counted_dones_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (released_cycles != '0) && seq_all_phase_start[port] && !seq_all_abort[port] &&
      ($past(seq_all_phase[port]) != PHASE_IDLE) |->
        (top_seq_phase_members[$past(seq_all_phase[port])] & ~counted_q) == '0);

    boundary_late_start_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_phase[port] == PHASE_BOUNDARY |->
        seq_all_phase_start_late[port] == done_counted[FLIP_UNIT]);

    build_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 !$past(
        frame_sync[port]
    ) |-> $stable(
        seq_all_build[port]
    ));
  end

endmodule

bind ccd_frame_seq ccd_frame_seq_sva #(
    .UNITS    (UNITS),
    .FLIP_UNIT(FLIP_UNIT)
) u_ccd_frame_seq_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .frame_sync              (frame_sync),
    .top_seq_phase_members   (top_seq_phase_members),
    .unit_seq_done           (unit_seq_done),
    .seq_wheel_port          (seq_wheel_port),
    .seq_all_init_done       (seq_all_init_done),
    .seq_all_frame           (seq_all_frame),
    .seq_all_build           (seq_all_build),
    .seq_all_phase           (seq_all_phase),
    .seq_all_phase_start     (seq_all_phase_start),
    .seq_all_phase_start_late(seq_all_phase_start_late),
    .seq_all_abort           (seq_all_abort),
    .seq_evt_overrun         (seq_evt_overrun),
    .seq_evt_build           (seq_evt_build),
    .seq_reg_overrun         (seq_reg_overrun),
    .seq_reg_cut_write       (seq_reg_cut_write),
    .seq_reg_cut             (seq_reg_cut)
);
