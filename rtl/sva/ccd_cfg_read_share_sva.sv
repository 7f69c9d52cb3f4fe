// =============================================================================
// ccd_cfg_read_share_sva.sv
// Checker for the T-CONT read share
// =============================================================================

module ccd_cfg_read_share_sva
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sla_cfg_tcont_req_valid,
    input logic plc_cfg_tcont_req_valid,
    input logic cfg_sla_tcont_rsp_valid,
    input logic cfg_plc_tcont_rsp_valid,
    input logic cfg_share_tcont_rsp_valid,
    input logic read_due
);

  localparam int ReadLatency = 3;

  // Cycles since reset release, saturating at the longest look-back
  logic [1:0] released_cycles;

  ccd_release_count_sva #(
      .LIMIT(ReadLatency)
  ) u_release_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .released_cycles(released_cycles)
  );

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  one_requester_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sla_cfg_tcont_req_valid && plc_cfg_tcont_req_valid));

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  answer_only_when_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_share_tcont_rsp_valid |-> read_due);

  pass_answer_after_pass_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_sla_tcont_rsp_valid |->
      (released_cycles >= 2'(ReadLatency)) && $past(sla_cfg_tcont_req_valid, ReadLatency));

  placer_answer_after_placer_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_plc_tcont_rsp_valid |->
      (released_cycles >= 2'(ReadLatency)) && $past(plc_cfg_tcont_req_valid, ReadLatency));

  one_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cfg_sla_tcont_rsp_valid && cfg_plc_tcont_rsp_valid));

endmodule

bind ccd_cfg_read_share ccd_cfg_read_share_sva u_ccd_cfg_read_share_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .sla_cfg_tcont_req_valid  (sla_cfg_tcont_req_valid),
    .plc_cfg_tcont_req_valid  (plc_cfg_tcont_req_valid),
    .cfg_sla_tcont_rsp_valid  (cfg_sla_tcont_rsp_valid),
    .cfg_plc_tcont_rsp_valid  (cfg_plc_tcont_rsp_valid),
    .cfg_share_tcont_rsp_valid(cfg_share_tcont_rsp_valid),
    .read_due                 (read_valid[3])
);
