// =============================================================================
// ccd_axis_slice_tb.sv
// Random traffic test of the AXI4-Stream register slice
// =============================================================================

module ccd_axis_slice_tb #(
    parameter int WIDTH      = 24,
    parameter int OPERATIONS = 20_000
);

  localparam int StreamCycles = 1_000;
  localparam int WatchdogCycles = OPERATIONS + StreamCycles + 1_000;
  localparam int PhaseCycles = 200;

  logic             clk;
  logic             rst_n;
  logic             upstream_slice_tvalid;
  logic [WIDTH-1:0] upstream_slice_tdata;
  logic             slice_upstream_tready;
  logic             slice_downstream_tvalid;
  logic [WIDTH-1:0] slice_downstream_tdata;
  logic             downstream_slice_tready;

  ccd_axis_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .upstream_slice_tvalid  (upstream_slice_tvalid),
      .upstream_slice_tdata   (upstream_slice_tdata),
      .slice_upstream_tready  (slice_upstream_tready),
      .slice_downstream_tvalid(slice_downstream_tvalid),
      .slice_downstream_tdata (slice_downstream_tdata),
      .downstream_slice_tready(downstream_slice_tready)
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

  // The slice holds up to two beats, and a beat reaches the output one cycle
  // after it is taken. Ready stays low in reset and in the first cycle after
  // release.
  logic [WIDTH-1:0] model          [$];
  bit               ready_up;
  int               errors;
  int               resets;
  int               beats_checked;
  int               stalled_cycles;
  int               skid_cycles;
  int               stream_beats;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR: %0t %s (beats held %0d)", $time, what, model.size());
    end
  endtask

  task automatic check_outputs();
    check(slice_downstream_tvalid == (model.size() != 0), "TVALID differs from the model");
    check(slice_upstream_tready == (ready_up && model.size() < 2), "TREADY differs from the model");
    if (slice_downstream_tvalid && model.size() != 0) begin
      check(slice_downstream_tdata === model[0], "TDATA differs from the model");
    end
  endtask

  // One cycle, with transfers taken from the model's own ready and valid
  task automatic step(bit valid, logic [WIDTH-1:0] data, bit ready, output bit take);
    bit give;
    check_outputs();
    upstream_slice_tvalid = valid;
    upstream_slice_tdata = data;
    downstream_slice_tready = ready;
    take = valid && ready_up && model.size() < 2;
    give = ready && model.size() != 0;
    stalled_cycles += int'(model.size() != 0 && !ready);
    skid_cycles += int'(model.size() == 2);
    if (give) begin
      void'(model.pop_front());
      beats_checked++;
    end
    if (take) begin
      model.push_back(data);
    end
    @(negedge clk);
    ready_up = 1'b1;
  endtask

  // Reset with a beat offered from a negedge, held for a number of clock
  // edges, zero for a pulse that falls between two edges
  task automatic reset_with_beat(int edges, logic [WIDTH-1:0] data, bit ready);
    upstream_slice_tvalid = 1'b1;
    upstream_slice_tdata = data;
    downstream_slice_tready = ready;
    #0.4;
    rst_n = 1'b0;
    model.delete();
    ready_up = 1'b0;
    resets++;
    #0.1;
    check(!slice_upstream_tready, "TREADY in reset without an edge");
    check(!slice_downstream_tvalid, "TVALID in reset without an edge");

    // TREADY only changes at an edge or a reset, so the values seen between
    // edges are those that the next edge samples
    for (int edge_count = 0; edge_count < edges; edge_count++) begin
      @(negedge clk);
      check(!slice_upstream_tready, "TREADY in reset at a clock edge");
      check(!slice_downstream_tvalid, "TVALID in reset at a clock edge");
    end
    if (edges == 0) begin
      #0.5;
    end
    rst_n = 1'b1;

    // The beat stays offered, and the first edge after release takes nothing
    #0.1;
    check(!slice_upstream_tready, "TREADY in the first cycle after release");
    @(negedge clk);
    ready_up = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned             seed;
    int                      valid_percent;
    int                      ready_percent;
    bit                      valid;
    logic        [WIDTH-1:0] data;
    int                      beats_before;
    bit                      taken;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_axis_slice_tb WIDTH=%0d seed=%0d", WIDTH, seed);

    upstream_slice_tvalid = 1'b0;
    upstream_slice_tdata = '0;
    downstream_slice_tready = 1'b0;
    ready_up = 1'b0;
    rst_n = 1'b1;
    #0.3;
    rst_n = 1'b0;
    @(negedge clk);

    // A beat offered in reset is taken only in the second cycle after release
    valid = 1'b1;
    data  = WIDTH'($urandom());
    taken = 1'b0;
    reset_with_beat(4, data, 1'b1);

    // Random traffic. A beat offered and not taken is held unchanged.
    for (int cycle = 0; cycle < OPERATIONS; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        valid_percent = $urandom_range(100, 10);
        ready_percent = $urandom_range(100, 10);
      end
      // Resets in mid-traffic with a beat offered, with and without edges
      if (cycle % (OPERATIONS / 8) == OPERATIONS / 16) begin
        if (!valid || taken) begin
          data = WIDTH'($urandom());
        end
        valid = 1'b1;
        taken = 1'b0;
        reset_with_beat(cycle / (OPERATIONS / 8) % 4, data, $urandom_range(1, 0) == 1);
      end
      if (!valid || taken) begin
        valid = $urandom_range(99, 0) < valid_percent;
        data  = WIDTH'($urandom());
      end
      step(valid, data, $urandom_range(99, 0) < ready_percent, taken);
    end

    // Full throughput with both sides always willing
    beats_before = beats_checked;
    for (int cycle = 0; cycle < StreamCycles; cycle++) begin
      step(1'b1, WIDTH'($urandom()), 1'b1, taken);
    end
    stream_beats = beats_checked - beats_before;
    check(stream_beats >= StreamCycles - 2, "throughput below one beat per cycle");
    check_outputs();

    if (errors == 0 && beats_checked > OPERATIONS / 10 && stalled_cycles > 0 && skid_cycles > 0 &&
        resets == 9) begin
      $display("TEST PASSED: %0d beats, %0d stalled cycles, %0d with the skid full, %0d of %0d,",
               beats_checked, stalled_cycles, skid_cycles, stream_beats, StreamCycles,
               " %0d resets", resets);
    end else begin
      $display("ERROR: %0d mismatches, %0d beats, %0d stalled, %0d skid full, %0d streamed,",
               errors, beats_checked, stalled_cycles, skid_cycles, stream_beats, " %0d resets",
               resets);
      $fatal(1);
    end
    $finish;
  end

endmodule
