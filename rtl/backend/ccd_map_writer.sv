// =============================================================================
// ccd_map_writer.sv
// Grant stream, history feed and build timing
// =============================================================================

module ccd_map_writer
  import ccd_pkg::*;
#(
    parameter int FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Sequencing
    input  logic   [PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input  phase_e [PORTS-1:0]              seq_all_phase,
    input  logic   [PORTS-1:0]              seq_all_phase_start,
    input  logic   [PORTS-1:0]              seq_all_abort,
    output logic                            map_seq_init_done,

    // Packer
    input  logic     pck_map_rec_valid,
    input  map_rec_t pck_map_rec,
    output logic     pck_map_rec_ready,

    // Grant stream
    output logic               m_axis_grant_tvalid,
    input  logic               m_axis_grant_tready,
    output logic [       63:0] m_axis_grant_tdata,
    output logic [ PORT_W-1:0] m_axis_grant_tid,
    output logic [FRAME_W-1:0] m_axis_grant_tuser,
    output logic               m_axis_grant_tlast,

    // Grant history
    output logic         map_ing_hist_valid,
    output hist_update_t map_ing_hist,

    // Statistics
    output logic                map_sts_grant_valid,
    output logic [  PORT_W-1:0] map_sts_grant_port,
    output logic [TENANT_W-1:0] map_sts_grant_tenant,
    output logic [  WORD_W-1:0] map_sts_grant_words,

    // Registers
    output logic              map_reg_build_valid,
    output logic [PORT_W-1:0] map_reg_build_port,
    output logic [STAT_W-1:0] map_reg_build_cycles
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [STAT_W-1:0] cycle_t;

  typedef struct packed {
    grant_rec_t         rec;
    logic [FRAME_W-1:0] frame;
    logic               last;
    cycle_t             build_start;
  } entry_t;

  localparam int EntryWidth = $bits(entry_t);
  localparam int CountWidth = $clog2(FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Build start times
  // ---------------------------------------------------------------------------

  // The boundary phase starts the cycle after the sync, so a transfer in cycle
  // t reports t - start + 1.
  cycle_t                           cycle_count;
  cycle_t [ PORTS-1:0]              build_start;
  logic   [ PORTS-1:0]              abort_pending;
  logic   [ PORTS-1:0][FRAME_W-1:0] abort_frame;
  logic                             abort_insert;
  logic   [PORT_W-1:0]              abort_port;


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic build_begins;
    logic abort_queued;

    assign build_begins = seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_start[port] <= '0;
      end else if (build_begins) begin
        build_start[port] <= cycle_count;
      end
    end

    // The aborted map is the one of frame k, where k is the new build
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_frame[port] <= '0;
      end else if (seq_all_abort[port]) begin
        abort_frame[port] <= seq_all_build[port];
      end
    end

    assign abort_queued = abort_insert && (abort_port == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_pending[port] <= 1'b0;
      end else if (seq_all_abort[port]) begin
        abort_pending[port] <= 1'b1;
      end else if (abort_queued) begin
        abort_pending[port] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  logic                        fifo_ready;
  logic                        fifo_push;
  entry_t                      fifo_in;
  logic                        fifo_valid;
  entry_t                      fifo_out;
  logic                        fifo_pop;
  logic       [CountWidth-1:0] unused_fifo_count;
  logic                        record_accept;
  grant_rec_t                  abort_record;

  // Lowest pending port first
  always_comb begin
    abort_port = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (abort_pending[port]) begin
        abort_port = PORT_W'(port);
      end
    end
  end

  // Records of the packer wait while an abort is pending, so the abort record
  // is queued behind every record taken before the overrun.
  assign abort_insert = (|abort_pending) && fifo_ready;
  assign pck_map_rec_ready = fifo_ready && !(|abort_pending) && !(|seq_all_abort);
  assign record_accept = pck_map_rec_valid && pck_map_rec_ready;

  always_comb begin
    abort_record = '0;
    abort_record.kind = GRANT_ABORT;
    abort_record.port = abort_port;
  end

  always_comb begin
    if (abort_insert) begin
      fifo_in = '{
          rec: abort_record,
          frame: abort_frame[abort_port],
          last: 1'b1,
          build_start: build_start[abort_port]
      };
    end else begin
      fifo_in = '{
          rec: pck_map_rec.rec,
          frame: pck_map_rec.frame,
          last: pck_map_rec.last,
          build_start: build_start[pck_map_rec.rec.port]
      };
    end
  end

  assign fifo_push = abort_insert || record_accept;
  assign fifo_pop  = fifo_valid && m_axis_grant_tready;

  ccd_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (fifo_push),
      .upstream_fifo_data   (fifo_in),
      .fifo_upstream_ready  (fifo_ready),
      .fifo_downstream_valid(fifo_valid),
      .fifo_downstream_data (fifo_out),
      .downstream_fifo_ready(fifo_pop),
      .fifo_count           (unused_fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Grant stream
  // ---------------------------------------------------------------------------

  assign m_axis_grant_tvalid = fifo_valid;
  assign m_axis_grant_tdata  = fifo_out.rec;
  assign m_axis_grant_tid    = fifo_out.rec.port;
  assign m_axis_grant_tuser  = fifo_out.frame;
  assign m_axis_grant_tlast  = fifo_out.last;

  // Build time of each finished map; an aborted map is not finished
  logic map_finished;

  assign map_finished = fifo_pop && fifo_out.last && (fifo_out.rec.kind != GRANT_ABORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_reg_build_valid <= 1'b0;
    end else begin
      map_reg_build_valid <= map_finished;
    end
  end

  always_ff @(posedge clk) begin
    if (map_finished) begin
      map_reg_build_port   <= fifo_out.rec.port;
      map_reg_build_cycles <= cycle_count - fifo_out.build_start + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // History and statistics feeds
  // ---------------------------------------------------------------------------

  logic grant_accept;

  assign grant_accept = record_accept && (pck_map_rec.rec.kind == GRANT_ALLOC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_ing_hist_valid  <= 1'b0;
      map_sts_grant_valid <= 1'b0;
    end else begin
      map_ing_hist_valid  <= grant_accept;
      map_sts_grant_valid <= grant_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_accept) begin
      map_ing_hist <= '{
          port: pck_map_rec.rec.port,
          frame: pck_map_rec.frame,
          tcont: pck_map_rec.rec.tcont,
          words: pck_map_rec.rec.size
      };
      map_sts_grant_port <= pck_map_rec.rec.port;
      map_sts_grant_tenant <= pck_map_rec.tenant;
      map_sts_grant_words <= pck_map_rec.rec.size;
    end
  end

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_seq_init_done <= 1'b0;
    end else begin
      map_seq_init_done <= 1'b1;
    end
  end

endmodule
