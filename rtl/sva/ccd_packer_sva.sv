// =============================================================================
// ccd_packer_sva.sv
// Checker for the packer and its grant table
// =============================================================================

module ccd_packer_sva
  import ccd_pkg::*;
#(
    localparam int RegionSlots      = PLACEMENTS + 1,
    localparam int RegionCountWidth = $clog2(RegionSlots + 1)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic         [    PORT_W-1:0]                       seq_wheel_port,
    input logic         [    PORT_W-1:0]                       wheel_port,
    input logic         [    PORT_W-1:0]                       ahead_port,
    input phase_e       [     PORTS-1:0]                       seq_all_phase,
    input logic         [     PORTS-1:0]                       seq_all_phase_start,
    input logic         [     PORTS-1:0]                       seq_all_abort,
    input logic                                                sla_pck_alloc_valid,
    input alloc_req_t                                          sla_pck_alloc,
    input logic                                                tns_pck_alloc_valid,
    input alloc_req_t                                          tns_pck_alloc,
    input logic                                                pck_map_rec_valid,
    input map_rec_t                                            pck_map_rec,
    input logic                                                pck_map_rec_ready,
    input logic         [     PORTS-1:0]                       pck_seq_done,
    input logic         [     PORTS-1:0][           TCONT_W:0] pck_plc_alloc_count,
    input logic         [     PORTS-1:0][           CAP_W-1:0] pck_plc_alloc_words,
    input logic         [     PORTS-1:0][            ONUS-1:0] table_onu_map,
    input logic                                                issue_s0,
    input logic         [     PORTS-1:0][                 2:0] pack_mode,
    input logic         [     PORTS-1:0][          WORD_W-1:0] pack_position,
    input logic         [     PORTS-1:0][          WORD_W-1:0] pack_remaining,
    input logic         [     PORTS-1:0][      OVERHEAD_W-1:0] pack_overhead,
    input logic         [     PORTS-1:0][RegionCountWidth-1:0] pack_region_index,
    input region_t      [     PORTS-1:0][     RegionSlots-1:0] plc_all_region,
    input logic         [     PORTS-1:0][RegionCountWidth-1:0] plc_all_region_count,
    input logic                                                region_valid_s0,
    input region_t                                             region_s0,
    input logic         [    WORD_W-1:0]                       position_s0,
    input logic         [    WORD_W-1:0]                       remaining_s0,
    input logic         [OVERHEAD_W-1:0]                       overhead_s0,
    input logic                                                onu_any_s0,
    input logic                                                commit_s1,
    input logic                                                overflow_s1,
    input logic         [     PORTS-1:0]                       table_intake_push,
    input logic         [     PORTS-1:0]                       table_queue_ready,
    input logic                                                table_op_valid_s2,
    input logic         [    PORT_W-1:0]                       table_op_port_s2,
    input logic                                                table_engine_node_read_s2,
    input logic         [    PORT_W-1:0]                       table_engine_node_port_s2
);

  localparam int RecordCountWidth = $clog2(MAX_RECORDS + 2);

  // Set by the first edge after reset release. A look-back of one cycle
  // reads a cycle after the release only from then on, and before that the
  // property takes the history as idle.
  logic released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  logic       transfer;
  grant_rec_t record;

  assign transfer = pck_map_rec_valid && pck_map_rec_ready;
  assign record   = pck_map_rec.rec;

  wheel_copy_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) wheel_port == seq_wheel_port);

  ahead_copy_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_port == PORT_W'(seq_wheel_port + 1));

  // ---------------------------------------------------------------------------
  // Record channel
  // ---------------------------------------------------------------------------

  // A record of a port that is aborted may be withdrawn, any other waits.
  record_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid && !pck_map_rec_ready && !seq_all_abort[record.port]
    |=> pck_map_rec_valid && $stable(
      pck_map_rec
  ));

  record_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pck_map_rec_valid, pck_map_rec_ready}
  ) && (pck_map_rec_valid -> !$isunknown(
      pck_map_rec
  )));

  burst_inside_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid && (record.kind == GRANT_ALLOC || record.kind == GRANT_QUIET)
    |-> (int'(record.start) + int'(record.size) <= FRAME_WORDS));

  grant_at_least_min_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid && (record.kind == GRANT_ALLOC) |-> (int'(record.size) >= MIN_GRANT));

  record_in_packing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
        pck_map_rec_valid && !seq_all_abort[record.port]
    |-> (seq_all_phase[record.port] == PHASE_PACKING));

  empty_record_is_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid && (record.kind == GRANT_EMPTY) |-> pck_map_rec.last);

  no_abort_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pck_map_rec_valid |-> (record.kind != GRANT_ABORT));

  for (genvar port = 0; port < PORTS; port++) begin : g_done
    done_after_last_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      pck_seq_done[port] |-> released &&
        $past(transfer && pck_map_rec.last && (record.port == PORT_W'(port))));
  end

  // ---------------------------------------------------------------------------
  // Records per map, per port
  // ---------------------------------------------------------------------------

  logic [PORTS-1:0][RecordCountWidth-1:0] map_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_records <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (seq_all_abort[port]) begin
          map_records[port] <= '0;
        end else if (transfer && (record.port == PORT_W'(port))) begin
          map_records[port] <= pck_map_rec.last ? '0 : map_records[port] + 1'b1;
        end
      end
    end
  end

  records_per_map_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer |-> (int'(map_records[record.port]) < MAX_RECORDS));

  empty_record_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && (record.kind == GRANT_EMPTY) |-> (map_records[record.port] == '0));

  // ---------------------------------------------------------------------------
  // Packing invariants
  // ---------------------------------------------------------------------------

  // The selection made a cycle ahead is still the port state in the turn
  localparam logic [2:0] PackStart = 3'd1;
  localparam logic [2:0] PackPlace = 3'd2;

  onu_selection_current_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_s0 && (pack_mode[wheel_port] inside {PackStart, PackPlace})
    |-> (onu_any_s0 == (|table_onu_map[wheel_port])));

  cursor_selection_current_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_s0 && (pack_mode[wheel_port] == PackPlace)
    |-> (position_s0 == pack_position[wheel_port])
        && (remaining_s0 == pack_remaining[wheel_port])
        && (overhead_s0 == pack_overhead[wheel_port])
        && (region_valid_s0
            == (pack_region_index[wheel_port] < plc_all_region_count[wheel_port]))
        && (!region_valid_s0
            || (region_s0 == plc_all_region[wheel_port][pack_region_index[wheel_port]])));

  // The capacity step leaves room for every allocation
  no_frame_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_s1 && overflow_s1));

  // ---------------------------------------------------------------------------
  // Grant table
  // ---------------------------------------------------------------------------

  queue_never_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (table_intake_push & ~table_queue_ready) == '0);

  requests_on_different_ports_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_pck_alloc_valid && tns_pck_alloc_valid |-> (sla_pck_alloc.port != tns_pck_alloc.port));

  // The pass learns of a sync one cycle late, so an allocation of a cut pass
  // can still come in the abort cycle, and the grant table drops it
  pass_request_in_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sla_pck_alloc_valid
    |-> (seq_all_phase[sla_pck_alloc.port] == PHASE_PASS) || seq_all_abort[sla_pck_alloc.port]);

  // Dispatches decided before an overrun cut the surplus phase still arrive
  // within one wheel turn of the abort, and the grant table drops them
  logic [PORTS-1:0][PORTS-1:0] abort_history;
  logic [PORTS-1:0]            abort_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_history <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        abort_history[port] <= {abort_history[port][PORTS-2:0], seq_all_abort[port]};
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_abort_recent
    assign abort_recent[port] = seq_all_abort[port] || (|abort_history[port]);
  end

  surplus_request_in_surplus_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tns_pck_alloc_valid && (seq_all_phase[tns_pck_alloc.port] != PHASE_SURPLUS)
    |-> abort_recent[tns_pck_alloc.port]);

  // Nothing of a cut build or of the boundary phase is left in the table when
  // the pass of the next build starts
  for (genvar port = 0; port < PORTS; port++) begin : g_table_empty
    table_empty_at_pass_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_PASS)
      |-> (pck_plc_alloc_count[port] == '0) && (pck_plc_alloc_words[port] == '0)
          && (table_onu_map[port] == '0));
  end

  request_at_least_one_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sla_pck_alloc_valid -> (sla_pck_alloc.words != '0))
    && (tns_pck_alloc_valid -> (tns_pck_alloc.words != '0)));

  bank_single_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(table_op_valid_s2 && table_engine_node_read_s2
      && (table_op_port_s2 == table_engine_node_port_s2)));

endmodule

bind ccd_packer ccd_packer_sva u_ccd_packer_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .seq_wheel_port           (seq_wheel_port),
    .wheel_port               (wheel_port),
    .ahead_port               (ahead_port),
    .seq_all_phase            (seq_all_phase),
    .seq_all_phase_start      (seq_all_phase_start),
    .seq_all_abort            (seq_all_abort),
    .sla_pck_alloc_valid      (sla_pck_alloc_valid),
    .sla_pck_alloc            (sla_pck_alloc),
    .tns_pck_alloc_valid      (tns_pck_alloc_valid),
    .tns_pck_alloc            (tns_pck_alloc),
    .pck_map_rec_valid        (pck_map_rec_valid),
    .pck_map_rec              (pck_map_rec),
    .pck_map_rec_ready        (pck_map_rec_ready),
    .pck_seq_done             (pck_seq_done),
    .pck_plc_alloc_count      (pck_plc_alloc_count),
    .pck_plc_alloc_words      (pck_plc_alloc_words),
    .table_onu_map            (table_engine_onu_map),
    .issue_s0                 (issue_s0),
    .pack_mode                (pack_mode),
    .pack_position            (pack_position),
    .pack_remaining           (pack_remaining),
    .pack_overhead            (pack_overhead),
    .pack_region_index        (pack_region_index),
    .plc_all_region           (plc_all_region),
    .plc_all_region_count     (plc_all_region_count),
    .region_valid_s0          (region_valid_s0),
    .region_s0                (region_s0),
    .position_s0              (position_s0),
    .remaining_s0             (remaining_s0),
    .overhead_s0              (overhead_s0),
    .onu_any_s0               (onu_any_s0),
    .commit_s1                (commit_s1),
    .overflow_s1              (overflow_s1),
    .table_intake_push        (u_grant_table.intake_push),
    .table_queue_ready        (u_grant_table.queue_ready),
    .table_op_valid_s2        (u_grant_table.op_valid_s2),
    .table_op_port_s2         (u_grant_table.op_port_s2),
    .table_engine_node_read_s2(engine_table_node_read_s2),
    .table_engine_node_port_s2(engine_table_node_port_s2)
);
