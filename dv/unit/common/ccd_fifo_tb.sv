// =============================================================================
// ccd_fifo_tb.sv
// Random traffic test of the synchronous FIFO
// =============================================================================

module ccd_fifo_tb #(
    parameter int WIDTH      = 16,
    parameter int DEPTH      = 5,
    parameter int OPERATIONS = 20_000
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int WatchdogCycles = OPERATIONS + 1_000;
  localparam int PhaseCycles = 200;

  logic                  clk;
  logic                  rst_n;
  logic                  upstream_fifo_valid;
  logic [     WIDTH-1:0] upstream_fifo_data;
  logic                  fifo_upstream_ready;
  logic                  fifo_downstream_valid;
  logic [     WIDTH-1:0] fifo_downstream_data;
  logic                  downstream_fifo_ready;
  logic [CountWidth-1:0] fifo_count;

  ccd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (upstream_fifo_valid),
      .upstream_fifo_data   (upstream_fifo_data),
      .fifo_upstream_ready  (fifo_upstream_ready),
      .fifo_downstream_valid(fifo_downstream_valid),
      .fifo_downstream_data (fifo_downstream_data),
      .downstream_fifo_ready(downstream_fifo_ready),
      .fifo_count           (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Reference queue and checks
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model           [$];
  int               errors;
  int               pops_checked;
  int               full_cycles;
  int               empty_cycles;
  int               blocked_pushes;
  int               push_pop_cycles;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR: %0t %s (count %0d, model %0d)", $time, what, fifo_count, model.size());
    end
  endtask

  task automatic check_outputs();
    check(int'(fifo_count) == model.size(), "count differs from the model");
    check(fifo_downstream_valid == (model.size() != 0), "valid differs from the model");
    check(fifo_upstream_ready == (model.size() < DEPTH), "ready differs from the model");
    if (fifo_downstream_valid && model.size() != 0) begin
      check(fifo_downstream_data === model[0], "head data differs from the model");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int          push_percent;
    int          pop_percent;
    bit          push;
    bit          pop;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_fifo_tb WIDTH=%0d DEPTH=%0d seed=%0d", WIDTH, DEPTH, seed);

    upstream_fifo_valid = 1'b0;
    upstream_fifo_data = '0;
    downstream_fifo_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < OPERATIONS; cycle++) begin
      // Traffic changes between filling, draining and balanced phases
      if (cycle % PhaseCycles == 0) begin
        push_percent = $urandom_range(100, 0);
        pop_percent  = $urandom_range(100, 0);
      end

      // Reset under traffic, after which the FIFO must be empty
      if (cycle == OPERATIONS / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        check(fifo_count == '0 && !fifo_downstream_valid, "not empty in reset");
        @(negedge clk);
        model.delete();
        rst_n = 1'b1;
      end

      check_outputs();
      full_cycles += int'(model.size() == DEPTH);
      empty_cycles += int'(model.size() == 0);

      upstream_fifo_valid = $urandom_range(99, 0) < push_percent;
      upstream_fifo_data = WIDTH'($urandom());
      downstream_fifo_ready = $urandom_range(99, 0) < pop_percent;

      // Transfers follow the model, whose ready and valid were just checked
      push = upstream_fifo_valid && model.size() < DEPTH;
      pop = downstream_fifo_ready && model.size() != 0;
      blocked_pushes += int'(upstream_fifo_valid && !push);
      push_pop_cycles += int'(push && pop);
      if (pop) begin
        void'(model.pop_front());
        pops_checked++;
      end
      if (push) begin
        model.push_back(upstream_fifo_data);
      end
      @(negedge clk);
    end
    check_outputs();

    if (errors == 0 && pops_checked > OPERATIONS / 10 && full_cycles > 0 && empty_cycles > 0 &&
        blocked_pushes > 0 && (push_pop_cycles > 0 || DEPTH == 1)) begin
      $display("TEST PASSED: %0d pops, %0d full and %0d empty cycles, %0d blocked pushes",
               pops_checked, full_cycles, empty_cycles, blocked_pushes);
    end else begin
      $display("ERROR: %0d mismatches, %0d pops, %0d full, %0d empty, %0d blocked, %0d both",
               errors, pops_checked, full_cycles, empty_cycles, blocked_pushes, push_pop_cycles);
      $fatal(1);
    end
    $finish;
  end

endmodule
