// =============================================================================
// ccd_ram_1r1w_tb.sv
// Random traffic test of the one-read one-write RAM wrapper
// =============================================================================

module ccd_ram_1r1w_tb #(
    parameter int DEPTH      = 16,
    parameter int WIDTH      = 48,
    parameter int OPERATIONS = 20_000
);

  localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WatchdogCycles = 2 * OPERATIONS + 1_000;
  localparam int HotAddresses = 8;
  localparam int ChunkCount = (WIDTH + 31) / 32;

  logic                    clk;
  logic                    rst_n;
  logic                    writer_ram_enable_s0;
  logic [AddressWidth-1:0] writer_ram_address_s0;
  logic [       WIDTH-1:0] writer_ram_data_s0;
  logic                    reader_ram_enable_s0;
  logic [AddressWidth-1:0] reader_ram_address_s0;
  logic [       WIDTH-1:0] ram_reader_data_s1;

  ccd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .writer_ram_enable_s0 (writer_ram_enable_s0),
      .writer_ram_address_s0(writer_ram_address_s0),
      .writer_ram_data_s0   (writer_ram_data_s0),
      .reader_ram_enable_s0 (reader_ram_enable_s0),
      .reader_ram_address_s0(reader_ram_address_s0),
      .ram_reader_data_s1   (ram_reader_data_s1)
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

  logic [WIDTH-1:0] model              [DEPTH];
  bit               written            [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  int               errors;
  int               reads_checked;
  int               collisions_checked;
  int               holds_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [ChunkCount*32-1:0] chunks;
    for (int chunk = 0; chunk < ChunkCount; chunk++) begin
      chunks[chunk*32+:32] = $urandom();
    end
    return chunks[WIDTH-1:0];
  endfunction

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
    if (expected_known && ram_reader_data_s1 !== expected) begin
      errors++;
      $display("ERROR: %0t read data %h, expected %h", $time, ram_reader_data_s1, expected);
    end
  endtask

  // A read sees the array before the write of the same cycle
  task automatic access (bit write_enable, int write_address, logic [WIDTH-1:0] data,
                         bit read_enable, int read_address);
    writer_ram_enable_s0 = write_enable;
    writer_ram_address_s0 = AddressWidth'(write_address);
    writer_ram_data_s0 = data;
    reader_ram_enable_s0 = read_enable;
    reader_ram_address_s0 = AddressWidth'(read_address);
    @(negedge clk);
    if (read_enable) begin
      expected = model[read_address];
      expected_known = written[read_address];
      reads_checked += int'(expected_known);
      collisions_checked += int'(expected_known && write_enable && write_address == read_address);
    end else begin
      holds_checked += int'(expected_known);
    end
    if (write_enable) begin
      model[write_address]   = data;
      written[write_address] = 1'b1;
    end
    check_output();
  endtask

  task automatic reset_dut(int cycles);
    writer_ram_enable_s0 = 1'b0;
    reader_ram_enable_s0 = 1'b0;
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
    int          write_address;
    int          read_address;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ccd_ram_1r1w_tb DEPTH=%0d WIDTH=%0d seed=%0d", DEPTH, WIDTH, seed);

    writer_ram_enable_s0 = 1'b0;
    writer_ram_address_s0 = '0;
    writer_ram_data_s0 = '0;
    reader_ram_enable_s0 = 1'b0;
    reader_ram_address_s0 = '0;
    rst_n = 1'b0;
    @(negedge clk);
    reset_dut(4);

    for (int operation = 0; operation < OPERATIONS; operation++) begin
      if (operation == OPERATIONS / 2) begin
        reset_dut(3);
      end
      write_address = random_address();
      read_address  = ($urandom_range(3, 0) == 0) ? write_address : random_address();
      access ($urandom_range(1, 0) == 1, write_address, random_word(), $urandom_range(1, 0) == 1,
              read_address);
    end

    if (errors == 0 && reads_checked > OPERATIONS / 8 && collisions_checked > 0 &&
        holds_checked > 0) begin
      $display("TEST PASSED: %0d reads (%0d beside a write to the same word), %0d held cycles",
               reads_checked, collisions_checked, holds_checked);
    end else begin
      $display("ERROR: %0d mismatches, %0d reads, %0d same-word reads, %0d held cycles", errors,
               reads_checked, collisions_checked, holds_checked);
      $fatal(1);
    end
    $finish;
  end

endmodule
