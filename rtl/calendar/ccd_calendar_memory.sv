// =============================================================================
// ccd_calendar_memory.sv
// Node, link and list RAM banks of every port
// =============================================================================

module ccd_calendar_memory
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        init_memory_write_s0,
    input  logic         [     TCONT_W-1:0]             init_memory_address_s0,
    input  info_access_t [INFO_CLIENTS-1:0]             pipe_info_access_s0,
    input  link_access_t [PREV_CLIENTS-1:0]             pipe_prev_access_s0,
    input  link_access_t [NEXT_CLIENTS-1:0]             pipe_next_access_s0,
    input  list_access_t [LIST_CLIENTS-1:0]             pipe_list_access_s0,
    output logic         [       PORTS-1:0][INFO_W-1:0] info_pipe_read_data_s1,
    output logic         [       PORTS-1:0][LINK_W-1:0] prev_pipe_read_data_s1,
    output logic         [       PORTS-1:0][LINK_W-1:0] next_pipe_read_data_s1,
    output logic         [       PORTS-1:0][LIST_W-1:0] list_pipe_read_data_s1
);

  // ===========================================================================
  // Client fields
  // ===========================================================================

  logic [INFO_CLIENTS-1:0]                  info_enable_s0;
  logic [INFO_CLIENTS-1:0]                  info_write_s0;
  logic [INFO_CLIENTS-1:0][     PORT_W-1:0] info_port_s0;
  logic [INFO_CLIENTS-1:0][    TCONT_W-1:0] info_address_s0;
  logic [INFO_CLIENTS-1:0][     INFO_W-1:0] info_data_s0;
  logic [PREV_CLIENTS-1:0]                  prev_enable_s0;
  logic [PREV_CLIENTS-1:0]                  prev_write_s0;
  logic [PREV_CLIENTS-1:0][     PORT_W-1:0] prev_port_s0;
  logic [PREV_CLIENTS-1:0][    TCONT_W-1:0] prev_address_s0;
  logic [PREV_CLIENTS-1:0][     LINK_W-1:0] prev_data_s0;
  logic [NEXT_CLIENTS-1:0]                  next_enable_s0;
  logic [NEXT_CLIENTS-1:0]                  next_write_s0;
  logic [NEXT_CLIENTS-1:0][     PORT_W-1:0] next_port_s0;
  logic [NEXT_CLIENTS-1:0][    TCONT_W-1:0] next_address_s0;
  logic [NEXT_CLIENTS-1:0][     LINK_W-1:0] next_data_s0;
  logic [LIST_CLIENTS-1:0]                  list_enable_s0;
  logic [LIST_CLIENTS-1:0]                  list_write_s0;
  logic [LIST_CLIENTS-1:0][     PORT_W-1:0] list_port_s0;
  logic [LIST_CLIENTS-1:0][LIST_ADDR_W-1:0] list_address_s0;
  logic [LIST_CLIENTS-1:0][     LIST_W-1:0] list_data_s0;

  always_comb begin
    for (int client = 0; client < INFO_CLIENTS; client++) begin
      info_enable_s0[client]  = pipe_info_access_s0[client].enable;
      info_write_s0[client]   = pipe_info_access_s0[client].write;
      info_port_s0[client]    = pipe_info_access_s0[client].port;
      info_address_s0[client] = pipe_info_access_s0[client].address;
      info_data_s0[client]    = pipe_info_access_s0[client].data;
    end
    for (int client = 0; client < PREV_CLIENTS; client++) begin
      prev_enable_s0[client]  = pipe_prev_access_s0[client].enable;
      prev_write_s0[client]   = pipe_prev_access_s0[client].write;
      prev_port_s0[client]    = pipe_prev_access_s0[client].port;
      prev_address_s0[client] = pipe_prev_access_s0[client].address;
      prev_data_s0[client]    = pipe_prev_access_s0[client].data;
    end
    for (int client = 0; client < NEXT_CLIENTS; client++) begin
      next_enable_s0[client]  = pipe_next_access_s0[client].enable;
      next_write_s0[client]   = pipe_next_access_s0[client].write;
      next_port_s0[client]    = pipe_next_access_s0[client].port;
      next_address_s0[client] = pipe_next_access_s0[client].address;
      next_data_s0[client]    = pipe_next_access_s0[client].data;
    end
    for (int client = 0; client < LIST_CLIENTS; client++) begin
      list_enable_s0[client]  = pipe_list_access_s0[client].enable;
      list_write_s0[client]   = pipe_list_access_s0[client].write;
      list_port_s0[client]    = pipe_list_access_s0[client].port;
      list_address_s0[client] = pipe_list_access_s0[client].address;
      list_data_s0[client]    = pipe_list_access_s0[client].data;
    end
  end

  // ===========================================================================
  // Node entries and links, swept after reset
  // ===========================================================================

  ccd_calendar_bank #(
      .DEPTH  (TCONTS),
      .WIDTH  (INFO_W),
      .CLIENTS(INFO_CLIENTS)
  ) u_info_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_bank_write_s0      (init_memory_write_s0),
      .init_bank_address_s0    (init_memory_address_s0),
      .client_bank_enable_s0   (info_enable_s0),
      .client_bank_write_s0    (info_write_s0),
      .client_bank_port_s0     (info_port_s0),
      .client_bank_address_s0  (info_address_s0),
      .client_bank_data_s0     (info_data_s0),
      .bank_client_read_data_s1(info_pipe_read_data_s1)
  );

  ccd_calendar_bank #(
      .DEPTH  (TCONTS),
      .WIDTH  (LINK_W),
      .CLIENTS(PREV_CLIENTS)
  ) u_prev_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_bank_write_s0      (init_memory_write_s0),
      .init_bank_address_s0    (init_memory_address_s0),
      .client_bank_enable_s0   (prev_enable_s0),
      .client_bank_write_s0    (prev_write_s0),
      .client_bank_port_s0     (prev_port_s0),
      .client_bank_address_s0  (prev_address_s0),
      .client_bank_data_s0     (prev_data_s0),
      .bank_client_read_data_s1(prev_pipe_read_data_s1)
  );

  ccd_calendar_bank #(
      .DEPTH  (TCONTS),
      .WIDTH  (LINK_W),
      .CLIENTS(NEXT_CLIENTS)
  ) u_next_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_bank_write_s0      (init_memory_write_s0),
      .init_bank_address_s0    (init_memory_address_s0),
      .client_bank_enable_s0   (next_enable_s0),
      .client_bank_write_s0    (next_write_s0),
      .client_bank_port_s0     (next_port_s0),
      .client_bank_address_s0  (next_address_s0),
      .client_bank_data_s0     (next_data_s0),
      .bank_client_read_data_s1(next_pipe_read_data_s1)
  );

  // ===========================================================================
  // List heads and tails
  // ===========================================================================

  // Head and tail words are read only for lists that the maps show occupied,
  // so this bank needs no sweep.
  ccd_calendar_bank #(
      .DEPTH  (LIST_DEPTH),
      .WIDTH  (LIST_W),
      .CLIENTS(LIST_CLIENTS)
  ) u_list_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_bank_write_s0      (1'b0),
      .init_bank_address_s0    ('0),
      .client_bank_enable_s0   (list_enable_s0),
      .client_bank_write_s0    (list_write_s0),
      .client_bank_port_s0     (list_port_s0),
      .client_bank_address_s0  (list_address_s0),
      .client_bank_data_s0     (list_data_s0),
      .bank_client_read_data_s1(list_pipe_read_data_s1)
  );

endmodule
