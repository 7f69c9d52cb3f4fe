// =============================================================================
// ccd_cfg_read_share.sv
// Pass and placer share the T-CONT read port
// =============================================================================

// The pass reads a port only in its pass phase and the placer only in its
// boundary phase, each in the wheel cycle of that port, so the two never ask
// in the same cycle and the merge needs no arbiter.

module ccd_cfg_read_share
  import ccd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass
    input  logic                       sla_cfg_tcont_req_valid,
    input  logic       [   PORT_W-1:0] sla_cfg_tcont_req_port,
    input  logic       [  TCONT_W-1:0] sla_cfg_tcont_req_index,
    output logic                       cfg_sla_tcont_rsp_valid,
    output tcont_cfg_t                 cfg_sla_tcont_rsp_entry,
    output logic       [PROFILE_W-1:0] cfg_sla_tcont_rsp_profile,

    // Placer
    input  logic                       plc_cfg_tcont_req_valid,
    input  logic       [   PORT_W-1:0] plc_cfg_tcont_req_port,
    input  logic       [  TCONT_W-1:0] plc_cfg_tcont_req_index,
    output logic                       cfg_plc_tcont_rsp_valid,
    output tcont_cfg_t                 cfg_plc_tcont_rsp_entry,
    output logic       [PROFILE_W-1:0] cfg_plc_tcont_rsp_profile,

    // Configuration bank
    output logic                       share_cfg_tcont_req_valid,
    output logic       [   PORT_W-1:0] share_cfg_tcont_req_port,
    output logic       [  TCONT_W-1:0] share_cfg_tcont_req_index,
    input  logic                       cfg_share_tcont_rsp_valid,
    input  tcont_cfg_t                 cfg_share_tcont_rsp_entry,
    input  logic       [PROFILE_W-1:0] cfg_share_tcont_rsp_profile
);

  localparam int ReadLatency = 3;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  assign share_cfg_tcont_req_valid = sla_cfg_tcont_req_valid || plc_cfg_tcont_req_valid;
  assign share_cfg_tcont_req_port  = plc_cfg_tcont_req_valid ? plc_cfg_tcont_req_port
                                                             : sla_cfg_tcont_req_port;
  assign share_cfg_tcont_req_index = plc_cfg_tcont_req_valid ? plc_cfg_tcont_req_index
                                                             : sla_cfg_tcont_req_index;

  // ---------------------------------------------------------------------------
  // Requester of each read in flight
  // ---------------------------------------------------------------------------

  logic [ReadLatency:1] read_valid;
  logic [ReadLatency:1] read_placer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[ReadLatency-1:1], share_cfg_tcont_req_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_placer <= '0;
    end else begin
      if (share_cfg_tcont_req_valid) begin
        read_placer[1] <= plc_cfg_tcont_req_valid;
      end
      for (int stage = 1; stage < ReadLatency; stage++) begin
        if (read_valid[stage]) begin
          read_placer[stage+1] <= read_placer[stage];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  assign cfg_sla_tcont_rsp_valid   = cfg_share_tcont_rsp_valid && !read_placer[ReadLatency];
  assign cfg_sla_tcont_rsp_entry   = cfg_share_tcont_rsp_entry;
  assign cfg_sla_tcont_rsp_profile = cfg_share_tcont_rsp_profile;

  assign cfg_plc_tcont_rsp_valid   = cfg_share_tcont_rsp_valid && read_placer[ReadLatency];
  assign cfg_plc_tcont_rsp_entry   = cfg_share_tcont_rsp_entry;
  assign cfg_plc_tcont_rsp_profile = cfg_share_tcont_rsp_profile;

endmodule
