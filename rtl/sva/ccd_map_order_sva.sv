// =============================================================================
// ccd_map_order_sva.sv
// Record order and burst overhead of each map
// =============================================================================

module ccd_map_order_sva
  import ccd_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic         [PORTS-1:0]               seq_all_abort,
    input profile_cfg_t [PORTS-1:0][PROFILES-1:0] cfg_all_profile,
    input logic                                   pck_map_rec_valid,
    input map_rec_t                               pck_map_rec,
    input logic                                   pck_map_rec_ready
);

  localparam int unsigned EndWidth = WORD_W + 1;

  logic                                    transfer;
  grant_rec_t                              record;
  logic       [EndWidth-1:0]               record_start;
  logic       [EndWidth-1:0]               record_overhead;
  logic       [   PORTS-1:0][EndWidth-1:0] map_end;
  logic       [EndWidth-1:0]               previous_end;

  assign transfer        = pck_map_rec_valid && pck_map_rec_ready;
  assign record          = pck_map_rec.rec;
  assign record_start    = EndWidth'(record.start);
  assign record_overhead = EndWidth'(cfg_all_profile[record.port][record.profile].overhead);
  assign previous_end    = map_end[record.port];

  // ===========================================================================
  // End of the last record of each open map
  // ===========================================================================

  // An abort closes the map, and so does its last record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_end <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (seq_all_abort[port]) begin
          map_end[port] <= '0;
        end else if (transfer && (record.port == PORT_W'(port))) begin
          map_end[port] <= pck_map_rec.last ? '0 : record_start + EndWidth'(record.size);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifndef FORMAL
  // Records of one map follow in start order without overlap
  map_records_ascending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && (record.kind != GRANT_EMPTY) |-> record_start >= previous_end);

  // The first piece of a burst leaves room for its profile's overhead
  map_burst_overhead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && (record.kind == GRANT_ALLOC) && record.first |->
      record_start >= previous_end + record_overhead);
`else
  map_records_ascending_f :
  assert property (@(posedge clk)
    !rst_n || !transfer || (record.kind == GRANT_EMPTY) || (record_start >= previous_end));

  map_burst_overhead_f :
  assert property (@(posedge clk)
    !rst_n || !transfer || (record.kind != GRANT_ALLOC) || !record.first ||
    (record_start >= previous_end + record_overhead));
`endif

endmodule

bind ccd_packer ccd_map_order_sva u_ccd_map_order_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_all_abort    (seq_all_abort),
    .cfg_all_profile  (cfg_all_profile),
    .pck_map_rec_valid(pck_map_rec_valid),
    .pck_map_rec      (pck_map_rec),
    .pck_map_rec_ready(pck_map_rec_ready)
);
