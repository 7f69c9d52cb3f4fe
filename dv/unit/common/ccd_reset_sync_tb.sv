// =============================================================================
// ccd_reset_sync_tb.sv
// Random reset pulses through the reset synchronizer
// =============================================================================

module ccd_reset_sync_tb #(
    parameter int PULSES = 500
);

  localparam int WatchdogCycles = PULSES * 60 + 1_000;

  logic clk;
  logic rst_n;
  logic sync_rst_n;

  ccd_reset_sync u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------

  // Edges fall on whole nanoseconds and reset changes on tenths, so the two
  // never coincide.
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  int errors;
  int edges_since_release;
  int releases_checked;
  int short_pulses;
  bit started;

  // The output drops with the input, without waiting for the clock
  always @(negedge rst_n) begin
    edges_since_release = 0;
    #0.05;
    if (sync_rst_n !== 1'b0) begin
      errors++;
      $display("ERROR: %0t output still high after reset was asserted", $time);
    end
  end

  // The output rises on the second edge after release
  always @(posedge clk) begin
    if (rst_n && started) begin
      edges_since_release++;
    end
    #0.05;
    if (started && sync_rst_n !== (edges_since_release >= 2)) begin
      errors++;
      $display("ERROR: %0t output %b after %0d edges with reset released", $time, sync_rst_n,
               edges_since_release);
    end
    releases_checked += int'(started && edges_since_release == 2);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int          low_tenths;
    int          high_tenths;


    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_reset_sync_tb seed=%0d", seed);

    rst_n = 1'b1;
    #0.3;
    rst_n   = 1'b0;
    started = 1'b1;

    for (int pulse = 0; pulse < PULSES; pulse++) begin
      // Pulses from a fraction of a cycle to several cycles long
      low_tenths  = ($urandom_range(3, 0) == 0) ? $urandom_range(80, 1) : $urandom_range(400, 1);
      high_tenths = $urandom_range(500, 1);
      short_pulses += int'(low_tenths < 100);
      if (low_tenths % 10 == 0) begin
        low_tenths++;
      end
      if (high_tenths % 10 == 0) begin
        high_tenths++;
      end
      repeat (low_tenths) #0.1;
      rst_n = 1'b1;
      repeat (high_tenths) #0.1;
      rst_n = 1'b0;
    end
    #50;
    rst_n = 1'b1;
    #50;

    if (errors == 0 && releases_checked > PULSES / 4 && short_pulses > 0) begin
      $display("TEST PASSED: %0d pulses, %0d releases checked, %0d shorter than a cycle", PULSES,
               releases_checked, short_pulses);
    end else begin
      $display("ERROR: %0d mismatches, %0d releases checked, %0d short pulses", errors,
               releases_checked, short_pulses);
      $fatal(1);
    end
    $finish;
  end

endmodule
