// =============================================================================
// ccd_late_own_sva.sv
// Boundary work owned by the build's late start
// =============================================================================

module ccd_late_own_sva (
    input  logic clk,
    input  logic rst_n,
    input  logic boundary_late_start,
    input  logic build_abort,
    input  logic work_begins,
    output logic work_own
);

  logic late_seen;

  // Work is the build's own when it began after the build's late start with
  // no abort since. A late start in the abort cycle belongs to the new build.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_seen <= 1'b0;
      work_own  <= 1'b0;
    end else begin
      if (boundary_late_start) begin
        late_seen <= 1'b1;
      end else if (build_abort) begin
        late_seen <= 1'b0;
      end
      if (build_abort) begin
        work_own <= 1'b0;
      end else if (work_begins) begin
        work_own <= late_seen;
      end
    end
  end

endmodule
