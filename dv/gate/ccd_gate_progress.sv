// ============================================================================
// ccd_gate_progress.sv  Progress lines of a long netlist run
// ============================================================================

`timescale 1ns / 1ps

module ccd_gate_progress;

  localparam int Interval = 16384;

  longint cycles;

  initial cycles = 0;

  // The wall clock goes beside the cycle count, so the rate of a run can be
  // read from its log while it runs
  always @(posedge ccd_tb_top.clk) begin
    cycles++;
    if (cycles % Interval == 0) begin
      $display("progress: cycle %0d, frame %0d", cycles, ccd_tb_top.tb_frame_count[0]);
      void'($system("date +'progress: wall %s'"));
    end
  end

endmodule
