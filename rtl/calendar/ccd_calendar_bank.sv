// =============================================================================
// ccd_calendar_bank.sv
// One RAM per port with fixed-slot client selection
// =============================================================================

module ccd_calendar_bank
  import ccd_pkg::*;
#(
    parameter  int DEPTH        = 1024,
    parameter  int WIDTH        = 32,
    parameter  int CLIENTS      = 2,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      init_bank_write_s0,
    input  logic [AddressWidth-1:0]                   init_bank_address_s0,
    input  logic [     CLIENTS-1:0]                   client_bank_enable_s0,
    input  logic [     CLIENTS-1:0]                   client_bank_write_s0,
    input  logic [     CLIENTS-1:0][      PORT_W-1:0] client_bank_port_s0,
    input  logic [     CLIENTS-1:0][AddressWidth-1:0] client_bank_address_s0,
    input  logic [     CLIENTS-1:0][       WIDTH-1:0] client_bank_data_s0,
    output logic [       PORTS-1:0][       WIDTH-1:0] bank_client_read_data_s1
);

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic                    ram_enable_s0;
    logic                    ram_write_s0;
    logic [AddressWidth-1:0] ram_address_s0;
    logic [       WIDTH-1:0] ram_write_data_s0;

    // The slot plan gives each bank at most one client per cycle, so the
    // selection is an AND-OR of the clients that name this port.
    always_comb begin
      ram_enable_s0     = 1'b0;
      ram_write_s0      = 1'b0;
      ram_address_s0    = '0;
      ram_write_data_s0 = '0;
      for (int client = 0; client < CLIENTS; client++) begin
        if (client_bank_enable_s0[client] && (client_bank_port_s0[client] == PORT_W'(port))) begin
          ram_enable_s0     = 1'b1;
          ram_write_s0      = ram_write_s0 | client_bank_write_s0[client];
          ram_address_s0    = ram_address_s0 | client_bank_address_s0[client];
          ram_write_data_s0 = ram_write_data_s0 | client_bank_data_s0[client];
        end
      end
      if (init_bank_write_s0) begin
        ram_enable_s0     = 1'b1;
        ram_write_s0      = 1'b1;
        ram_address_s0    = init_bank_address_s0;
        ram_write_data_s0 = '0;
      end
    end

    ccd_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (ram_enable_s0),
        .client_ram_write_s0     (ram_write_s0),
        .client_ram_address_s0   (ram_address_s0),
        .client_ram_write_data_s0(ram_write_data_s0),
        .ram_client_read_data_s1 (bank_client_read_data_s1[port])
    );
  end

endmodule
