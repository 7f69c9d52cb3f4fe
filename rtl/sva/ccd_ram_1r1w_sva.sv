// =============================================================================
// ccd_ram_1r1w_sva.sv
// Checker for the one-read one-write RAM wrapper
// =============================================================================

module ccd_ram_1r1w_sva #(
    parameter  int DEPTH        = 32,
    parameter  int WIDTH        = 32,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    writer_ram_enable_s0,
    input logic [AddressWidth-1:0] writer_ram_address_s0,
    input logic [       WIDTH-1:0] writer_ram_data_s0,
    input logic                    reader_ram_enable_s0,
    input logic [AddressWidth-1:0] reader_ram_address_s0,
    input logic [       WIDTH-1:0] ram_reader_data_s1
);

  // Requests
  enables_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {writer_ram_enable_s0, reader_ram_enable_s0}
  ));

  write_address_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) writer_ram_enable_s0 |-> !$isunknown(
      writer_ram_address_s0
  ));

  read_address_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_ram_enable_s0 |-> !$isunknown(
      reader_ram_address_s0
  ));

  write_address_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    writer_ram_enable_s0 |-> (int'(writer_ram_address_s0) < DEPTH));

  read_address_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    reader_ram_enable_s0 |-> (int'(reader_ram_address_s0) < DEPTH));

  // Read data
  read_data_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) !reader_ram_enable_s0 |=> $stable(
      ram_reader_data_s1
  ));

endmodule
