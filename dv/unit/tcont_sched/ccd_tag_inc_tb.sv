// ============================================================================
// ccd_tag_inc_tb.sv  Tag increment against a direct computation
// ============================================================================

module ccd_tag_inc_tb;

  import ccd_pkg::*;
  import ccd_sched_pkg::*;

  localparam int RandomCount = 200_000;
  localparam int WatchdogCycles = 2 * RandomCount + 10_000;
  localparam int Latency = 3;

  logic                  clk;
  logic                  rst_n;
  logic                  valid_s0;
  logic [    WSUM_W-1:0] weight_s0;
  logic [INC_WORD_W-1:0] words_s1;
  logic                  valid_s3;
  tag_t                  value_s3;

  ccd_tag_inc u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (valid_s0),
      .caller_inc_weight_s0(weight_s0),
      .caller_inc_words_s1 (words_s1),
      .inc_caller_valid_s3 (valid_s3),
      .inc_caller_value_s3 (value_s3)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Direct computation from the tag arithmetic rules
  // ==========================================================================

  function automatic longint unsigned expected_inc(int q, int w);
    longint unsigned n;
    longint unsigned recip;
    int length;
    int e;
    if (w == 0) return 0;
    length = $clog2(w + 1);
    e = (length > 10) ? length - 10 : 0;
    n = longint'(w) >> e;
    recip = ((64'd1 << 20) + n / 2) / n;
    return (longint'(q) * recip) >> (8 + e);
  endfunction

  // ==========================================================================
  // Stimulus and check
  // ==========================================================================

  typedef struct {
    int words;
    int weight;
  } operand_t;

  operand_t sent   [$];
  operand_t issued [$];
  int       errors;
  int       checks;

  always @(posedge clk) begin
    if (valid_s3) begin
      operand_t operand;
      longint unsigned expected;
      operand  = issued.pop_front();
      expected = expected_inc(operand.words, operand.weight);
      checks++;
      if (value_s3 != tag_t'(expected)) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR: INC(%0d, %0d) = %0d, expected %0d", operand.words, operand.weight,
                   value_s3, expected);
        end
      end
    end
  end

  localparam int EdgeWeights[14] = '{
      0,
      1,
      2,
      63,
      64,
      65,
      1023,
      1024,
      1025,
      2047,
      2048,
      65535,
      65536,
      131071
  };
  localparam int EdgeWords[9] = '{0, 1, 16, 17, 64, 4096, 38880, 38895, 65535};

  initial begin
    operand_t operand;
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    valid_s0 = 1'b0;
    weight_s0 = '0;
    words_s1 = '0;
    void'($urandom(32'd7411));
    foreach (EdgeWeights[a]) begin
      foreach (EdgeWords[b]) sent.push_back('{words: EdgeWords[b], weight: EdgeWeights[a]});
    end
    for (int n = 0; n < RandomCount; n++) begin
      case ($urandom_range(
          3, 0
      ))
        0: operand.weight = int'($urandom_range(64, 1));
        1: operand.weight = int'($urandom_range(1024, 0));
        default: operand.weight = int'($urandom_range(131071, 0));
      endcase
      operand.words = int'($urandom_range(65535, 0));
      sent.push_back(operand);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The weight goes in one cycle before its word count
    for (int n = 0; n < sent.size(); n++) begin
      @(negedge clk);
      words_s1 = valid_s0 ? INC_WORD_W'(issued[$].words) : INC_WORD_W'($urandom());
      valid_s0 = ($urandom_range(4, 0) != 0);
      if (valid_s0) begin
        weight_s0 = WSUM_W'(sent[n].weight);
        issued.push_back(sent[n]);
      end else begin
        weight_s0 = WSUM_W'($urandom());
        n--;
      end
    end
    @(negedge clk);
    words_s1 = valid_s0 ? INC_WORD_W'(issued[$].words) : '0;
    valid_s0 = 1'b0;
    repeat (Latency + 4) @(negedge clk);
    if (issued.size() != 0) begin
      $display("ERROR: %0d results missing", issued.size());
      errors++;
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > RandomCount) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
