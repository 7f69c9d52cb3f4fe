// =============================================================================
// ccd_frame_seq_tb.sv
// Overruns around the flip decision, sequencer and bank
// =============================================================================

module ccd_frame_seq_tb;

  import ccd_pkg::*;

  localparam int WatchdogCycles = 600_000;
  localparam int InitLimit = 2_000;
  localparam int CopyLimit = 20_000;
  localparam int BuildLimit = 2_000;
  localparam int DataWidth = 32;
  localparam int IndWords = 4;

  // Units of the sequencer: the bank, and a model of every other unit
  localparam int Units = 2;
  localparam int UnitCfg = 0;
  localparam int UnitModel = 1;
  localparam int FirstPhase = int'(PHASE_BOUNDARY);
  localparam int LastPhase = int'(PHASE_PACKING);

  // The model's boundary work after its late start, and its other phases
  localparam int BoundaryCycles = 40;
  localparam int PhaseCycles = 20;

  // The bank decides at the earliest ten cycles after a boundary start
  localparam int DecisionGap = 10;

  // Second syncs from six cycles before the flip output to two after it,
  // which covers the decision cycle and the cycles next to it
  localparam int FirstOffset = -6;
  localparam int LastOffset = 2;
  localparam int SyncWheel = 5;

  // Ports under test, on different turns of the wheel from the sync
  localparam int TestPorts[2] = '{1, 6};

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic           [                       PORTS-1:0]                 frame_sync;
  logic           [                       Units-1:0]                 unit_seq_init_done;
  logic           [                       Units-1:0][     PORTS-1:0] unit_seq_done;
  logic           [           LastPhase:FirstPhase][     Units-1:0] top_seq_phase_members;
  logic           [                       PORTS-1:0][CUT_VISITS_W-1:0] sla_seq_visits;
  tenant_cut_t    [                       PORTS-1:0]                 tns_seq_cut;

  logic           [                      PORT_W-1:0]                 seq_wheel_port;
  logic                                                              seq_all_init_done;
  logic           [                       PORTS-1:0][   FRAME_W-1:0] seq_all_frame;
  logic           [                       PORTS-1:0][   FRAME_W-1:0] seq_all_build;
  phase_e         [                       PORTS-1:0]                 seq_all_phase;
  logic           [                       PORTS-1:0]                 seq_all_phase_start;
  logic           [                       PORTS-1:0]                 seq_all_phase_start_late;
  logic           [                       PORTS-1:0]                 seq_all_abort;
  logic                                                              seq_evt_overrun;
  logic           [                      PORT_W-1:0]                 seq_evt_overrun_port;
  logic                                                              seq_evt_build;
  logic           [                      PORT_W-1:0]                 seq_evt_build_port;
  logic           [                       PORTS-1:0]                 seq_reg_overrun;
  logic           [                       PORTS-1:0]                 seq_reg_cut_write;
  cut_status_t    [                       PORTS-1:0]                 seq_reg_cut;

  logic                                                              cfg_seq_init_done;
  logic           [                       PORTS-1:0]                 cfg_seq_done;
  logic           [                       PORTS-1:0]                 cfg_seq_decided;
  logic                                                              cfg_sla_tcont_rsp_valid;
  tcont_cfg_t                                                        cfg_sla_tcont_rsp_entry;
  logic           [                   PROFILE_W-1:0]                 cfg_sla_tcont_rsp_profile;
  tenant_cfg_t    [                       PORTS-1:0][   TENANTS-1:0] cfg_all_tenant;
  profile_cfg_t   [                       PORTS-1:0][  PROFILES-1:0] cfg_all_profile;
  placement_cfg_t [                       PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement;
  port_cfg_t      [                       PORTS-1:0]                 cfg_all_port;
  logic           [                       PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax;
  logic           [                       PORTS-1:0]                 cfg_all_flip;
  logic                                                              cfg_reg_ind_done;
  result_e                                                           cfg_reg_ind_result;
  logic           [                    IndWords-1:0][ DataWidth-1:0] cfg_reg_ind_data;
  logic                                                              reg_cfg_cmd_valid;
  cmd_op_e                                                           reg_cfg_cmd_op;
  logic           [                      PORT_W-1:0]                 reg_cfg_cmd_port;
  logic           [                     FRAME_W-1:0]                 reg_cfg_cmd_stamp;
  logic                                                              cfg_reg_cmd_done;
  result_e                                                           cfg_reg_cmd_result;
  logic           [                       PORTS-1:0]                 cfg_reg_commit_pending;
  logic           [                       PORTS-1:0]                 cfg_reg_copy_busy;
  logic                                                              cfg_evt_commit_done;
  logic           [                      PORT_W-1:0]                 cfg_evt_commit_done_port;
  logic                                                              cfg_evt_commit_rejected;
  logic           [                      PORT_W-1:0]                 cfg_evt_commit_rejected_port;

  logic           [                       PORTS-1:0]                 model_seq_done;

  ccd_frame_seq #(
      .UNITS    (Units),
      .FLIP_UNIT(UnitCfg)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_sync              (frame_sync),
      .unit_seq_init_done      (unit_seq_init_done),
      .unit_seq_done           (unit_seq_done),
      .top_seq_phase_members   (top_seq_phase_members),
      .cfg_seq_decided         (cfg_seq_decided),
      .sla_seq_visits          (sla_seq_visits),
      .tns_seq_cut             (tns_seq_cut),
      .seq_wheel_port          (seq_wheel_port),
      .seq_all_init_done       (seq_all_init_done),
      .seq_all_frame           (seq_all_frame),
      .seq_all_build           (seq_all_build),
      .seq_all_phase           (seq_all_phase),
      .seq_all_phase_start     (seq_all_phase_start),
      .seq_all_phase_start_late(seq_all_phase_start_late),
      .seq_all_abort           (seq_all_abort),
      .seq_evt_overrun         (seq_evt_overrun),
      .seq_evt_overrun_port    (seq_evt_overrun_port),
      .seq_evt_build           (seq_evt_build),
      .seq_evt_build_port      (seq_evt_build_port),
      .seq_reg_overrun         (seq_reg_overrun),
      .seq_reg_cut_write       (seq_reg_cut_write),
      .seq_reg_cut             (seq_reg_cut)
  );

  ccd_cfg_bank u_cfg (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_wheel_port              (seq_wheel_port),
      .seq_all_build               (seq_all_build),
      .seq_all_phase               (seq_all_phase),
      .seq_all_phase_start         (seq_all_phase_start),
      .cfg_seq_init_done           (cfg_seq_init_done),
      .cfg_seq_done                (cfg_seq_done),
      .cfg_seq_decided             (cfg_seq_decided),
      .sla_cfg_tcont_req_valid     (1'b0),
      .sla_cfg_tcont_req_port      ('0),
      .sla_cfg_tcont_req_index     ('0),
      .cfg_sla_tcont_rsp_valid     (cfg_sla_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry     (cfg_sla_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile   (cfg_sla_tcont_rsp_profile),
      .cfg_all_tenant              (cfg_all_tenant),
      .cfg_all_profile             (cfg_all_profile),
      .cfg_all_placement           (cfg_all_placement),
      .cfg_all_port                (cfg_all_port),
      .cfg_all_hmax                (cfg_all_hmax),
      .cfg_all_flip                (cfg_all_flip),
      .reg_cfg_ind_valid           (1'b0),
      .reg_cfg_ind_op              (IND_READ),
      .reg_cfg_ind_table           (TABLE_TCONT),
      .reg_cfg_ind_port            ('0),
      .reg_cfg_ind_index           ('0),
      .reg_cfg_ind_active          (1'b0),
      .reg_cfg_ind_data            ('0),
      .cfg_reg_ind_done            (cfg_reg_ind_done),
      .cfg_reg_ind_result          (cfg_reg_ind_result),
      .cfg_reg_ind_data            (cfg_reg_ind_data),
      .reg_cfg_cmd_valid           (reg_cfg_cmd_valid),
      .reg_cfg_cmd_op              (reg_cfg_cmd_op),
      .reg_cfg_cmd_port            (reg_cfg_cmd_port),
      .reg_cfg_cmd_stamp           (reg_cfg_cmd_stamp),
      .cfg_reg_cmd_done            (cfg_reg_cmd_done),
      .cfg_reg_cmd_result          (cfg_reg_cmd_result),
      .cfg_reg_commit_pending      (cfg_reg_commit_pending),
      .cfg_reg_copy_busy           (cfg_reg_copy_busy),
      .cfg_evt_commit_done         (cfg_evt_commit_done),
      .cfg_evt_commit_done_port    (cfg_evt_commit_done_port),
      .cfg_evt_commit_rejected     (cfg_evt_commit_rejected),
      .cfg_evt_commit_rejected_port(cfg_evt_commit_rejected_port)
  );

  // ---------------------------------------------------------------------------
  // Other units
  // ---------------------------------------------------------------------------

  assign unit_seq_init_done = {1'b1, cfg_seq_init_done};
  assign sla_seq_visits = '0;
  assign tns_seq_cut = '0;

  always_comb begin
    unit_seq_done            = '0;
    unit_seq_done[UnitCfg]   = cfg_seq_done;
    unit_seq_done[UnitModel] = model_seq_done;
  end

  always_comb begin
    top_seq_phase_members                                  = '0;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitCfg]   = 1'b1;
    top_seq_phase_members[int'(PHASE_BOUNDARY)][UnitModel] = 1'b1;
    top_seq_phase_members[int'(PHASE_PASS)][UnitModel]     = 1'b1;
    top_seq_phase_members[int'(PHASE_CAPACITY)][UnitModel] = 1'b1;
    top_seq_phase_members[int'(PHASE_SURPLUS)][UnitModel]  = 1'b1;
    top_seq_phase_members[int'(PHASE_PACKING)][UnitModel]  = 1'b1;
  end

  // The model starts its boundary work at the late start and every other
  // phase at its start. An abort drops its work without a done.
  int model_left[PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_seq_done <= '0;
      for (int port = 0; port < PORTS; port++) begin
        model_left[port] <= 0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        model_seq_done[port] <= 1'b0;
        if (seq_all_abort[port]) begin
          model_left[port] <= 0;
        end else if (seq_all_phase[port] == PHASE_BOUNDARY && seq_all_phase_start_late[port]) begin
          model_left[port] <= BoundaryCycles;
        end else if (seq_all_phase_start[port] && seq_all_phase[port] != PHASE_BOUNDARY) begin
          model_left[port] <= PhaseCycles;
        end else if (model_left[port] == 1) begin
          model_seq_done[port] <= 1'b1;
          model_left[port]     <= 0;
        end else if (model_left[port] > 1) begin
          model_left[port] <= model_left[port] - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic string check_context();
    return $sformatf("cycle %0d: ", cycle);
  endfunction

  `include "ccd_unit_check.svh"

  // Events of the port under test, from the first sync of a case on
  int          watch_port;
  bit          watching;
  int          flips;
  int          flip_cycle;
  int          rejects;
  int          aborts;
  int          abort_cycle;
  int          late_starts;
  int          late_start_cycle;
  int          cut_writes;
  cut_status_t cut_seen;

  always @(posedge clk) begin
    if (rst_n && watching) begin
      if (cfg_all_flip[watch_port]) begin
        flips++;
        flip_cycle = cycle;
      end
      if (cfg_evt_commit_rejected && cfg_evt_commit_rejected_port == PORT_W'(watch_port)) begin
        rejects++;
      end
      if (seq_all_abort[watch_port]) begin
        aborts++;
        abort_cycle = cycle;
      end
      if (aborts > 0 && seq_all_phase[watch_port] == PHASE_BOUNDARY &&
          seq_all_phase_start_late[watch_port]) begin
        late_starts++;
        if (late_starts == 1) begin
          late_start_cycle = cycle;
        end
      end
      if (seq_reg_cut_write[watch_port]) begin
        cut_writes++;
        cut_seen = seq_reg_cut[watch_port];
      end
    end
  end

  function automatic void clear_events(int port);
    watch_port  = port;
    flips       = 0;
    flip_cycle  = 0;
    rejects     = 0;
    aborts      = 0;
    abort_cycle = 0;
    late_starts = 0;
    cut_writes  = 0;
    cut_seen    = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(input int port, input string what);
    int start;
    start = cycle;
    while ((seq_all_phase[port] != PHASE_IDLE || cfg_reg_copy_busy[port]) &&
           (cycle - start) < BuildLimit + CopyLimit) begin
      @(negedge clk);
    end
    check(seq_all_phase[port] == PHASE_IDLE && !cfg_reg_copy_busy[port],
          $sformatf("port %0d idle %s", port, what));
  endtask

  // A commit stamped with the current frame is eligible for the next build
  task automatic commit(input int port);
    int start;
    @(negedge clk);
    reg_cfg_cmd_valid = 1'b1;
    reg_cfg_cmd_op    = CMD_COMMIT;
    reg_cfg_cmd_port  = PORT_W'(port);
    reg_cfg_cmd_stamp = seq_all_frame[port];
    @(negedge clk);
    reg_cfg_cmd_valid = 1'b0;
    start = cycle;
    while (!cfg_reg_cmd_done && (cycle - start) < BuildLimit) begin
      @(negedge clk);
    end
    check(cfg_reg_cmd_done && cfg_reg_cmd_result == RESULT_OK,
          $sformatf("commit of port %0d answered OK", port));
    @(negedge clk);
  endtask

  task automatic sync(input int port);
    frame_sync[port] = 1'b1;
    @(negedge clk);
    frame_sync[port] = 1'b0;
  endtask

  task automatic sync_on_wheel(input int port, output int sync_cycle);
    while (seq_wheel_port != PORT_W'(SyncWheel)) begin
      @(negedge clk);
    end
    sync_cycle = cycle;
    sync(port);
  endtask

  // One build with a commit and no overrun gives the cycle of the flip output
  // after a sync on the chosen wheel turn
  task automatic measure_flip(input int port, output int latency);
    int sync_cycle;
    wait_idle(port, "before the measured build");
    commit(port);
    clear_events(port);
    watching = 1'b1;
    sync_on_wheel(port, sync_cycle);
    wait_idle(port, "after the measured build");
    watching = 1'b0;
    latency = flip_cycle - sync_cycle;
    check(flips == 1 && rejects == 0, $sformatf("port %0d: one flip in the measured build", port));
    check(latency >= DecisionGap, $sformatf(
          "port %0d: flip output %0d cycles after the sync", port, latency));
  endtask

  // A second sync lands at an offset from the first build's flip output. The
  // commit flips exactly once, in whichever build decides first, and the new
  // build starts its boundary work from its own decision only.
  task automatic overrun_at(input int port, input int latency, input int offset);
    int    sync_cycle;
    bit    decided;
    string what;
    what = $sformatf("port %0d, sync %0d cycles from the flip output", port, offset);
    wait_idle(port, "before the case");
    commit(port);
    clear_events(port);
    watching = 1'b1;
    sync_on_wheel(port, sync_cycle);
    while (cycle < sync_cycle + latency + offset) begin
      @(negedge clk);
    end
    sync(port);
    wait_idle(port, "after the case");
    watching = 1'b0;

    // The new build decides no earlier than the gap after the abort, so an
    // earlier flip is the cut build's
    decided = (flips == 1) && (flip_cycle - abort_cycle < DecisionGap);
    check(aborts == 1, $sformatf("%s: one abort, saw %0d", what, aborts));
    check(flips == 1 && rejects == 0, $sformatf("%s: one flip, saw %0d", what, flips));
    check(late_starts == 1, $sformatf("%s: one late start after the abort, saw %0d", what,
                                      late_starts));
    check(late_start_cycle - abort_cycle >= DecisionGap, $sformatf(
          "%s: late start %0d cycles after the abort", what, late_start_cycle - abort_cycle));
    check(flip_cycle <= late_start_cycle, $sformatf(
          "%s: flip output at %0d after the late start at %0d", what, flip_cycle,
          late_start_cycle));
    check(cut_writes == 1, $sformatf("%s: one cut status write, saw %0d", what, cut_writes));
    check(cut_seen.phase == PHASE_BOUNDARY, $sformatf(
          "%s: cut phase %0d", what, int'(cut_seen.phase)));
    if (decided) begin
      check(cut_seen.decided, $sformatf("%s: DECIDED clear, the cut build flipped", what));
    end else begin
      check(!cut_seen.decided, $sformatf("%s: DECIDED set, the new build flipped", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    int latency;
    int start;

    errors            = 0;
    checks            = 0;
    watching          = 1'b0;
    rst_n             = 1'b0;
    frame_sync        = '0;
    reg_cfg_cmd_valid = 1'b0;
    reg_cfg_cmd_op    = CMD_COMMIT;
    reg_cfg_cmd_port  = '0;
    reg_cfg_cmd_stamp = '0;
    clear_events(0);
    wait_cycles(3);
    rst_n = 1'b1;

    start = cycle;
    while (!seq_all_init_done && (cycle - start) < InitLimit) begin
      @(negedge clk);
    end
    check(seq_all_init_done, "initialization ended");

    foreach (TestPorts[index]) begin
      measure_flip(TestPorts[index], latency);
      for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
        overrun_at(TestPorts[index], latency, offset);
      end
    end

    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("ERROR: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
