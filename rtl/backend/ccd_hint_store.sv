// =============================================================================
// ccd_hint_store.sv
// Hint checks and the store of timely hints
// =============================================================================

// A hint is stored under its placement and the low bits of its target frame.
// Only targets from k+1 to k+4 can be live, so four slots never alias, and
// the region builder empties the slot of frame k+1 when it loads it.

module ccd_hint_store
  import ccd_pkg::*;
#(
    localparam int HintSlots     = HINT_AHEAD,
    localparam int HintSlotWidth = $clog2(HintSlots)
) (
    input logic clk,
    input logic rst_n,

    // Sequencing
    input logic                          seq_all_init_done,
    input logic [PORTS-1:0][FRAME_W-1:0] seq_all_frame,

    // Active placements
    input placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement,

    // Hint stream
    input  logic              s_axis_hint_tvalid,
    output logic              s_axis_hint_tready,
    input  logic [      63:0] s_axis_hint_tdata,
    input  logic [PORT_W-1:0] s_axis_hint_tid,

    // Region builder
    input  logic                                 builder_hints_consume,
    input  logic [       PORT_W-1:0]             builder_hints_port,
    input  logic [HintSlotWidth-1:0]             builder_hints_slot,
    output logic [   PLACEMENTS-1:0]             hints_builder_valid,
    output logic [   PLACEMENTS-1:0][WORD_W-1:0] hints_builder_words,

    // Events
    output logic              plc_evt_late,
    output logic [PORT_W-1:0] plc_evt_late_port,
    output logic              plc_evt_dropped,
    output logic [PORT_W-1:0] plc_evt_dropped_port
);

  localparam int PlaceIndexWidth = $clog2(PLACEMENTS);
  localparam logic [WORD_W-1:0] MinGrantWords = WORD_W'(MIN_GRANT);
  localparam logic [FRAME_W-1:0] LateDistance = FRAME_W'(1);
  localparam logic [FRAME_W-1:0] AheadDistance = FRAME_W'(HINT_AHEAD);

  // Due when the low period_log bits of the frame equal those of the phase
  function automatic logic due_in(logic [7:0] frame_low, logic [7:0] phase, logic [2:0] period_log);
    logic [7:0] mask;
    mask = ~(8'hFF << period_log);
    return ((frame_low ^ phase) & mask) == 8'h00;
  endfunction

  logic [PORTS-1:0][PLACEMENTS-1:0][HintSlots-1:0]             hint_valid;
  logic [PORTS-1:0][PLACEMENTS-1:0][HintSlots-1:0][WORD_W-1:0] hint_words;

  assign s_axis_hint_tready = seq_all_init_done;

  // Stage 1: the hint and its stamp
  logic                    hint_valid_s1;
  logic      [ PORT_W-1:0] hint_port_s1;
  hint_rec_t               hint_s1;
  logic      [FRAME_W-1:0] hint_stamp_s1;
  logic                    unused_hint_reserved_s1;


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_valid_s1 <= 1'b0;
    end else begin
      hint_valid_s1 <= s_axis_hint_tvalid && s_axis_hint_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_hint_tvalid && s_axis_hint_tready) begin
      hint_port_s1  <= s_axis_hint_tid;
      hint_s1       <= s_axis_hint_tdata;
      hint_stamp_s1 <= seq_all_frame[s_axis_hint_tid];
    end
  end

  // Stage 2: kind, lateness, reach and placement, in that order
  logic [   FRAME_W-1:0] hint_distance_s1;
  logic                  hint_bad_s1;
  logic                  hint_late_s1;
  logic                  hint_ahead_s1;
  logic [PLACEMENTS-1:0] hint_match_s1;

  assign hint_distance_s1 = hint_s1.frame - hint_stamp_s1;
  assign unused_hint_reserved_s1 = ^hint_s1.reserved;
  assign hint_bad_s1 = (hint_s1.kind != KIND_HINT) || (hint_s1.tcont >= TCONT_IN_W'(TCONTS));
  assign hint_late_s1 = $signed(hint_distance_s1) <= $signed(LateDistance);
  assign hint_ahead_s1 = $signed(hint_distance_s1) > $signed(AheadDistance);

  for (genvar place = 0; place < PLACEMENTS; place++) begin : g_hint_match
    placement_cfg_t placement;
    logic           unused_start;

    assign placement = cfg_all_placement[hint_port_s1][place];
    assign unused_start = ^placement.start;
    assign hint_match_s1[place] = placement.enable && placement.cooperative
        && (TCONT_IN_W'(placement.tcont) == hint_s1.tcont) && due_in(
        hint_s1.frame[7:0], placement.phase, placement.period_log
    ) && (hint_s1.words >= MinGrantWords) && (hint_s1.words <= placement.words);
  end

  logic                     hint_valid_s2;
  logic [       PORT_W-1:0] hint_port_s2;
  logic                     hint_bad_s2;
  logic                     hint_late_s2;
  logic                     hint_ahead_s2;
  logic [   PLACEMENTS-1:0] hint_match_s2;
  logic [HintSlotWidth-1:0] hint_slot_s2;
  logic [       WORD_W-1:0] hint_words_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_valid_s2 <= 1'b0;
    end else begin
      hint_valid_s2 <= hint_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (hint_valid_s1) begin
      hint_port_s2  <= hint_port_s1;
      hint_bad_s2   <= hint_bad_s1;
      hint_late_s2  <= hint_late_s1;
      hint_ahead_s2 <= hint_ahead_s1;
      hint_match_s2 <= hint_match_s1;
      hint_slot_s2  <= hint_s1.frame[HintSlotWidth-1:0];
      hint_words_s2 <= hint_s1.words;
    end
  end

  // Stage 3: store a timely hint under its first matching placement
  logic                       hint_timely_s2;
  logic [PlaceIndexWidth-1:0] hint_place_s2;

  always_comb begin
    hint_place_s2 = '0;
    for (int place = PLACEMENTS - 1; place >= 0; place--) begin
      if (hint_match_s2[place]) begin
        hint_place_s2 = PlaceIndexWidth'(place);
      end
    end
  end

  assign hint_timely_s2 = hint_valid_s2 && !hint_bad_s2 && !hint_late_s2 && !hint_ahead_s2
      && (|hint_match_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_evt_late    <= 1'b0;
      plc_evt_dropped <= 1'b0;
    end else begin
      plc_evt_late    <= hint_valid_s2 && !hint_bad_s2 && hint_late_s2;
      plc_evt_dropped <= hint_valid_s2 && (hint_bad_s2 || (!hint_late_s2 && !hint_timely_s2));
    end
  end

  always_ff @(posedge clk) begin
    if (hint_valid_s2) begin
      plc_evt_late_port    <= hint_port_s2;
      plc_evt_dropped_port <= hint_port_s2;
    end
  end

  // Hint store: written by the hint path, emptied per target frame at load
  for (genvar port = 0; port < PORTS; port++) begin : g_hint_port
    for (genvar place = 0; place < PLACEMENTS; place++) begin : g_hint_place
      for (genvar slot = 0; slot < HintSlots; slot++) begin : g_hint_slot
        logic store;
        logic consume;

        assign store = hint_timely_s2 && (hint_port_s2 == PORT_W'(port))
            && (hint_place_s2 == PlaceIndexWidth'(place)) && (hint_slot_s2 == HintSlotWidth'(slot));
        assign consume = builder_hints_consume && (builder_hints_port == PORT_W'(port))
            && (builder_hints_slot == HintSlotWidth'(slot));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hint_valid[port][place][slot] <= 1'b0;
          end else if (store) begin
            hint_valid[port][place][slot] <= 1'b1;
          end else if (consume) begin
            hint_valid[port][place][slot] <= 1'b0;
          end
        end

        always_ff @(posedge clk) begin
          if (store) begin
            hint_words[port][place][slot] <= hint_words_s2;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port of the region builder
  // ---------------------------------------------------------------------------

  for (genvar place = 0; place < PLACEMENTS; place++) begin : g_read
    assign hints_builder_valid[place] = hint_valid[builder_hints_port][place][builder_hints_slot];
    assign hints_builder_words[place] = hint_words[builder_hints_port][place][builder_hints_slot];
  end

endmodule
