// =============================================================================
// ccd_ram_sp_tb.sv
// Random traffic test of the single-port RAM wrapper
// =============================================================================

module ccd_ram_sp_tb #(
    parameter int DEPTH      = 100,
    parameter int WIDTH      = 20,
    parameter int OPERATIONS = 20_000
);

  localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WatchdogCycles = 2 * OPERATIONS + 1_000;
  localparam int HotAddresses = 8;
  localparam int ChunkCount = (WIDTH + 31) / 32;

  logic                    clk;
  logic                    rst_n;
  logic                    client_ram_enable_s0;
  logic                    client_ram_write_s0;
  logic [AddressWidth-1:0] client_ram_address_s0;
  logic [       WIDTH-1:0] client_ram_write_data_s0;
  logic [       WIDTH-1:0] ram_client_read_data_s1;

  ccd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_ram_enable_s0    (client_ram_enable_s0),
      .client_ram_write_s0     (client_ram_write_s0),
      .client_ram_address_s0   (client_ram_address_s0),
      .client_ram_write_data_s0(client_ram_write_data_s0),
      .ram_client_read_data_s1 (ram_client_read_data_s1)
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
  // Reference model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model             [DEPTH];
  bit               written           [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  int               errors;
  int               reads_checked;
  int               holds_checked;
  int               holds_after_write;

  function automatic logic [WIDTH-1:0] random_word();
    logic [ChunkCount*32-1:0] chunks;
    for (int chunk = 0; chunk < ChunkCount; chunk++) begin
      chunks[chunk*32+:32] = $urandom();
    end
    return chunks[WIDTH-1:0];
  endfunction

  // Half the addresses come from both ends of the array, so that words are
  // read back often and the last macro row is exercised.
  function automatic int random_address();
    int hot;
    hot = (DEPTH < HotAddresses) ? DEPTH : HotAddresses;
    case ($urandom_range(
        3, 0
    ))
      0: return $urandom_range(hot - 1, 0);
      1: return DEPTH - 1 - $urandom_range(hot - 1, 0);
      default: return $urandom_range(DEPTH - 1, 0);
    endcase
  endfunction

  task automatic check_output();
    if (!expected_known) begin
      return;
    end
    if (ram_client_read_data_s1 !== expected) begin
      errors++;
      $display("ERROR: %0t read data %h, expected %h", $time, ram_client_read_data_s1, expected);
    end
  endtask

  // One request per cycle, driven and checked on the falling edge
  task automatic request(bit enable, bit write, int address, logic [WIDTH-1:0] data);
    client_ram_enable_s0 = enable;
    client_ram_write_s0 = write;
    client_ram_address_s0 = AddressWidth'(address);
    client_ram_write_data_s0 = data;
    @(negedge clk);
    if (enable && write) begin
      model[address]   = data;
      written[address] = 1'b1;
    end
    if (enable && !write) begin
      expected = model[address];
      expected_known = written[address];
      reads_checked += int'(expected_known);
    end else begin
      holds_checked += int'(expected_known);
      holds_after_write += int'(expected_known && enable);
    end
    check_output();
  endtask

  task automatic reset_dut(int cycles);
    client_ram_enable_s0 = 1'b0;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    expected = '0;
    expected_known = 1'b1;
    check_output();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    bit          enable;
    bit          write;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_ram_sp_tb DEPTH=%0d WIDTH=%0d seed=%0d", DEPTH, WIDTH, seed);

    client_ram_enable_s0 = 1'b0;
    client_ram_write_s0 = 1'b0;
    client_ram_address_s0 = '0;
    client_ram_write_data_s0 = '0;
    rst_n = 1'b0;
    @(negedge clk);
    reset_dut(4);

    for (int operation = 0; operation < OPERATIONS; operation++) begin
      if (operation == OPERATIONS / 2) begin
        reset_dut(3);
      end
      enable = ($urandom_range(3, 0) != 0);
      write  = $urandom_range(1, 0) == 1;
      request(enable, write, random_address(), random_word());
    end

    if (errors == 0 && reads_checked > OPERATIONS / 8 && holds_after_write > 0) begin
      $display("TEST PASSED: %0d reads, %0d held cycles (%0d after a write) checked",
               reads_checked, holds_checked, holds_after_write);
    end else begin
      $display("ERROR: %0d mismatches, %0d reads, %0d held cycles after a write", errors,
               reads_checked, holds_after_write);
      $fatal(1);
    end
    $finish;
  end

endmodule
