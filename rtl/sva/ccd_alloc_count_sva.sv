// ============================================================================
// ccd_alloc_count_sva.sv  Allocation counts against the calendar entries
// ============================================================================

module ccd_alloc_count_sva
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tcont_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input phase_e       [   PORTS-1:0]               seq_all_phase,
    input logic         [   PORTS-1:0][ TCONTS-1:0]  tcont_has,
    input logic         [   PORTS-1:0]               tcs_cal_req_valid,
    input logic         [   PORTS-1:0]               cal_tcs_req_ready,
    input cal_req_t     [   PORTS-1:0]               tcs_cal_req,
    input logic                                      cal_tcs_resp_valid,
    input cal_resp_t                                 cal_tcs_resp,
    input logic                                      tns_tcs_cmd_valid,
    input sched_cmd_t                                tns_tcs_cmd,
    input logic                                      take_read_s7,
    input logic         [  PORT_W-1:0]               port_s7,
    input logic         [TENANT_W-1:0]               tenant_s7,
    input alloc_count_t [   PORTS-1:0][TENANTS-1:0]  alloc_count
);

  // ==========================================================================
  // Calendar entries as the requests and answers leave them
  // ==========================================================================

  // A node is linked by an accepted insert or reinsert and unlinked by an
  // accepted removal or a found select answer, set-aside answers included.
  // Every request of a tenant has been answered by the time the tenant's
  // count is read, so the entries seen here are those the count covers.
  bit linked[PORTS][TCONTS];
  int owner [PORTS][TCONTS];

  function automatic int entries_held(int port, int tenant);
    int entries;
    entries = 0;
    for (int node = 0; node < TCONTS; node++) begin
      if (linked[port][node] && owner[port][node] == tenant && tcont_has[port][node]) entries++;
    end
    return entries;
  endfunction

  // ==========================================================================
  // Reads of the count
  // ==========================================================================

  int reads;
  int reads_zero;

  task automatic check_read(int port, int tenant, string source);
    int expected;
    if (seq_all_phase[port] != PHASE_SURPLUS) return;
    expected = entries_held(port, tenant);
    reads++;
    if (alloc_count[port][tenant] == '0) reads_zero++;
    count_matches_entries_a :
    assert (int'(alloc_count[port][tenant]) == expected)
    else
      $error("%s of port %0d tenant %0d read an allocation count of %0d, %0d entries hold one",
             source, port, tenant, alloc_count[port][tenant], expected);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (linked[port, node]) begin
        linked[port][node] = 1'b0;
        owner[port][node]  = 0;
      end
    end else begin

      // Reads, against the entries before this cycle's changes
      if (tns_tcs_cmd_valid && (tns_tcs_cmd.op == SCHED_SET_ASIDE ||
                                (tns_tcs_cmd.op == SCHED_SELECT && tns_tcs_cmd.spent))) begin
        check_read(int'(tns_tcs_cmd.port), int'(tns_tcs_cmd.tenant), "take command");
      end
      if (take_read_s7) check_read(int'(port_s7), int'(tenant_s7), "round-end take");

      // Links and unlinks
      for (int port = 0; port < PORTS; port++) begin
        if (tcs_cal_req_valid[port] && cal_tcs_req_ready[port]) begin
          unique case (tcs_cal_req[port].op)
            CAL_INSERT, CAL_REINSERT: begin
              linked[port][tcs_cal_req[port].tcont] = 1'b1;
              owner[port][tcs_cal_req[port].tcont]  = int'(tcs_cal_req[port].tenant);
            end
            CAL_REMOVE: linked[port][tcs_cal_req[port].tcont] = 1'b0;
            default: ;
          endcase
        end
      end
      if (cal_tcs_resp_valid && cal_tcs_resp.op == CAL_SELECT && cal_tcs_resp.found) begin
        linked[cal_tcs_resp.port][cal_tcs_resp.tcont] = 1'b0;
      end
    end
  end

  final $display("allocation count reads checked: %0d, %0d of them zero", reads, reads_zero);

endmodule
