// =============================================================================
// ccd_ram_sp_sva.sv
// Checker for the single-port RAM wrapper
// =============================================================================

module ccd_ram_sp_sva #(
    parameter  int DEPTH        = 64,
    parameter  int WIDTH        = 32,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    client_ram_enable_s0,
    input logic                    client_ram_write_s0,
    input logic [AddressWidth-1:0] client_ram_address_s0,
    input logic [       WIDTH-1:0] client_ram_write_data_s0,
    input logic [       WIDTH-1:0] ram_client_read_data_s1
);

  logic client_ram_read_s0;

  assign client_ram_read_s0 = client_ram_enable_s0 && !client_ram_write_s0;

  // Requests
  enable_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(client_ram_enable_s0));

  request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_ram_enable_s0 |-> !$isunknown(
      {client_ram_write_s0, client_ram_address_s0}
  ));

  address_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    client_ram_enable_s0 |-> (int'(client_ram_address_s0) < DEPTH));

  // Read data
  read_data_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) !client_ram_read_s0 |=> $stable(
      ram_client_read_data_s1
  ));

endmodule
