// =============================================================================
// ccd_placer_capacity.sv
// Capacity step and quiet-window requests of the placer
// =============================================================================

module ccd_placer_capacity
  import ccd_pkg::*;
#(
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1),
    localparam int GapIndexWidth    = $clog2(PLACEMENTS + 1),
    localparam int CostWidth        = CAP_W + 4
) (
    input logic clk,
    input logic rst_n,

    // Sequencing
    input logic   [PORT_W-1:0]              seq_wheel_port,
    input logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input phase_e [ PORTS-1:0]              seq_all_phase,
    input logic   [ PORTS-1:0]              seq_all_phase_start,
    input logic   [ PORTS-1:0]              seq_all_abort,

    input logic [PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax,

    // Packer sums after the pass
    input logic [PORTS-1:0][TCONT_W:0] pck_plc_alloc_count,
    input logic [PORTS-1:0][CAP_W-1:0] pck_plc_alloc_words,
    input logic [PORTS-1:0][CAP_W-1:0] pck_plc_overhead_words,

    // Region list of the boundary phase
    input region_t [PORTS-1:0][     RegionSlots-1:0] plc_all_region,
    input logic    [PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count,
    input logic    [PORTS-1:0][       CostWidth-1:0] builder_capacity_cost,
    input logic    [PORTS-1:0][          WORD_W-1:0] builder_capacity_gap_start,
    input logic    [PORTS-1:0][          WORD_W-1:0] builder_capacity_gap_length,
    input logic    [PORTS-1:0][   GapIndexWidth-1:0] builder_capacity_gap_index,

    // Region list with a placed window
    output logic                           capacity_builder_write,
    output logic    [          PORT_W-1:0] capacity_builder_port,
    output region_t [     RegionSlots-1:0] capacity_builder_list,
    output logic    [RegionCountWidth-1:0] capacity_builder_count,
    output logic                           capacity_builder_done,

    // Quiet-window requests
    input  logic                     reg_plc_quiet_valid,
    input  logic    [    PORT_W-1:0] reg_plc_quiet_port,
    input  logic    [   FRAME_W-1:0] reg_plc_quiet_stamp,
    input  logic    [   FRAME_W-1:0] reg_plc_quiet_frame,
    input  logic    [    WORD_W-1:0] reg_plc_quiet_length,
    input  logic    [ALLOC_ID_W-1:0] reg_plc_quiet_alloc_id,
    output logic                     plc_reg_quiet_done,
    output result_e                  plc_reg_quiet_result,
    output logic    [     PORTS-1:0] plc_reg_quiet_pending,
    output logic    [     PORTS-1:0] plc_reg_quiet_deferred,

    // Capacity and budget
    output logic [PORTS-1:0]                   plc_tns_cap_valid,
    output logic [PORTS-1:0][       CAP_W-1:0] plc_tns_capacity,
    output logic [PORTS-1:0][RECORD_CNT_W-1:0] plc_tns_budget,

    // Events
    output logic              plc_evt_quiet_placed,
    output logic [PORT_W-1:0] plc_evt_quiet_placed_port,
    output logic              plc_evt_quiet_deferred,
    output logic [PORT_W-1:0] plc_evt_quiet_deferred_port
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int SignedCapWidth = CostWidth + 2;
  localparam int SignedBudgetWidth = TCONT_W + 3;
  localparam int CapacityStepWidth = 2;

  localparam logic [OVERHEAD_W:0] SplitSlack = (OVERHEAD_W + 1)'(SPLIT_SLACK);

  typedef struct packed {
    logic [FRAME_W-1:0]    stamp;
    logic [FRAME_W-1:0]    frame;
    logic [WORD_W-1:0]     length;
    logic [ALLOC_ID_W-1:0] alloc_id;
  } quiet_t;

  logic [            PORTS-1:0] capacity_request;

  // Capacity steps, one port at a time
  logic                         capacity_active;
  logic [           PORT_W-1:0] capacity_port;
  logic [CapacityStepWidth-1:0] capacity_count;
  logic                         capacity_squashed;
  logic                         capacity_load;
  logic [                  2:1] capacity_step;
  logic                         capacity_last_step;

  localparam logic [CapacityStepWidth-1:0] CapacityLastCount = CapacityStepWidth'(2);

  assign capacity_load = !capacity_active && capacity_request[seq_wheel_port];
  assign capacity_last_step = capacity_active && (capacity_count == CapacityLastCount);

  always_comb begin
    for (int step = 1; step < 3; step++) begin
      capacity_step[step] = capacity_active && (capacity_count == CapacityStepWidth'(step - 1));
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_request
    logic taken;

    assign taken = capacity_load && (seq_wheel_port == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capacity_request[port] <= 1'b0;
      end else if (seq_all_abort[port]) begin
        capacity_request[port] <= 1'b0;
      end else if (seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_CAPACITY)) begin
        capacity_request[port] <= 1'b1;
      end else if (taken) begin
        capacity_request[port] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_active   <= 1'b0;
      capacity_port     <= '0;
      capacity_count    <= '0;
      capacity_squashed <= 1'b0;
    end else if (capacity_load) begin
      capacity_active   <= 1'b1;
      capacity_port     <= seq_wheel_port;
      capacity_count    <= '0;
      capacity_squashed <= seq_all_abort[seq_wheel_port];
    end else if (capacity_active) begin
      capacity_count <= capacity_count + 1'b1;
      if (capacity_last_step) begin
        capacity_active <= 1'b0;
      end
      if (seq_all_abort[capacity_port]) begin
        capacity_squashed <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capacity step
  // ---------------------------------------------------------------------------

  region_t [     RegionSlots-1:0] inserted;
  logic    [     RegionSlots-1:0] inserted_valid;
  logic    [RegionCountWidth-1:0] inserted_count;
  logic                           quiet_place_c2;
  logic                           capacity_report;

  assign inserted_count = RegionCountWidth'($countones(inserted_valid));

  quiet_t [           PORTS-1:0] quiet;

  logic   [           TCONT_W:0] count_c0;
  logic   [           CAP_W-1:0] words_c0;
  logic   [           CAP_W-1:0] overhead_c0;
  logic   [       CostWidth-1:0] cost_c0;
  logic   [          WORD_W-1:0] gap_start_c0;
  logic   [          WORD_W-1:0] gap_length_c0;
  logic   [   GapIndexWidth-1:0] gap_index_c0;
  logic   [RegionCountWidth-1:0] regions_c0;
  logic   [      OVERHEAD_W-1:0] hmax_c0;
  logic   [          WORD_W-1:0] quiet_length_c0;
  logic   [      ALLOC_ID_W-1:0] quiet_alloc_id_c0;
  logic                          consider_c0;

  // A pending request made before the sync for frame k+1 or earlier
  logic   [         FRAME_W-1:0] start_build;
  logic                          start_consider;

  assign start_build = seq_all_build[seq_wheel_port];
  assign start_consider = plc_reg_quiet_pending[seq_wheel_port] && frame_before(
      quiet[seq_wheel_port].stamp, start_build
  ) && !frame_before(
      start_build + 1'b1, quiet[seq_wheel_port].frame
  );

  always_ff @(posedge clk) begin
    if (capacity_load) begin
      count_c0          <= pck_plc_alloc_count[seq_wheel_port];
      words_c0          <= pck_plc_alloc_words[seq_wheel_port];
      overhead_c0       <= pck_plc_overhead_words[seq_wheel_port];
      cost_c0           <= builder_capacity_cost[seq_wheel_port];
      gap_start_c0      <= builder_capacity_gap_start[seq_wheel_port];
      gap_length_c0     <= builder_capacity_gap_length[seq_wheel_port];
      gap_index_c0      <= builder_capacity_gap_index[seq_wheel_port];
      regions_c0        <= plc_all_region_count[seq_wheel_port];
      hmax_c0           <= cfg_all_hmax[seq_wheel_port];
      quiet_length_c0   <= quiet[seq_wheel_port].length;
      quiet_alloc_id_c0 <= quiet[seq_wheel_port].alloc_id;
      consider_c0       <= start_consider;
    end
  end

  // Cycle 1: C0, B0 and the window test
  logic signed [   SignedCapWidth-1:0] capacity_c1;
  logic signed [SignedBudgetWidth-1:0] budget_c1;
  logic        [   SignedCapWidth-1:0] threshold_c1;
  logic                                quiet_fits_c1;
  logic                                consider_c1;

  always_ff @(posedge clk) begin
    if (capacity_step[1]) begin
      capacity_c1 <= SignedCapWidth'(FRAME_WORDS) - SignedCapWidth'(cost_c0)
          - SignedCapWidth'(words_c0) - SignedCapWidth'(overhead_c0);
      budget_c1 <= SignedBudgetWidth'(MAX_RECORDS) - SignedBudgetWidth'(count_c0)
          - SignedBudgetWidth'({regions_c0, 1'b0});
      threshold_c1 <= SignedCapWidth'(quiet_length_c0) + SignedCapWidth'(hmax_c0)
          + SignedCapWidth'(SplitSlack);
      quiet_fits_c1 <= (quiet_length_c0 != '0) && (gap_length_c0 >= quiet_length_c0);
      consider_c1 <= consider_c0;
    end
  end

  // Cycle 2: decision and the list with the window
  logic                                quiet_defer_c2;
  logic signed [   SignedCapWidth-1:0] capacity_c2;
  logic signed [SignedBudgetWidth-1:0] budget_c2;
  logic                                quiet_place_c1;
  region_t                             quiet_region_c1;
  region_t     [      RegionSlots-1:0] list_c1;
  region_t     [      RegionSlots-1:0] list_shifted_c1;
  logic        [      RegionSlots-1:0] list_valid_c1;

  assign quiet_place_c1 = consider_c1 && quiet_fits_c1 && (capacity_c1 >= $signed(threshold_c1));
  assign list_c1 = plc_all_region[capacity_port];

  // The list one slot later, for the slots after the window. Slot 0 never
  // takes it, and is filled with zero rather than read below the list.
  assign list_shifted_c1 = {list_c1[RegionSlots-2:0], region_t'('0)};

  always_comb begin
    quiet_region_c1 = '0;
    quiet_region_c1.kind = GRANT_QUIET;
    quiet_region_c1.region_start = gap_start_c0;
    quiet_region_c1.region_end = gap_start_c0 + quiet_length_c0;
    quiet_region_c1.payload_start = gap_start_c0;
    quiet_region_c1.words = quiet_length_c0;
    quiet_region_c1.alloc_id = quiet_alloc_id_c0;
    for (int slot = 0; slot < RegionSlots; slot++) begin
      list_valid_c1[slot] = (slot <= int'(regions_c0));
    end
  end

  always_ff @(posedge clk) begin
    if (capacity_step[2]) begin
      quiet_place_c2 <= quiet_place_c1;
      quiet_defer_c2 <= consider_c1 && !quiet_place_c1;
      capacity_c2 <= quiet_place_c1 ? capacity_c1 - threshold_c1 : capacity_c1;
      budget_c2 <= quiet_place_c1 ? budget_c1 - SignedBudgetWidth'(2) : budget_c1;
      for (int slot = 0; slot < RegionSlots; slot++) begin
        if (slot < int'(gap_index_c0)) begin
          inserted[slot] <= list_c1[slot];
        end else if (slot == int'(gap_index_c0)) begin
          inserted[slot] <= quiet_region_c1;
        end else begin
          inserted[slot] <= list_shifted_c1[slot];
        end
        inserted_valid[slot] <= list_valid_c1[slot];
      end
    end
  end

  // Cycle 3: results
  logic [       CAP_W-1:0] capacity_result;
  logic [RECORD_CNT_W-1:0] budget_result;

  assign capacity_result = capacity_c2[SignedCapWidth-1] ? '0 : CAP_W'(capacity_c2);
  assign budget_result = budget_c2[SignedBudgetWidth-1] ? '0 : RECORD_CNT_W'(budget_c2);
  assign capacity_report = capacity_last_step && !capacity_squashed
      && !seq_all_abort[capacity_port];

  for (genvar port = 0; port < PORTS; port++) begin : g_capacity_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plc_tns_cap_valid[port] <= 1'b0;
      end else begin
        plc_tns_cap_valid[port] <= capacity_report && (capacity_port == PORT_W'(port));
      end
    end

    always_ff @(posedge clk) begin
      if (capacity_report && (capacity_port == PORT_W'(port))) begin
        plc_tns_capacity[port] <= capacity_result;
        plc_tns_budget[port]   <= budget_result;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_evt_quiet_placed   <= 1'b0;
      plc_evt_quiet_deferred <= 1'b0;
    end else begin
      plc_evt_quiet_placed   <= capacity_report && quiet_place_c2;
      plc_evt_quiet_deferred <= capacity_report && quiet_defer_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (capacity_report) begin
      plc_evt_quiet_placed_port   <= capacity_port;
      plc_evt_quiet_deferred_port <= capacity_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet-window requests
  // ---------------------------------------------------------------------------

  logic                request_held;
  logic   [PORT_W-1:0] request_port;
  quiet_t              request;
  logic                request_apply;
  logic                capacity_busy;

  // A request waits while the capacity step of its port reads or writes the
  // pending request.
  assign capacity_busy = (capacity_active && (capacity_port == request_port))
      || (capacity_load && (seq_wheel_port == request_port));
  assign request_apply = request_held && (seq_wheel_port == request_port) && !capacity_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_held <= 1'b0;
    end else if (reg_plc_quiet_valid) begin
      request_held <= 1'b1;
    end else if (request_apply) begin
      request_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_plc_quiet_valid) begin
      request_port <= reg_plc_quiet_port;
      request <= '{
          stamp: reg_plc_quiet_stamp,
          frame: reg_plc_quiet_frame,
          length: reg_plc_quiet_length,
          alloc_id: reg_plc_quiet_alloc_id
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plc_reg_quiet_done   <= 1'b0;
      plc_reg_quiet_result <= RESULT_OK;
    end else begin
      plc_reg_quiet_done <= request_apply;
      if (request_apply) begin
        plc_reg_quiet_result <= (plc_reg_quiet_pending[request_port] && (request.length != '0))
            ? RESULT_BUSY : RESULT_OK;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_quiet_port
    logic apply_here;
    logic decided_here;

    assign apply_here   = request_apply && (request_port == PORT_W'(port));
    assign decided_here = capacity_report && (capacity_port == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plc_reg_quiet_pending[port] <= 1'b0;
      end else if (apply_here && (request.length == '0)) begin
        plc_reg_quiet_pending[port] <= 1'b0;
      end else if (apply_here && !plc_reg_quiet_pending[port]) begin
        plc_reg_quiet_pending[port] <= 1'b1;
      end else if (decided_here && quiet_place_c2) begin
        plc_reg_quiet_pending[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (apply_here && !plc_reg_quiet_pending[port] && (request.length != '0)) begin
        quiet[port] <= request;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plc_reg_quiet_deferred[port] <= 1'b0;
      end else if (decided_here && quiet_place_c2) begin
        plc_reg_quiet_deferred[port] <= 1'b0;
      end else if (decided_here && quiet_defer_c2) begin
        plc_reg_quiet_deferred[port] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region list and done
  // ---------------------------------------------------------------------------

  assign capacity_builder_write = capacity_report && quiet_place_c2;
  assign capacity_builder_port  = capacity_port;
  assign capacity_builder_list  = inserted;
  assign capacity_builder_count = inserted_count;
  assign capacity_builder_done  = capacity_report;

endmodule
