// =============================================================================
// ccd_report_ingest.sv
// Report records, grant history and demand per T-CONT
// =============================================================================

// Slot plan of ingest bank p, in cycles after the issue cycle of port p:
//
//   offset 0  lane B read   (history update or report record)
//   offset 2  lane B write
//   offset 4  lane A read   (pass demand, else history update or record)
//   offset 7  lane A write
//
// Each lane finishes its read-modify-write before the next read of the bank,
// so no bypass is needed between operations on one T-CONT.
module ccd_report_ingest
  import ccd_pkg::*;
  import ccd_pass_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Report stream
    input  logic                                             s_axis_report_tvalid,
    output logic                                             s_axis_report_tready,
    input  logic                  [       63:0]              s_axis_report_tdata,
    input  logic                  [ PORT_W-1:0]              s_axis_report_tid,
    // Sequencer
    input  logic                  [ PORT_W-1:0]              seq_wheel_port,
    input  logic                                             seq_all_init_done,
    input  logic                  [  PORTS-1:0][FRAME_W-1:0] seq_all_frame,
    input  ccd_pkg::phase_e       [  PORTS-1:0]              seq_all_phase,
    input  logic                  [  PORTS-1:0]              seq_all_phase_start,
    input  logic                  [  PORTS-1:0]              seq_all_abort,
    output logic                                             ing_seq_init_done,
    output logic                  [  PORTS-1:0]              ing_seq_done,
    // Grant history
    input  logic                                             map_ing_hist_valid,
    input  ccd_pkg::hist_update_t                            map_ing_hist,
    // Demand service
    input  logic                                             sla_ing_dem_req_valid,
    input  logic                  [ PORT_W-1:0]              sla_ing_dem_req_port,
    input  logic                  [TCONT_W-1:0]              sla_ing_dem_req_tcont,
    input  logic                                             sla_ing_dem_req_reporting,
    input  logic                                             sla_ing_dem_req_clear,
    input  logic                  [FRAME_W-1:0]              sla_ing_dem_req_build,
    output logic                                             ing_sla_dem_rsp_valid,
    output logic                  [  OCC_W-1:0]              ing_sla_dem_rsp_demand,
    output logic                  [ WORD_W-1:0]              ing_sla_dem_rsp_granted,
    output logic                  [  AGE_W-1:0]              ing_sla_dem_rsp_age,
    // Events
    output logic                                             ing_evt_dropped,
    output logic                  [ PORT_W-1:0]              ing_evt_dropped_port,
    output logic                                             ing_evt_stale,
    output logic                  [ PORT_W-1:0]              ing_evt_stale_port
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned ReportDepth = 4;
  localparam int unsigned ReportCountWidth = $clog2(ReportDepth + 1);
  localparam int unsigned HistDepth = 2;
  localparam int unsigned HistCountWidth = $clog2(HistDepth + 1);
  localparam int unsigned FenceWidth = 8;
  localparam int unsigned RecordWidth = $bits(ingest_record_t);
  localparam int unsigned HistWidth = $bits(ingest_hist_t);
  localparam logic [PORT_W-1:0] LaneAOffset = PORT_W'(4);

  // ===========================================================================
  // Input stage
  // ===========================================================================

  report_rec_t                           input_record_s1;
  logic                                  input_valid_s1;
  logic           [          PORT_W-1:0] input_port_s1;
  logic           [         FRAME_W-1:0] input_stamp_s1;
  logic                                  input_transfer_s0;
  logic                                  input_future_s1;
  logic                                  input_drop_s1;
  logic                                  input_push_s1;
  ingest_record_t                        input_fifo_record_s1;
  logic           [ReportCountWidth-1:0] report_count;
  logic                                  report_fifo_ready;
  logic                                  report_fifo_valid;
  ingest_record_t                        report_fifo_head;
  logic                                  report_fifo_pop;

  // Room is kept for the record in the input register
  assign s_axis_report_tready = seq_all_init_done && ing_seq_init_done &&
      ((ReportCountWidth + 1)'(report_count) + (ReportCountWidth + 1)'(input_valid_s1) <
       (ReportCountWidth + 1)'(ReportDepth));
  assign input_transfer_s0 = s_axis_report_tvalid && s_axis_report_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_s1 <= 1'b0;
    end else begin
      input_valid_s1 <= input_transfer_s0;
    end
  end

  // The stamp is the frame count of the transfer cycle
  always_ff @(posedge clk) begin
    if (input_transfer_s0) begin
      input_record_s1 <= report_rec_t'(s_axis_report_tdata);
      input_port_s1   <= s_axis_report_tid;
      input_stamp_s1  <= seq_all_frame[s_axis_report_tid];
    end
  end

  // Record checks
  assign input_future_s1 = frame_before(input_stamp_s1, input_record_s1.frame);
  assign input_drop_s1 = !(input_record_s1.kind inside {KIND_OCCUPANCY, KIND_RECEIVED}) ||
      (input_record_s1.tcont >= TCONT_IN_W'(TCONTS)) || input_future_s1;
  assign input_push_s1 = input_valid_s1 && !input_drop_s1;

  always_comb begin
    input_fifo_record_s1.port     = input_port_s1;
    input_fifo_record_s1.tcont    = input_record_s1.tcont[TCONT_W-1:0];
    input_fifo_record_s1.received = (input_record_s1.kind == KIND_RECEIVED);
    input_fifo_record_s1.frame    = input_record_s1.frame;
    input_fifo_record_s1.stamp    = input_stamp_s1;
    input_fifo_record_s1.value    = input_record_s1.value;
    // Received-word counts saturate to 16 bits
    if (input_fifo_record_s1.received && (input_record_s1.value[OCC_W-1:WORD_W] != '0)) begin
      input_fifo_record_s1.value = OCC_W'(WORD_MAX);
    end
  end

  ccd_fifo #(
      .WIDTH(RecordWidth),
      .DEPTH(ReportDepth)
  ) u_report_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upstream_fifo_valid  (input_push_s1),
      .upstream_fifo_data   (input_fifo_record_s1),
      .fifo_upstream_ready  (report_fifo_ready),
      .fifo_downstream_valid(report_fifo_valid),
      .fifo_downstream_data (report_fifo_head),
      .downstream_fifo_ready(report_fifo_pop),
      .fifo_count           (report_count)
  );

  // Drop event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_evt_dropped      <= 1'b0;
      ing_evt_dropped_port <= '0;
    end else begin
      ing_evt_dropped      <= input_valid_s1 && input_drop_s1;
      ing_evt_dropped_port <= input_port_s1;
    end
  end

  // ===========================================================================
  // History queues
  // ===========================================================================

  logic         [PORTS-1:0]                     hist_fifo_valid;
  logic         [PORTS-1:0]                     hist_fifo_ready;
  logic         [PORTS-1:0]                     hist_fifo_pop;
  ingest_hist_t [PORTS-1:0]                     hist_fifo_head;
  logic         [PORTS-1:0][HistCountWidth-1:0] hist_count;
  ingest_hist_t                                 hist_in;

  assign hist_in.slot  = map_ing_hist.frame[HIST_IDX_W-1:0];
  assign hist_in.tcont = map_ing_hist.tcont;
  assign hist_in.words = map_ing_hist.words;

  for (genvar port = 0; port < PORTS; port++) begin : g_hist_fifo
    ccd_fifo #(
        .WIDTH(HistWidth),
        .DEPTH(HistDepth)
    ) u_hist_fifo (
        .clk                  (clk),
        .rst_n                (rst_n),
        .upstream_fifo_valid  (map_ing_hist_valid && (map_ing_hist.port == PORT_W'(port))),
        .upstream_fifo_data   (hist_in),
        .fifo_upstream_ready  (hist_fifo_ready[port]),
        .fifo_downstream_valid(hist_fifo_valid[port]),
        .fifo_downstream_data (hist_fifo_head[port]),
        .downstream_fifo_ready(hist_fifo_pop[port]),
        .fifo_count           (hist_count[port])
    );
  end

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic               sweep_active;
  logic [TCONT_W-1:0] sweep_index;

  ccd_init_sweep #(
      .COUNT(TCONTS)
  ) u_init_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_active(sweep_active),
      .sweep_index (sweep_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_init_done <= 1'b0;
    end else if (!sweep_active) begin
      ing_seq_init_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Lane issue
  // ===========================================================================

  lane_op_e                  lane_b_op_s0;
  logic        [ PORT_W-1:0] lane_b_port_s0;
  logic        [TCONT_W-1:0] lane_b_tcont_s0;
  lane_op_e                  lane_a_op_s0;
  logic        [ PORT_W-1:0] lane_a_port_s0;
  logic        [TCONT_W-1:0] lane_a_tcont_s0;
  demand_ctx_t               lane_a_ctx_s0;
  logic                      lane_b_hist_s0;
  logic                      lane_b_record_s0;
  logic                      lane_a_hist_s0;
  logic                      lane_a_record_s0;

  // Lane B serves the issue port, lane A the port four cycles into its turn
  assign lane_b_port_s0 = seq_wheel_port;
  assign lane_a_port_s0 = seq_wheel_port - LaneAOffset;

  // History first because its channel has no back pressure
  assign lane_b_hist_s0 = !sweep_active && hist_fifo_valid[lane_b_port_s0];
  assign lane_b_record_s0 = !sweep_active && !lane_b_hist_s0 && report_fifo_valid &&
      (report_fifo_head.port == lane_b_port_s0);
  assign lane_a_hist_s0 = !sweep_active && !sla_ing_dem_req_valid &&
      hist_fifo_valid[lane_a_port_s0];
  assign lane_a_record_s0 = !sweep_active && !sla_ing_dem_req_valid && !lane_a_hist_s0 &&
      report_fifo_valid && (report_fifo_head.port == lane_a_port_s0);

  always_comb begin
    lane_b_op_s0    = LANE_OP_NONE;
    lane_b_tcont_s0 = report_fifo_head.tcont;
    if (lane_b_hist_s0) begin
      lane_b_op_s0    = LANE_OP_HIST;
      lane_b_tcont_s0 = hist_fifo_head[lane_b_port_s0].tcont;
    end else if (lane_b_record_s0) begin
      lane_b_op_s0 = LANE_OP_RECORD;
    end
  end

  always_comb begin
    lane_a_op_s0    = LANE_OP_NONE;
    lane_a_tcont_s0 = report_fifo_head.tcont;
    if (sla_ing_dem_req_valid) begin
      lane_a_op_s0    = LANE_OP_DEMAND;
      lane_a_tcont_s0 = sla_ing_dem_req_tcont;
    end else if (lane_a_hist_s0) begin
      lane_a_op_s0    = LANE_OP_HIST;
      lane_a_tcont_s0 = hist_fifo_head[lane_a_port_s0].tcont;
    end else if (lane_a_record_s0) begin
      lane_a_op_s0 = LANE_OP_RECORD;
    end
  end

  assign lane_a_ctx_s0.build     = sla_ing_dem_req_build;
  assign lane_a_ctx_s0.reporting = sla_ing_dem_req_reporting;
  assign lane_a_ctx_s0.clear     = sla_ing_dem_req_clear;

  assign report_fifo_pop         = lane_b_record_s0 || lane_a_record_s0;

  always_comb begin
    hist_fifo_pop = '0;
    hist_fifo_pop[lane_b_port_s0] = lane_b_hist_s0;
    hist_fifo_pop[lane_a_port_s0] = lane_a_hist_s0;
  end

  // ===========================================================================
  // Ingest banks
  // ===========================================================================

  logic           [  PORTS-1:0]              bank_enable;
  logic           [  PORTS-1:0]              bank_write;
  logic           [  PORTS-1:0][TCONT_W-1:0] bank_address;
  ingest_entry_t  [  PORTS-1:0]              bank_write_data;
  ingest_entry_t  [  PORTS-1:0]              bank_read_data;

  lane_op_e                                  lane_b_op_s1;
  logic           [ PORT_W-1:0]              lane_b_port_s1;
  logic           [TCONT_W-1:0]              lane_b_tcont_s1;
  ingest_record_t                            lane_b_record_s1;
  ingest_hist_t                              lane_b_hist_s1;
  logic                                      lane_b_valid_s2;
  logic           [ PORT_W-1:0]              lane_b_port_s2;
  logic           [TCONT_W-1:0]              lane_b_tcont_s2;
  ingest_entry_t                             lane_b_entry_s2;

  lane_op_e                                  lane_a_op_s1;
  logic           [ PORT_W-1:0]              lane_a_port_s1;
  logic           [TCONT_W-1:0]              lane_a_tcont_s1;
  ingest_record_t                            lane_a_record_s1;
  ingest_hist_t                              lane_a_hist_s1;
  demand_ctx_t                               lane_a_ctx_s1;
  lane_op_e                                  lane_a_op_s2;
  logic           [ PORT_W-1:0]              lane_a_port_s2;
  logic           [TCONT_W-1:0]              lane_a_tcont_s2;
  demand_ctx_t                               lane_a_ctx_s2;
  ingest_entry_t                             lane_a_entry_s2;
  lane_op_e                                  lane_a_op_s3;
  logic           [ PORT_W-1:0]              lane_a_port_s3;
  logic           [TCONT_W-1:0]              lane_a_tcont_s3;
  logic                                      lane_a_reporting_s3;
  logic           [ WORD_W-1:0]              lane_a_granted_s3;
  logic                                      lane_a_stale_s3;
  ingest_entry_t                             lane_a_entry_s3;

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic lane_b_read;
    logic lane_b_write;
    logic lane_a_read;
    logic lane_a_write;

    assign lane_b_read  = (lane_b_op_s0 != LANE_OP_NONE) && (lane_b_port_s0 == PORT_W'(port));
    assign lane_b_write = lane_b_valid_s2 && (lane_b_port_s2 == PORT_W'(port));
    assign lane_a_read  = (lane_a_op_s0 != LANE_OP_NONE) && (lane_a_port_s0 == PORT_W'(port));
    assign lane_a_write = (lane_a_op_s3 != LANE_OP_NONE) && (lane_a_port_s3 == PORT_W'(port));

    // The lanes reach a bank at distinct offsets, so at most one is active
    always_comb begin
      bank_enable[port]     = sweep_active || lane_b_read || lane_b_write ||
                              lane_a_read || lane_a_write;
      bank_write[port] = sweep_active || lane_b_write || lane_a_write;
      bank_address[port] = sweep_active ? sweep_index : lane_a_tcont_s3;
      bank_write_data[port] = lane_a_entry_s3;
      if (sweep_active) begin
        bank_write_data[port] = '0;
      end else if (lane_b_read) begin
        bank_address[port] = lane_b_tcont_s0;
      end else if (lane_b_write) begin
        bank_address[port]    = lane_b_tcont_s2;
        bank_write_data[port] = lane_b_entry_s2;
      end else if (lane_a_read) begin
        bank_address[port] = lane_a_tcont_s0;
      end
    end

    ccd_ram_sp #(
        .DEPTH(TCONTS),
        .WIDTH(INGEST_ENTRY_W)
    ) u_bank (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (bank_enable[port]),
        .client_ram_write_s0     (bank_write[port]),
        .client_ram_address_s0   (bank_address[port]),
        .client_ram_write_data_s0(bank_write_data[port]),
        .ram_client_read_data_s1 (bank_read_data[port])
    );
  end

  // ===========================================================================
  // Lane B
  // ===========================================================================

  ingest_entry_t lane_b_entry_next_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_b_op_s1 <= LANE_OP_NONE;
    end else begin
      lane_b_op_s1 <= lane_b_op_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_b_op_s0 != LANE_OP_NONE) begin
      lane_b_port_s1   <= lane_b_port_s0;
      lane_b_tcont_s1  <= lane_b_tcont_s0;
      lane_b_record_s1 <= report_fifo_head;
      lane_b_hist_s1   <= hist_fifo_head[lane_b_port_s0];
    end
  end

  ccd_ingest_update u_lane_b_update (
      .lane_update_op_s1    (lane_b_op_s1),
      .lane_update_record_s1(lane_b_record_s1),
      .lane_update_hist_s1  (lane_b_hist_s1),
      .lane_update_entry_s1 (bank_read_data[lane_b_port_s1]),
      .update_lane_entry_s1 (lane_b_entry_next_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_b_valid_s2 <= 1'b0;
    end else begin
      lane_b_valid_s2 <= (lane_b_op_s1 != LANE_OP_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_b_op_s1 != LANE_OP_NONE) begin
      lane_b_port_s2  <= lane_b_port_s1;
      lane_b_tcont_s2 <= lane_b_tcont_s1;
      lane_b_entry_s2 <= lane_b_entry_next_s1;
    end
  end

  // ===========================================================================
  // Lane A
  // ===========================================================================

  ingest_entry_t lane_a_update_s1;
  ingest_entry_t lane_a_promote_s1;
  ingest_entry_t lane_a_demand_s2;
  logic [WORD_W-1:0] lane_a_granted_s2;
  logic lane_a_stale_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_a_op_s1 <= LANE_OP_NONE;
      lane_a_op_s2 <= LANE_OP_NONE;
      lane_a_op_s3 <= LANE_OP_NONE;
    end else begin
      lane_a_op_s1 <= lane_a_op_s0;
      lane_a_op_s2 <= lane_a_op_s1;
      lane_a_op_s3 <= lane_a_op_s2;
    end
  end

  // Read
  always_ff @(posedge clk) begin
    if (lane_a_op_s0 != LANE_OP_NONE) begin
      lane_a_port_s1   <= lane_a_port_s0;
      lane_a_tcont_s1  <= lane_a_tcont_s0;
      lane_a_record_s1 <= report_fifo_head;
      lane_a_hist_s1   <= hist_fifo_head[lane_a_port_s0];
      lane_a_ctx_s1    <= lane_a_ctx_s0;
    end
  end

  // Record or history update, or promotion for a visit
  ccd_ingest_update u_lane_a_update (
      .lane_update_op_s1    (lane_a_op_s1),
      .lane_update_record_s1(lane_a_record_s1),
      .lane_update_hist_s1  (lane_a_hist_s1),
      .lane_update_entry_s1 (bank_read_data[lane_a_port_s1]),
      .update_lane_entry_s1 (lane_a_update_s1)
  );

  ccd_ingest_promote u_lane_a_promote (
      .lane_promote_build_s1(lane_a_ctx_s1.build),
      .lane_promote_entry_s1(bank_read_data[lane_a_port_s1]),
      .promote_lane_entry_s1(lane_a_promote_s1)
  );

  always_ff @(posedge clk) begin
    if (lane_a_op_s1 != LANE_OP_NONE) begin
      lane_a_port_s2  <= lane_a_port_s1;
      lane_a_tcont_s2 <= lane_a_tcont_s1;
      lane_a_ctx_s2   <= lane_a_ctx_s1;
      lane_a_entry_s2 <= (lane_a_op_s1 == LANE_OP_DEMAND) ? lane_a_promote_s1 : lane_a_update_s1;
    end
  end

  // Demand rules
  ccd_ingest_demand u_lane_a_demand (
      .lane_demand_ctx_s2    (lane_a_ctx_s2),
      .lane_demand_entry_s2  (lane_a_entry_s2),
      .demand_lane_entry_s2  (lane_a_demand_s2),
      .demand_lane_granted_s2(lane_a_granted_s2),
      .demand_lane_stale_s2  (lane_a_stale_s2)
  );

  always_ff @(posedge clk) begin
    if (lane_a_op_s2 != LANE_OP_NONE) begin
      lane_a_port_s3      <= lane_a_port_s2;
      lane_a_tcont_s3     <= lane_a_tcont_s2;
      lane_a_reporting_s3 <= lane_a_ctx_s2.reporting;
      lane_a_granted_s3   <= lane_a_granted_s2;
      lane_a_entry_s3     <= (lane_a_op_s2 == LANE_OP_DEMAND) ? lane_a_demand_s2 : lane_a_entry_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_a_stale_s3 <= 1'b0;
    end else begin
      lane_a_stale_s3 <= (lane_a_op_s2 == LANE_OP_DEMAND) && lane_a_stale_s2;
    end
  end

  // ===========================================================================
  // Demand response
  // ===========================================================================

  logic [  OCC_W:0] report_left_s3;
  logic [OCC_W-1:0] demand_s3;

  assign report_left_s3 = {1'b0, lane_a_entry_s3.report_occ} - {1'b0, lane_a_entry_s3.acc};

  always_comb begin
    demand_s3 = OCC_W'(lane_a_entry_s3.est);
    if (lane_a_reporting_s3) begin
      demand_s3 = (lane_a_entry_s3.report_valid && !report_left_s3[OCC_W]) ?
          report_left_s3[OCC_W-1:0] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sla_dem_rsp_valid <= 1'b0;
      ing_evt_stale         <= 1'b0;
    end else begin
      ing_sla_dem_rsp_valid <= (lane_a_op_s3 == LANE_OP_DEMAND);
      ing_evt_stale         <= lane_a_stale_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_a_op_s3 == LANE_OP_DEMAND) begin
      ing_sla_dem_rsp_demand  <= demand_s3;
      ing_sla_dem_rsp_granted <= lane_a_granted_s3;
      ing_sla_dem_rsp_age     <= lane_a_entry_s3.age;
      ing_evt_stale_port      <= lane_a_port_s3;
    end
  end

  // ===========================================================================
  // Boundary fence
  // ===========================================================================

  // Every record accepted before the boundary starts is written before the
  // boundary is done. The count includes records stamped with the new build,
  // which only delays the fence by the few records in flight.
  logic [FenceWidth-1:0]                 accepted_count;
  logic [FenceWidth-1:0]                 processed_count;
  logic [     PORTS-1:0]                 fence_open;
  logic [     PORTS-1:0][FenceWidth-1:0] fence_target;
  logic [     PORTS-1:0]                 lane_busy;
  logic [     PORTS-1:0]                 hist_arriving;
  logic [     PORTS-1:0]                 fence_start;
  logic [     PORTS-1:0]                 fence_release;
  logic [FenceWidth-1:0]                 processed_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count <= '0;
    end else if (input_transfer_s0) begin
      accepted_count <= accepted_count + 1'b1;
    end
  end

  // Both sources finish a record in one cycle at most: the drop of the input
  // register and the pop of the queue head are different records.
  assign processed_step = FenceWidth'(input_valid_s1 && input_drop_s1) +
      FenceWidth'(report_fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      processed_count <= '0;
    end else if (processed_step != '0) begin
      processed_count <= processed_count + processed_step;
    end
  end

  always_comb begin
    lane_busy = '0;
    if (lane_b_op_s1 != LANE_OP_NONE) lane_busy[lane_b_port_s1] = 1'b1;
    if (lane_b_valid_s2) lane_busy[lane_b_port_s2] = 1'b1;
    if (lane_a_op_s1 != LANE_OP_NONE) lane_busy[lane_a_port_s1] = 1'b1;
    if (lane_a_op_s2 != LANE_OP_NONE) lane_busy[lane_a_port_s2] = 1'b1;
    if (lane_a_op_s3 != LANE_OP_NONE) lane_busy[lane_a_port_s3] = 1'b1;
  end

  // A history update of the last queued record can arrive with the sync
  always_comb begin
    hist_arriving = '0;
    hist_arriving[map_ing_hist.port] = map_ing_hist_valid;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_fence
    logic [FenceWidth-1:0] fence_distance;

    assign fence_start[port] = seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY);
    assign fence_distance = processed_count - fence_target[port];
    assign fence_release[port] = fence_open[port] && !fence_distance[FenceWidth-1] &&
        !hist_fifo_valid[port] && !hist_arriving[port] && !lane_busy[port];

    // The fence of a cut build closes without a done. The next build's fence
    // covers every record that it covered.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_open[port] <= 1'b0;
      end else if (fence_start[port]) begin
        fence_open[port] <= 1'b1;
      end else if (seq_all_abort[port]) begin
        fence_open[port] <= 1'b0;
      end else if (fence_release[port]) begin
        fence_open[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_target[port] <= '0;
      end else if (fence_start[port]) begin
        fence_target[port] <= accepted_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_done <= '0;
    end else begin
      ing_seq_done <= fence_release & ~fence_start & ~seq_all_abort;
    end
  end

  // Unused
  logic unused_ports;
  assign unused_ports = ^{report_fifo_ready, hist_fifo_ready, hist_count, sla_ing_dem_req_port,
                          input_record_s1.reserved};

endmodule
