// =============================================================================
// ccd_cfg_admission.sv
// Admission check of one port's shadow generation
// =============================================================================

// The check runs once per commit while the shadow is closed. The T-CONT sums
// come in ready from the incremental accounting, the small tables are scanned
// one entry per cycle and the placement ranges are compared one row per cycle,
// so the check takes about 40 cycles.
module ccd_cfg_admission
  import ccd_pkg::*;
#(
    localparam int GwWidth       = 27,
    localparam int GnWidth       = TCONT_W + 1,
    localparam int ProfileCountW = ONU_W + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic              bank_adm_start,
    input  logic [PORT_W-1:0] bank_adm_port,
    output logic              adm_bank_done,
    output logic              adm_bank_pass,

    input tenant_cfg_t [PORTS-1:0][TENANTS-1:0] small_adm_tenant,
    input profile_cfg_t [PORTS-1:0][PROFILES-1:0] small_adm_profile,
    input placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] small_adm_placement,
    input port_cfg_t [PORTS-1:0] small_adm_port,
    input logic [GwWidth-1:0] large_adm_gw[PORTS],
    input logic [GnWidth-1:0] large_adm_gn[PORTS],
    input logic [ProfileCountW-1:0] large_adm_profile_onus[PORTS][PROFILES]
);

  // ---------------------------------------------------------------------------
  // Widths and states
  // ---------------------------------------------------------------------------

  localparam int RangeWidth = WORD_W + 1;
  localparam int SumWidth = 21;
  localparam int TotalWidth = GwWidth + 1;
  localparam int RecordWidth = 12;
  localparam int CountWidth = PLACE_W + 1;
  localparam int MarginWidth = OVERHEAD_W + 2;
  localparam int ProductWidth = ProfileCountW + OVERHEAD_W;
  localparam int PollWidth = 17;
  localparam logic [RangeWidth-1:0] FrameWords = RangeWidth'(FRAME_WORDS);
  localparam logic [MarginWidth-1:0] SplitSlack = MarginWidth'(SPLIT_SLACK);
  localparam int TotalSteps = 4;

  typedef enum logic [2:0] {
    ADM_IDLE,
    ADM_PREPARE,
    ADM_SCAN,
    ADM_OVERLAP,
    ADM_TOTAL,
    ADM_DONE
  } adm_state_e;

  adm_state_e                  state_q;
  logic       [    PORT_W-1:0] port_q;
  logic       [CountWidth-1:0] count_q;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ADM_IDLE;
      count_q <= '0;
    end else begin
      unique case (state_q)
        ADM_IDLE: begin
          if (bank_adm_start) begin
            state_q <= ADM_PREPARE;
          end
        end
        ADM_PREPARE: begin
          state_q <= ADM_SCAN;
          count_q <= '0;
        end
        ADM_SCAN: begin
          if (count_q == CountWidth'(PLACEMENTS)) begin
            state_q <= ADM_OVERLAP;
            count_q <= '0;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        ADM_OVERLAP: begin
          if (count_q == CountWidth'(PLACEMENTS - 1)) begin
            state_q <= ADM_TOTAL;
            count_q <= '0;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        ADM_TOTAL: begin
          if (count_q == CountWidth'(TotalSteps)) begin
            state_q <= ADM_DONE;
          end
          count_q <= count_q + 1'b1;
        end
        ADM_DONE: state_q <= ADM_IDLE;
        default:  state_q <= ADM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
    end else if (state_q == ADM_IDLE && bank_adm_start) begin
      port_q <= bank_adm_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Port terms
  // ---------------------------------------------------------------------------

  logic [ OVERHEAD_W-1:0] hmax_q;
  logic [MarginWidth-1:0] margin_q;
  logic [  PollWidth-1:0] poll_words_q;
  logic [ OVERHEAD_W-1:0] hmax_now;
  logic [ OVERHEAD_W-1:0] low_pair;
  logic [ OVERHEAD_W-1:0] high_pair;

  assign low_pair = (small_adm_profile[port_q][0].overhead > small_adm_profile[port_q][1].overhead)
      ? small_adm_profile[port_q][0].overhead : small_adm_profile[port_q][1].overhead;
  assign high_pair = (small_adm_profile[port_q][2].overhead > small_adm_profile[port_q][3].overhead)
      ? small_adm_profile[port_q][2].overhead : small_adm_profile[port_q][3].overhead;
  assign hmax_now = (low_pair > high_pair) ? low_pair : high_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hmax_q <= '0;
    end else if (state_q == ADM_PREPARE) begin
      hmax_q <= hmax_now;
    end
  end

  // Margin and poll words from the registered HMAX, in the first scan cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_q     <= '0;
      poll_words_q <= '0;
    end else if (state_q == ADM_SCAN && count_q == '0) begin
      margin_q <= {1'b0, hmax_q, 1'b0} + SplitSlack;
      poll_words_q <= PollWidth'(small_adm_port[port_q].poll_budget) *
          (PollWidth'(MIN_GRANT) + PollWidth'(hmax_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Scan of tenants, placements and profiles
  // ---------------------------------------------------------------------------

  logic                    select_valid_q;
  logic [     PLACE_W-1:0] select_index_q;
  logic                    select_tenant_enable_q;
  logic [      WORD_W-1:0] select_min_rate_q;
  logic                    select_enable_q;
  logic [      WORD_W-1:0] select_start_q;
  logic [      WORD_W-1:0] select_words_q;
  logic [    SumWidth-1:0] min_words_q;
  logic [    SumWidth-1:0] region_words_q;
  logic [  CountWidth-1:0] region_count_q;
  logic                    bounds_bad_q;
  logic [  RangeWidth-1:0] range_low_q            [PLACEMENTS];
  logic [  RangeWidth-1:0] range_high_q           [PLACEMENTS];
  logic [  PLACEMENTS-1:0] range_enable_q;
  logic [ProductWidth-1:0] overhead_words_q;

  logic                    scan_select;
  logic [  RangeWidth-1:0] select_low;
  logic [  RangeWidth-1:0] select_high;
  logic                    select_enabled;

  assign scan_select = (state_q == ADM_SCAN) && (count_q < CountWidth'(PLACEMENTS));
  assign select_enabled = select_enable_q;
  assign select_low = RangeWidth'(select_start_q) - RangeWidth'(hmax_q);
  assign select_high = RangeWidth'(select_start_q) + RangeWidth'(select_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q         <= 1'b0;
      select_index_q         <= '0;
      select_tenant_enable_q <= 1'b0;
      select_min_rate_q      <= '0;
      select_enable_q        <= 1'b0;
      select_start_q         <= '0;
      select_words_q         <= '0;
    end else begin
      select_valid_q <= scan_select;
      if (scan_select) begin
        select_index_q         <= count_q[PLACE_W-1:0];
        select_tenant_enable_q <= small_adm_tenant[port_q][count_q[PLACE_W-1:0]].enable;
        select_min_rate_q      <= small_adm_tenant[port_q][count_q[PLACE_W-1:0]].min_rate;
        select_enable_q        <= small_adm_placement[port_q][count_q[PLACE_W-1:0]].enable;
        select_start_q         <= small_adm_placement[port_q][count_q[PLACE_W-1:0]].start;
        select_words_q         <= small_adm_placement[port_q][count_q[PLACE_W-1:0]].words;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_words_q    <= '0;
      region_words_q <= '0;
      region_count_q <= '0;
      bounds_bad_q   <= 1'b0;
    end else if (state_q == ADM_PREPARE) begin
      min_words_q    <= '0;
      region_words_q <= '0;
      region_count_q <= '0;
      bounds_bad_q   <= 1'b0;
    end else if (select_valid_q) begin
      if (select_tenant_enable_q) begin
        min_words_q <= min_words_q + SumWidth'(select_min_rate_q);
      end
      if (select_enabled) begin
        region_words_q <= region_words_q + SumWidth'(select_words_q) + SumWidth'(margin_q);
        region_count_q <= region_count_q + 1'b1;
        if (select_start_q < WORD_W'(hmax_q) || select_high > FrameWords) begin
          bounds_bad_q <= 1'b1;
        end
      end
    end
  end

  for (genvar placement = 0; placement < PLACEMENTS; placement++) begin : g_range
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        range_low_q[placement]    <= '0;
        range_high_q[placement]   <= '0;
        range_enable_q[placement] <= 1'b0;
      end else if (select_valid_q && select_index_q == PLACE_W'(placement)) begin
        range_low_q[placement]    <= select_low;
        range_high_q[placement]   <= select_high;
        range_enable_q[placement] <= select_enabled;
      end
    end
  end

  // OW, one profile per cycle in the first scan cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overhead_words_q <= '0;
    end else if (state_q == ADM_PREPARE) begin
      overhead_words_q <= '0;
    end else if (state_q == ADM_SCAN && count_q < CountWidth'(PROFILES)) begin
      overhead_words_q <= overhead_words_q +
          ProductWidth'(large_adm_profile_onus[port_q][count_q[PROFILE_W-1:0]]) *
          ProductWidth'(small_adm_profile[port_q][count_q[PROFILE_W-1:0]].overhead);
    end
  end

  // ---------------------------------------------------------------------------
  // Pairwise overlap, one row per cycle
  // ---------------------------------------------------------------------------

  logic [PLACEMENTS-1:0] row_hits;
  logic [PLACEMENTS-1:0] later_columns;
  logic [PLACE_W-1:0] row;
  logic overlap_q;

  assign row = count_q[PLACE_W-1:0];
  assign later_columns = ~((PLACEMENTS'(2) << row) - 1'b1);

  for (genvar column = 0; column < PLACEMENTS; column++) begin : g_column
    assign row_hits[column] = later_columns[column] && range_enable_q[row] &&
        range_enable_q[column] && (range_low_q[row] < range_high_q[column]) &&
        (range_low_q[column] < range_high_q[row]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_q <= 1'b0;
    end else if (state_q == ADM_PREPARE) begin
      overlap_q <= 1'b0;
    end else if (state_q == ADM_OVERLAP && |row_hits) begin
      overlap_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Totals, one add per cycle
  // ---------------------------------------------------------------------------

  logic [ TotalWidth-1:0] total_words_q;
  logic [RecordWidth-1:0] records_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_words_q <= '0;
      records_q     <= '0;
    end else if (state_q == ADM_TOTAL) begin
      unique case (count_q)
        CountWidth'(0): begin
          total_words_q <= TotalWidth'(large_adm_gw[port_q]) + TotalWidth'(overhead_words_q);
          records_q     <= RecordWidth'(large_adm_gn[port_q]) +
              RecordWidth'(small_adm_port[port_q].poll_budget);
        end
        CountWidth'(1): begin
          total_words_q <= total_words_q + TotalWidth'(poll_words_q);
          records_q     <= records_q + RecordWidth'({region_count_q, 1'b0}) + RecordWidth'(2);
        end
        CountWidth'(2): total_words_q <= total_words_q + TotalWidth'(region_words_q);
        CountWidth'(3): total_words_q <= total_words_q + TotalWidth'(min_words_q);
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_bank_done <= 1'b0;
      adm_bank_pass <= 1'b0;
    end else begin
      adm_bank_done <= (state_q == ADM_DONE);
      if (state_q == ADM_DONE) begin
        adm_bank_pass <= !bounds_bad_q && !overlap_q &&
            (total_words_q <= TotalWidth'(FRAME_WORDS)) &&
            (records_q <= RecordWidth'(MAX_RECORDS));
      end
    end
  end

endmodule
