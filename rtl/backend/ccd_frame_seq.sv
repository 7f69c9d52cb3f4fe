// =============================================================================
// ccd_frame_seq.sv
// Port wheel, frame counts and build phases
// =============================================================================

module ccd_frame_seq
  import ccd_pkg::*;
#(
    parameter  int UNITS      = 12,
    parameter  int FLIP_UNIT  = 0,
    localparam int FirstPhase = int'(PHASE_BOUNDARY),
    localparam int LastPhase  = int'(PHASE_PACKING)
) (
    input logic clk,
    input logic rst_n,

    // Frame syncs
    input logic [PORTS-1:0] frame_sync,

    // Units
    input logic [           UNITS-1:0]            unit_seq_init_done,
    input logic [           UNITS-1:0][PORTS-1:0] unit_seq_done,
    input logic [LastPhase:FirstPhase][UNITS-1:0] top_seq_phase_members,

    // Cut status
    input logic        [PORTS-1:0]                   cfg_seq_decided,
    input logic        [PORTS-1:0][CUT_VISITS_W-1:0] sla_seq_visits,
    input tenant_cut_t [PORTS-1:0]                   tns_seq_cut,

    // Sequencing
    output logic   [PORT_W-1:0]              seq_wheel_port,
    output logic                             seq_all_init_done,
    output logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_frame,
    output logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_build,
    output phase_e [ PORTS-1:0]              seq_all_phase,
    output logic   [ PORTS-1:0]              seq_all_phase_start,
    output logic   [ PORTS-1:0]              seq_all_phase_start_late,
    output logic   [ PORTS-1:0]              seq_all_abort,

    // Events and flags
    output logic                     seq_evt_overrun,
    output logic        [PORT_W-1:0] seq_evt_overrun_port,
    output logic                     seq_evt_build,
    output logic        [PORT_W-1:0] seq_evt_build_port,
    output logic        [ PORTS-1:0] seq_reg_overrun,
    output logic        [ PORTS-1:0] seq_reg_cut_write,
    output cut_status_t [ PORTS-1:0] seq_reg_cut
);

  // The counts of a cut build settle three cycles after the abort
  localparam int CutDelay = 4;

  // ---------------------------------------------------------------------------
  // Wheel and initialization
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wheel_port <= '0;
    end else begin
      seq_wheel_port <= seq_wheel_port + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_all_init_done <= 1'b0;
    end else if (&unit_seq_init_done) begin
      seq_all_init_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0] build_start;
  logic [PORTS-1:0] overrun;
  logic [PORTS-1:0] build_event_pending;
  logic [PORTS-1:0] overrun_event_pending;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic   [   UNITS-1:0] members;
    logic   [   UNITS-1:0] done_now;
    logic   [   UNITS-1:0] done_build;
    logic   [   UNITS-1:0] done_seen;
    logic   [   UNITS-1:0] done_all;
    logic                  active;
    logic                  phase_complete;
    logic                  map_complete;
    phase_e                phase_next;
    logic   [CutDelay-1:0] cut_delay;
    phase_e                cut_phase;
    phase_e                cut_reached;
    phase_e                cut_phase_next;
    logic   [   UNITS-1:0] cut_owed;
    logic                  cut_owed_done;
    logic                  cut_decided;

    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
      assign done_now[unit] = unit_seq_done[unit][port];
    end

    // A registered done in the abort cycle reports work of the cut build
    assign done_build = seq_all_abort[port] ? '0 : done_now;
    assign active = (seq_all_phase[port] != PHASE_IDLE);
    always_comb begin
      unique case (seq_all_phase[port])
        PHASE_BOUNDARY: members = top_seq_phase_members[PHASE_BOUNDARY];
        PHASE_PASS:     members = top_seq_phase_members[PHASE_PASS];
        PHASE_CAPACITY: members = top_seq_phase_members[PHASE_CAPACITY];
        PHASE_SURPLUS:  members = top_seq_phase_members[PHASE_SURPLUS];
        PHASE_PACKING:  members = top_seq_phase_members[PHASE_PACKING];
        default:        members = '0;
      endcase
    end
    assign done_all = done_seen | done_build;
    assign phase_complete = active && ((done_all & members) == members);
    assign map_complete = phase_complete && (seq_all_phase[port] == PHASE_PACKING);

    // A sync in the cycle the map completes is no overrun
    assign build_start[port] = frame_sync[port] && seq_all_init_done;
    assign overrun[port] = build_start[port] && active && !map_complete;

    always_comb begin
      unique case (seq_all_phase[port])
        PHASE_BOUNDARY: phase_next = PHASE_PASS;
        PHASE_PASS:     phase_next = PHASE_CAPACITY;
        PHASE_CAPACITY: phase_next = PHASE_SURPLUS;
        PHASE_SURPLUS:  phase_next = PHASE_PACKING;
        default:        phase_next = PHASE_IDLE;
      endcase
    end

    // Units that read the active tables in their boundary work start it
    // only when the configuration bank has decided the flip.
    assign seq_all_phase_start_late[port] = (seq_all_phase[port] == PHASE_BOUNDARY) ?
        done_build[FLIP_UNIT] : seq_all_phase_start[port];

    // Frame count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_all_frame[port] <= '0;
      end else if (frame_sync[port]) begin
        seq_all_frame[port] <= seq_all_frame[port] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_all_build[port] <= '0;
      end else if (build_start[port]) begin
        seq_all_build[port] <= seq_all_frame[port] + 1'b1;
      end
    end

    // Phase
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_all_phase[port]       <= PHASE_IDLE;
        seq_all_phase_start[port] <= 1'b0;
        seq_all_abort[port]       <= 1'b0;
        done_seen                 <= '0;
      end else if (build_start[port]) begin
        seq_all_phase[port]       <= PHASE_BOUNDARY;
        seq_all_phase_start[port] <= 1'b1;
        seq_all_abort[port]       <= overrun[port];
        done_seen                 <= '0;
      end else if (phase_complete) begin
        seq_all_phase[port]       <= phase_next;
        seq_all_phase_start[port] <= (phase_next != PHASE_IDLE);
        seq_all_abort[port]       <= 1'b0;
        done_seen                 <= '0;
      end else begin
        seq_all_phase_start[port] <= 1'b0;
        seq_all_abort[port]       <= 1'b0;
        if (active) begin
          done_seen <= done_all & members;
        end
      end
    end

    // Flag of the last build
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_reg_overrun[port] <= 1'b0;
      end else if (overrun[port]) begin
        seq_reg_overrun[port] <= 1'b1;
      end else if (map_complete) begin
        seq_reg_overrun[port] <= 1'b0;
      end
    end

    // Cut status
    // The bank reports a decision of the cut build up to two cycles after the
    // abort, without a done, so the decision is collected until the capture.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_delay <= '0;
      end else begin
        cut_delay <= {cut_delay[CutDelay-2:0], overrun[port]};
      end
    end

    assign seq_reg_cut_write[port] = cut_delay[CutDelay-1];

    always_comb begin
      unique case (cut_phase)
        PHASE_BOUNDARY: cut_phase_next = PHASE_PASS;
        PHASE_PASS:     cut_phase_next = PHASE_CAPACITY;
        PHASE_CAPACITY: cut_phase_next = PHASE_SURPLUS;
        default:        cut_phase_next = PHASE_PACKING;
      endcase
    end

    // A phase whose work ends in the sync cycle is finished. A registered
    // done of that work comes in the abort cycle, and when it is the last one
    // owed, the cut is reported in the phase after it.
    assign cut_owed_done = cut_delay[0] && (cut_phase == cut_reached)
        && (cut_phase != PHASE_PACKING) && ((done_now & cut_owed) == cut_owed);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_phase   <= PHASE_IDLE;
        cut_reached <= PHASE_IDLE;
        cut_owed    <= '0;
        cut_decided <= 1'b0;
      end else if (overrun[port]) begin
        cut_phase <= phase_complete ? phase_next : seq_all_phase[port];
        cut_reached <= seq_all_phase[port];
        cut_owed <= members & ~done_all;
        cut_decided <= (seq_all_phase[port] != PHASE_BOUNDARY) ||
            done_seen[FLIP_UNIT] || done_now[FLIP_UNIT];
      end else begin
        if (cut_owed_done) begin
          cut_phase <= cut_phase_next;
        end
        if ((cut_delay != '0) && cfg_seq_decided[port]) begin
          cut_decided <= 1'b1;
        end
      end
    end

    // Counts of a phase that the cut build did not start are zero, also when
    // the cut is reported in the phase after the one it met
    always_comb begin
      seq_reg_cut[port]         = '0;
      seq_reg_cut[port].phase   = cut_phase;
      seq_reg_cut[port].decided = cut_decided;
      if (cut_reached != PHASE_BOUNDARY) begin
        seq_reg_cut[port].visits = sla_seq_visits[port];
      end
      if (cut_reached inside {PHASE_SURPLUS, PHASE_PACKING}) begin
        seq_reg_cut[port].takes      = tns_seq_cut[port].takes;
        seq_reg_cut[port].dispatches = tns_seq_cut[port].dispatches;
      end
    end

    // Events wait for the port's wheel cycle, one source per cycle. The
    // overrun event follows the cut status write.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_event_pending[port]   <= 1'b0;
        overrun_event_pending[port] <= 1'b0;
      end else begin
        build_event_pending[port] <= build_start[port]
            || (build_event_pending[port] && (seq_wheel_port != PORT_W'(port)));
        overrun_event_pending[port] <= seq_reg_cut_write[port]
            || (overrun_event_pending[port] && (seq_wheel_port != PORT_W'(port)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_evt_build   <= 1'b0;
      seq_evt_overrun <= 1'b0;
    end else begin
      seq_evt_build   <= build_event_pending[seq_wheel_port];
      seq_evt_overrun <= overrun_event_pending[seq_wheel_port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_evt_build_port   <= '0;
      seq_evt_overrun_port <= '0;
    end else begin
      seq_evt_build_port   <= seq_wheel_port;
      seq_evt_overrun_port <= seq_wheel_port;
    end
  end

endmodule
