// =============================================================================
// ccd_sla_region.sv
// Region words of the visited T-CONT
// =============================================================================

// The region list is stable during the pass, so the lookup compares the
// visited T-CONT with every listed region in parallel.
module ccd_sla_region
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  ccd_pkg::region_t [   PORTS-1:0][     REGIONS-1:0] plc_all_region,
    input  logic             [   PORTS-1:0][REGION_CNT_W-1:0] plc_all_region_count,
    input  logic                                              sla_region_valid_s1,
    input  logic             [  PORT_W-1:0]                   sla_region_port_s1,
    input  logic             [ TCONT_W-1:0]                   sla_region_tcont_s1,
    output logic                                              region_sla_hit_s4,
    output logic             [BUCKET_W-1:0]                   region_sla_words_s4
);

  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned GroupWidth = WORD_W + 3;
  localparam int unsigned TotalWidth = GroupWidth + 2;

  logic [REGIONS-1:0] match_s1;

  for (genvar region = 0; region < REGIONS; region++) begin : g_match
    assign match_s1[region] =
        (REGION_CNT_W'(region) < plc_all_region_count[sla_region_port_s1]) &&
        (plc_all_region[sla_region_port_s1][region].kind == GRANT_ALLOC) &&
        (plc_all_region[sla_region_port_s1][region].tcont == sla_region_tcont_s1);
  end

  // Stage 1: matching words
  logic                           valid_s2;
  logic                           hit_s2;
  logic [REGIONS-1:0][WORD_W-1:0] words_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= sla_region_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sla_region_valid_s1) begin
      hit_s2 <= |match_s1;
      for (int region = 0; region < REGIONS; region++) begin
        words_s2[region] <= match_s1[region] ?
            plc_all_region[sla_region_port_s1][region].words : '0;
      end
    end
  end

  // Stage 2: group sums, the last group takes the seventeenth region
  logic                              valid_s3;
  logic                              hit_s3;
  logic [Groups-1:0][GroupWidth-1:0] group_s3;
  logic [Groups-1:0][GroupWidth-1:0] group_s2;

  // Each group is one multi-operand sum, built as a carry-save tree
  for (genvar group = 0; group < Groups; group++) begin : g_group
    if (group == Groups - 1) begin : g_last
      assign group_s2[group] =
          GroupWidth'(words_s2[group*GroupSize]) + GroupWidth'(words_s2[group*GroupSize+1]) +
          GroupWidth'(words_s2[group*GroupSize+2]) + GroupWidth'(words_s2[group*GroupSize+3]) +
          GroupWidth'(words_s2[REGIONS-1]);
    end else begin : g_full
      assign group_s2[group] =
          GroupWidth'(words_s2[group*GroupSize]) + GroupWidth'(words_s2[group*GroupSize+1]) +
          GroupWidth'(words_s2[group*GroupSize+2]) + GroupWidth'(words_s2[group*GroupSize+3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      hit_s3   <= hit_s2;
      group_s3 <= group_s2;
    end
  end

  // Stage 3: total, held to the bucket width
  logic [TotalWidth-1:0] total_s3;

  assign total_s3 = TotalWidth'(group_s3[0]) + TotalWidth'(group_s3[1]) +
      TotalWidth'(group_s3[2]) + TotalWidth'(group_s3[3]);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      region_sla_hit_s4 <= hit_s3;
      region_sla_words_s4 <= (total_s3 >= TotalWidth'(2 ** BUCKET_W)) ? '1 : total_s3[BUCKET_W-1:0];
    end
  end

endmodule
