// ============================================================================
// ccd_tag_rebase.sv  New T-CONT tags for a pass update
// ============================================================================

module ccd_tag_rebase
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          caller_rebase_valid_s0,
    input  rebase_mode_e                  caller_rebase_mode_s0,
    input  tag_t                          caller_rebase_start_s0,
    input  tag_t                          caller_rebase_finish_s0,
    input  tag_t                          caller_rebase_vtime_s0,
    input  logic         [    WSUM_W-1:0] caller_rebase_weight_s0,
    input  logic         [INC_WORD_W-1:0] caller_rebase_words_s0,
    input  logic                          caller_rebase_window_s0,
    output logic                          rebase_caller_valid_s3,
    output tag_t                          rebase_caller_start_s3,
    output tag_t                          rebase_caller_finish_s3,
    output logic                          rebase_caller_moved_s3
);

  // ==========================================================================
  // Window table
  // ==========================================================================

  // INC(FRAME_WORDS, w) for the weights 1 to 64, indexed by the low six bits
  // of the weight, so that weight 64 sits at index 0
  localparam int unsigned WindowN = 1 << WEIGHT_W;

  typedef tag_t [WindowN-1:0] window_table_t;

  function automatic window_table_t build_window_table();
    window_table_t   table_value;
    longint unsigned product;
    for (int unsigned n = 0; n < WindowN; n++) begin
      product        = longint'(FRAME_WORDS) * longint'(recip_value((n == 0) ? WindowN : n));
      table_value[n] = TAG_W'(product >> 8);
    end
    return table_value;
  endfunction

  localparam window_table_t WindowTable = build_window_table();

  // ==========================================================================
  // Stage 0: new start tag
  // ==========================================================================

  tag_t start_s0;
  tag_t clamp_s0;

  always_comb begin
    clamp_s0 = tag_max(caller_rebase_finish_s0, caller_rebase_vtime_s0);
    unique case (caller_rebase_mode_s0)
      REBASE_FRESH:  start_s0 = caller_rebase_vtime_s0;
      REBASE_RESUME: start_s0 = clamp_s0;
      default:       start_s0 = caller_rebase_start_s0;
    endcase
  end

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  typedef struct packed {
    rebase_mode_e mode;
    tag_t         start;
    tag_t         finish;
  } rebase_stage_t;

  logic          [INC_WORD_W-1:0] words_s1;
  rebase_stage_t                  stage_s1;
  rebase_stage_t                  stage_s2;
  rebase_stage_t                  stage_s3;
  logic                           valid_s1;
  logic                           valid_s2;
  tag_t                           increment_s3;
  logic                           inc_valid_s3;
  logic                           window_s1;
  logic                           window_s2;
  logic          [  WEIGHT_W-1:0] window_index_s1;
  tag_t                           vtime_s1;
  tag_t                           low_s2;
  tag_t                           high_s2;
  logic                           below_s2;
  logic                           above_s2;
  logic                           moved_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= caller_rebase_valid_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_s1        <= '0;
      window_s1       <= 1'b0;
      window_index_s1 <= '0;
      vtime_s1        <= '0;
      stage_s1        <= '0;
    end else if (caller_rebase_valid_s0) begin
      words_s1 <= caller_rebase_words_s0;
      window_s1 <= caller_rebase_window_s0;
      window_index_s1 <= caller_rebase_weight_s0[WEIGHT_W-1:0];
      vtime_s1 <= caller_rebase_vtime_s0;
      stage_s1 <= '{
          mode: caller_rebase_mode_s0,
          start: start_s0,
          finish: (caller_rebase_mode_s0 == REBASE_IDLE) ? clamp_s0 : caller_rebase_finish_s0
      };
    end
  end

  // Window edges around v[t]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s2  <= '0;
      window_s2 <= 1'b0;
      low_s2    <= '0;
      high_s2   <= '0;
    end else if (valid_s1) begin
      stage_s2  <= stage_s1;
      window_s2 <= window_s1;
      low_s2    <= vtime_s1 - WindowTable[window_index_s1];
      high_s2   <= vtime_s1 + WindowTable[window_index_s1];
    end
  end

  // Start tag held inside the window
  assign below_s2 = window_s2 && !tag_le(low_s2, stage_s2.start);
  assign above_s2 = window_s2 && !tag_le(stage_s2.start, high_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s3 <= '0;
      moved_s3 <= 1'b0;
    end else if (valid_s2) begin
      stage_s3 <= stage_s2;
      moved_s3 <= below_s2 || above_s2;
      if (below_s2) stage_s3.start <= low_s2;
      else if (above_s2) stage_s3.start <= high_s2;
    end
  end

  ccd_tag_inc u_tag_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (caller_rebase_valid_s0),
      .caller_inc_weight_s0(caller_rebase_weight_s0),
      .caller_inc_words_s1 (words_s1),
      .inc_caller_valid_s3 (inc_valid_s3),
      .inc_caller_value_s3 (increment_s3)
  );

  // ==========================================================================
  // Stage 3: finish tag
  // ==========================================================================

  assign rebase_caller_valid_s3 = inc_valid_s3;
  assign rebase_caller_start_s3 = stage_s3.start;
  assign rebase_caller_moved_s3 = moved_s3;

  always_comb begin
    unique case (stage_s3.mode)
      REBASE_FRESH, REBASE_KEEP, REBASE_RESUME:
      rebase_caller_finish_s3 = stage_s3.start + increment_s3;
      default: rebase_caller_finish_s3 = moved_s3 ? stage_s3.start + increment_s3 : stage_s3.finish;
    endcase
  end

endmodule
