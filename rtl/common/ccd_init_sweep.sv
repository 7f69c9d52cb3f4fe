// ============================================================================
// ccd_init_sweep.sv  Table initialization sweep counter
// ============================================================================

module ccd_init_sweep #(
    parameter  int COUNT      = 1024,
    localparam int IndexWidth = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  sweep_active,
    output logic [IndexWidth-1:0] sweep_index
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(COUNT - 1);

  // Active from reset until the last entry is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
    end else if (sweep_active && (sweep_index == LastIndex)) begin
      sweep_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index <= '0;
    end else if (sweep_active) begin
      sweep_index <= sweep_index + 1'b1;
    end
  end

endmodule
