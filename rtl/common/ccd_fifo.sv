// =============================================================================
// ccd_fifo.sv
// Synchronous FIFO with flop storage
// =============================================================================

module ccd_fifo #(
    parameter  int WIDTH        = 32,
    parameter  int DEPTH        = 4,
    localparam int CountWidth   = $clog2(DEPTH + 1),
    localparam int PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  upstream_fifo_valid,
    input  logic [     WIDTH-1:0] upstream_fifo_data,
    output logic                  fifo_upstream_ready,
    output logic                  fifo_downstream_valid,
    output logic [     WIDTH-1:0] fifo_downstream_data,
    input  logic                  downstream_fifo_ready,
    output logic [CountWidth-1:0] fifo_count
);

  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [       WIDTH-1:0] memory        [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    push;
  logic                    pop;

  assign fifo_upstream_ready = (fifo_count != FullCount);
  assign fifo_downstream_valid = (fifo_count != '0);
  assign fifo_downstream_data = memory[read_pointer];

  assign push = upstream_fifo_valid && fifo_upstream_ready;
  assign pop = fifo_downstream_valid && downstream_fifo_ready;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      memory[write_pointer] <= upstream_fifo_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else if (push) begin
      write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= '0;
    end else if (pop) begin
      read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else if (push != pop) begin
      fifo_count <= push ? fifo_count + 1'b1 : fifo_count - 1'b1;
    end
  end

endmodule
