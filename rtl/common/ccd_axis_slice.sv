// =============================================================================
// ccd_axis_slice.sv
// AXI4-Stream register slice with skid buffer
// =============================================================================

module ccd_axis_slice #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             upstream_slice_tvalid,
    input  logic [WIDTH-1:0] upstream_slice_tdata,
    output logic             slice_upstream_tready,
    output logic             slice_downstream_tvalid,
    output logic [WIDTH-1:0] slice_downstream_tdata,
    input  logic             downstream_slice_tready
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             upstream_accept;
  logic             output_free;

  assign upstream_accept = upstream_slice_tvalid && slice_upstream_tready;
  assign output_free = !slice_downstream_tvalid || downstream_slice_tready;

  // Ready register
  // The reset clears ready, so no beat is taken in reset, and the first edge
  // after release raises it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_upstream_tready <= 1'b0;
    end else if (output_free) begin
      slice_upstream_tready <= 1'b1;
    end else begin
      slice_upstream_tready <= !skid_valid && !upstream_accept;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_downstream_tvalid <= 1'b0;
    end else if (output_free) begin
      slice_downstream_tvalid <= skid_valid || upstream_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (output_free && (skid_valid || upstream_accept)) begin
      slice_downstream_tdata <= skid_valid ? skid_data : upstream_slice_tdata;
    end
  end

  // Skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (output_free) begin
      skid_valid <= 1'b0;
    end else if (upstream_accept) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!output_free && upstream_accept) begin
      skid_data <= upstream_slice_tdata;
    end
  end

endmodule
