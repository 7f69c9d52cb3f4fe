// =============================================================================
// ccd_tcont_bank_sva.sv
// Checker for the set-aside stack of one port
// =============================================================================

module ccd_tcont_bank_sva
  import ccd_pkg::*;
  import ccd_tcont_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         pipe_bank_aside_push,
    input logic         pipe_bank_aside_pop_s0,
    input aside_count_t aside_count
);

  // The drain runs with no operation of the port in flight
  push_pop_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pipe_bank_aside_push && pipe_bank_aside_pop_s0));

  no_pop_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bank_aside_pop_s0 |-> aside_count != '0);

  // The count falls a cycle after a pop, so the next pop must not follow at once
  pops_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bank_aside_pop_s0 |=> !pipe_bank_aside_pop_s0);

  push_after_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bank_aside_pop_s0 |=> !pipe_bank_aside_push);

  // A T-CONT is set aside at most once in a phase
  no_push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_bank_aside_push |-> aside_count < aside_count_t'(TCONTS));

endmodule

bind ccd_tcont_bank ccd_tcont_bank_sva u_ccd_tcont_bank_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pipe_bank_aside_push  (pipe_bank_aside_push),
    .pipe_bank_aside_pop_s0(pipe_bank_aside_pop_s0),
    .aside_count           (aside_count)
);
