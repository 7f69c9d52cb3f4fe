// =============================================================================
// ccd_build_bound_sva.sv
// Build deadline of every port
// =============================================================================

module ccd_build_bound_sva
  import ccd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic   [ PORTS-1:0] frame_sync,
    input logic                seq_all_init_done,
    input phase_e [ PORTS-1:0] seq_all_phase,
    input logic                m_axis_grant_tvalid,
    input logic                m_axis_grant_tready,
    input logic   [PORT_W-1:0] m_axis_grant_tid,
    input logic                m_axis_grant_tlast
);

  localparam int unsigned AgeWidth = $clog2(DEADLINE + 1);
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(DEADLINE);

  logic stall;

  assign stall = m_axis_grant_tvalid && !m_axis_grant_tready;

  // ===========================================================================
  // Age of each build
  // ===========================================================================

  // A build is open from its sync until its phases are done, and its map is
  // then still open until the TLAST record of the port is transferred, if
  // that has not happened yet. The deadline holds only for builds during
  // which the grant stream was never stalled, so a stall waives the build in
  // which it happens.
  logic [PORTS-1:0]               build_open;
  logic [PORTS-1:0]               send_open;
  logic [PORTS-1:0]               sent_early;
  logic [PORTS-1:0]               stalled;
  logic [PORTS-1:0][AgeWidth-1:0] age;
  logic [PORTS-1:0][        15:0] frame_count;
  logic [PORTS-1:0][        15:0] map_frame;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic start;
    logic sent;

    assign start = frame_sync[port] && seq_all_init_done;
    assign sent  = m_axis_grant_tvalid && m_axis_grant_tready && m_axis_grant_tlast &&
        (m_axis_grant_tid == PORT_W'(port));

    // Frame count of the port and the frame of the open map, for the failure
    // message only. The sync that sets the count to k builds the map of k+1.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_count[port] <= '0;
      end else if (frame_sync[port]) begin
        frame_count[port] <= frame_count[port] + 16'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_frame[port] <= '0;
      end else if (start) begin
        map_frame[port] <= frame_count[port] + 16'd2;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_open[port] <= 1'b0;
        send_open[port]  <= 1'b0;
        sent_early[port] <= 1'b0;
        stalled[port]    <= 1'b0;
        age[port]        <= '0;
      end else if (start) begin
        build_open[port] <= 1'b1;
        send_open[port]  <= 1'b0;
        sent_early[port] <= 1'b0;
        stalled[port]    <= stall;
        age[port]        <= '0;
      end else begin
        if (build_open[port] && (seq_all_phase[port] == PHASE_IDLE)) begin
          build_open[port] <= 1'b0;
          send_open[port]  <= !(sent || sent_early[port]);
        end else if (sent) begin
          send_open[port]  <= 1'b0;
          sent_early[port] <= build_open[port];
        end
        if (stall) begin
          stalled[port] <= 1'b1;
        end
        if ((build_open[port] || send_open[port]) && (age[port] != AgeLimit)) begin
          age[port] <= age[port] + 1'b1;
        end
      end
    end

    // ===========================================================================
    // Deadline
    // ===========================================================================

    // The age is the number of cycles since the sync less one, so a TLAST
    // transfer DEADLINE cycles after the sync still passes
`ifndef FORMAL
    build_within_deadline_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (build_open[port] || send_open[port]) && !stalled[port] |-> age[port] < AgeLimit)
    else
      $error(
          "build_within_deadline_a: map of port %0d frame %0d not sent %0d cycles after its sync",
          port,
          map_frame[port],
          DEADLINE
      );
`else
    build_within_deadline_f :
    assert property (@(posedge clk)
      !rst_n || !(build_open[port] || send_open[port]) || stalled[port] || age[port] < AgeLimit);
`endif
  end

endmodule

bind ccd_top ccd_build_bound_sva u_ccd_build_bound_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .frame_sync         (frame_sync),
    .seq_all_init_done  (seq_all_init_done),
    .seq_all_phase      (seq_all_phase),
    .m_axis_grant_tvalid(m_axis_grant_tvalid),
    .m_axis_grant_tready(m_axis_grant_tready),
    .m_axis_grant_tid   (m_axis_grant_tid),
    .m_axis_grant_tlast (m_axis_grant_tlast)
);
