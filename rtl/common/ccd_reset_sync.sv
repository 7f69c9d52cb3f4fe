// =============================================================================
// ccd_reset_sync.sv
// Reset synchronizer, asynchronous assert and synchronous release
// =============================================================================

module ccd_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  logic first_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_rst_n <= 1'b0;
      sync_rst_n  <= 1'b0;
    end else begin
      first_rst_n <= 1'b1;
      sync_rst_n  <= first_rst_n;
    end
  end

endmodule
