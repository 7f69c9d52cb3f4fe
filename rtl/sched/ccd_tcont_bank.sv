// ============================================================================
// ccd_tcont_bank.sv  Tag table and set-aside list of one port
// ============================================================================

module ccd_tcont_bank
  import ccd_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pipe_bank_init_busy,
    input  logic         [TCONT_W-1:0] pipe_bank_init_index,
    input  logic                       pipe_bank_read_s1,
    input  logic         [TCONT_W-1:0] pipe_bank_read_tcont_s1,
    input  logic                       pipe_bank_take_read_s3,
    input  logic         [TCONT_W-1:0] pipe_bank_take_tcont_s3,
    input  logic                       pipe_bank_write_s7,
    input  logic         [TCONT_W-1:0] pipe_bank_write_tcont_s7,
    input  tag_entry_t                 pipe_bank_write_entry_s7,
    input  logic                       pipe_bank_aside_push,
    input  logic                       pipe_bank_aside_pop_s0,
    input  logic         [TCONT_W-1:0] pipe_bank_aside_tcont,
    output tag_entry_t                 bank_pipe_entry_s2,
    output logic         [TCONT_W-1:0] bank_pipe_aside_tcont_s1,
    output aside_count_t               bank_pipe_aside_count
);

  // ==========================================================================
  // Tag table
  // ==========================================================================

  logic                     tag_enable;
  logic                     tag_write;
  logic       [TCONT_W-1:0] tag_address;
  tag_entry_t               tag_write_data;

  // The reset sweep clears the table, and a stage-7 write wins over a read.
  // The stage-3 read of a take's T-CONT falls between the stage-1 read and
  // the stage-7 write of the same operation, and the port has no other
  // operation in flight, so it meets neither.
  always_comb begin
    tag_enable     = 1'b0;
    tag_write      = 1'b0;
    tag_address    = pipe_bank_read_tcont_s1;
    tag_write_data = pipe_bank_write_entry_s7;
    if (pipe_bank_init_busy) begin
      tag_enable     = 1'b1;
      tag_write      = 1'b1;
      tag_address    = pipe_bank_init_index;
      tag_write_data = '0;
    end else if (pipe_bank_write_s7) begin
      tag_enable  = 1'b1;
      tag_write   = 1'b1;
      tag_address = pipe_bank_write_tcont_s7;
    end else if (pipe_bank_read_s1) begin
      tag_enable = 1'b1;
    end else if (pipe_bank_take_read_s3) begin
      tag_enable  = 1'b1;
      tag_address = pipe_bank_take_tcont_s3;
    end
  end

  ccd_ram_sp #(
      .DEPTH(TCONTS),
      .WIDTH($bits(tag_entry_t))
  ) u_tag_ram (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_ram_enable_s0    (tag_enable),
      .client_ram_write_s0     (tag_write),
      .client_ram_address_s0   (tag_address),
      .client_ram_write_data_s0(tag_write_data),
      .ram_client_read_data_s1 (bank_pipe_entry_s2)
  );

  // ==========================================================================
  // Set-aside list
  // ==========================================================================

  logic                       aside_enable;
  logic         [TCONT_W-1:0] aside_address;
  logic         [TCONT_W-1:0] aside_tail;
  logic         [TCONT_W-1:0] aside_last;
  aside_count_t               aside_count;

  // The close drains the list from its tail, the last T-CONT set aside
  // first. The address of the last entry is kept in a register of its own,
  // so no decrement lies on the memory address.
  assign aside_enable  = pipe_bank_aside_push || pipe_bank_aside_pop_s0;
  assign aside_address = pipe_bank_aside_push ? aside_tail : aside_last;

  ccd_ram_sp #(
      .DEPTH(TCONTS),
      .WIDTH(TCONT_W)
  ) u_aside_ram (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_ram_enable_s0    (aside_enable),
      .client_ram_write_s0     (pipe_bank_aside_push),
      .client_ram_address_s0   (aside_address),
      .client_ram_write_data_s0(pipe_bank_aside_tcont),
      .ram_client_read_data_s1 (bank_pipe_aside_tcont_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_tail <= '0;
      aside_last <= '1;
    end else if (aside_enable) begin
      if (pipe_bank_aside_push) begin
        aside_tail <= aside_tail + 1'b1;
        aside_last <= aside_tail;
      end else begin
        aside_tail <= aside_last;
        aside_last <= aside_last - 1'b1;
      end
    end
  end

  // The count falls a cycle after the pop, which keeps the stage-0 slot
  // decode off its carry chain. The port reads it again only at its next
  // slot, and no push comes while the list drains.
  logic aside_popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_popped <= 1'b0;
    end else begin
      aside_popped <= pipe_bank_aside_pop_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aside_count <= '0;
    end else if (pipe_bank_aside_push) begin
      aside_count <= aside_count + 1'b1;
    end else if (aside_popped) begin
      aside_count <= aside_count - 1'b1;
    end
  end

  assign bank_pipe_aside_count = aside_count;

endmodule
