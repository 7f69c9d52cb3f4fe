// =============================================================================
// ccd_packer_formal.sv
// Proof harness of the packer record order
// =============================================================================

module ccd_packer_formal
  import ccd_pkg::*;
#(
    parameter  int REACH            = 0,
    parameter  int PACKING_PORTS    = 8'b0000_0011,
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic       [  PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input phase_e     [  PORTS-1:0]              seq_all_phase,
    input logic       [  PORTS-1:0]              seq_all_phase_start,
    input logic       [  PORTS-1:0]              seq_all_abort,
    input logic                                  sla_pck_alloc_valid,
    input alloc_req_t                            sla_pck_alloc,
    input logic                                  tns_pck_alloc_valid,
    input alloc_req_t                            tns_pck_alloc,
    input logic                                  tns_pck_query_valid,
    input logic       [ PORT_W-1:0]              tns_pck_query_port,
    input logic       [TCONT_W-1:0]              tns_pck_query_tcont,
    input logic       [  ONU_W-1:0]              tns_pck_query_onu,
    input logic                                  pck_map_rec_ready
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Profiles change only between builds, so they are held constant here. A
  // register that only holds itself takes a free value at the start.
  profile_cfg_t [PORTS-1:0][PROFILES-1:0] cfg_all_profile;

  always_ff @(posedge clk) begin
    cfg_all_profile <= cfg_all_profile;
  end

  // ===========================================================================
  // Regions of the placer
  // ===========================================================================

  // The regions of each port are free but held for the whole run. They are in
  // ascending order without overlap and end inside the frame. An allocation
  // region starts with its profile's overhead, and a quiet window has none.
  region_t [PORTS-1:0][     RegionSlots-1:0] plc_all_region;
  logic    [PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count;

  always_ff @(posedge clk) begin
    plc_all_region       <= plc_all_region;
    plc_all_region_count <= plc_all_region_count;
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      assume (int'(plc_all_region_count[port]) <= RegionSlots);
      for (int slot = 0; slot < RegionSlots; slot++) begin
        if (slot < int'(plc_all_region_count[port])) begin
          assume (plc_all_region[port][slot].kind == GRANT_ALLOC ||
                  plc_all_region[port][slot].kind == GRANT_QUIET);
          assume (int'(plc_all_region[port][slot].region_end) <= FRAME_WORDS);
          assume (int'(plc_all_region[port][slot].payload_start) +
                  int'(plc_all_region[port][slot].words) ==
                  int'(plc_all_region[port][slot].region_end));
          if (plc_all_region[port][slot].kind == GRANT_ALLOC) begin
            assume (int'(plc_all_region[port][slot].region_start) +
                    int'(cfg_all_profile[port][plc_all_region[port][slot].profile].overhead) ==
                    int'(plc_all_region[port][slot].payload_start));
          end else begin
            assume (plc_all_region[port][slot].region_start ==
                    plc_all_region[port][slot].payload_start);
          end
          if (slot > 0) begin
            assume (plc_all_region[port][slot-1].region_end <=
                    plc_all_region[port][slot].region_start);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic     [PORT_W-1:0]            seq_wheel_port;
  logic     [ PORTS-1:0]            pck_seq_done;
  logic                             pck_seq_init_done;
  logic                             pck_tns_query_tcont_has;
  logic                             pck_tns_query_onu_has;
  logic     [ PORTS-1:0][TCONT_W:0] pck_plc_alloc_count;
  logic     [ PORTS-1:0][CAP_W-1:0] pck_plc_alloc_words;
  logic     [ PORTS-1:0][CAP_W-1:0] pck_plc_overhead_words;
  logic                             pck_map_rec_valid;
  map_rec_t                         pck_map_rec;

  ccd_packer u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .seq_all_build          (seq_all_build),
      .seq_all_phase          (seq_all_phase),
      .seq_all_phase_start    (seq_all_phase_start),
      .seq_all_abort          (seq_all_abort),
      .pck_seq_done           (pck_seq_done),
      .pck_seq_init_done      (pck_seq_init_done),
      .cfg_all_profile        (cfg_all_profile),
      .sla_pck_alloc_valid    (sla_pck_alloc_valid),
      .sla_pck_alloc          (sla_pck_alloc),
      .tns_pck_alloc_valid    (tns_pck_alloc_valid),
      .tns_pck_alloc          (tns_pck_alloc),
      .tns_pck_query_valid    (tns_pck_query_valid),
      .tns_pck_query_port     (tns_pck_query_port),
      .tns_pck_query_tcont    (tns_pck_query_tcont),
      .tns_pck_query_onu      (tns_pck_query_onu),
      .pck_tns_query_tcont_has(pck_tns_query_tcont_has),
      .pck_tns_query_onu_has  (pck_tns_query_onu_has),
      .pck_plc_alloc_count    (pck_plc_alloc_count),
      .pck_plc_alloc_words    (pck_plc_alloc_words),
      .pck_plc_overhead_words (pck_plc_overhead_words),
      .plc_all_region         (plc_all_region),
      .plc_all_region_count   (plc_all_region_count),
      .pck_map_rec_valid      (pck_map_rec_valid),
      .pck_map_rec            (pck_map_rec),
      .pck_map_rec_ready      (pck_map_rec_ready)
  );

  // ===========================================================================
  // Reset and port wheel
  // ===========================================================================

  logic started;

  ccd_formal_wheel u_wheel (
      .clk           (clk),
      .rst_n         (rst_n),
      .started       (started),
      .seq_wheel_port(seq_wheel_port)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // Packing of a port starts again only after its map was sent or aborted,
  // and the phase stays at packing until the map is sent or an abort cuts it.
  // Only the ports of the mask pack, so that the check reaches a useful depth.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      if (seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_PACKING)) begin
        assume (u_dut.pack_mode[port] == '0);
        assume (PACKING_PORTS[port]);
      end
      if ((u_dut.pack_mode[port] != '0) && !seq_all_abort[port]) begin
        assume (seq_all_phase[port] == PHASE_PACKING);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // A reach run sets REACH to one of the cases below. Its assertion must fail
  // within the depth, which shows the case reachable.
  logic             transfer;
  grant_rec_t       record;
  logic       [2:0] reach_case;

  assign transfer = pck_map_rec_valid && pck_map_rec_ready;
  assign record = pck_map_rec.rec;

  assign reach_case[0] = transfer && (record.kind == GRANT_ALLOC) && record.first &&
      (u_dut.u_ccd_map_order_sva.previous_end != '0);
  assign reach_case[1] = transfer && (record.kind == GRANT_QUIET) &&
      (u_dut.u_ccd_map_order_sva.previous_end != '0);
  assign reach_case[2] = transfer && pck_map_rec.last && (record.kind != GRANT_EMPTY);

  always_comb begin
    if (rst_n && started && (REACH != 0)) begin
      assert (!reach_case[(REACH==0)?0 : REACH-1]);
    end
  end

endmodule
