// =============================================================================
// ccd_calendar_issue.sv
// Request queues and the issue cycle of each port
// =============================================================================

module ccd_calendar_issue
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [PORT_W-1:0] seq_wheel_port,
    input  logic                     init_done,
    input  logic        [ PORTS-1:0] tcs_cal_req_valid,
    input  cal_req_t    [ PORTS-1:0] tcs_cal_req,
    input  logic        [ PORTS-1:0] tcs_cal_req_may_raise,
    output logic        [ PORTS-1:0] cal_tcs_req_ready,
    input  logic        [ PORTS-1:0] plan_issue_busy,
    input  logic                     plan_issue_valid_s0,
    input  logic                     plan_issue_early_s0,
    input  logic                     plan_issue_head_read_s0,
    input  uop_t                     plan_issue_uop_s0,
    input  list_entry_t [ PORTS-1:0] head_issue_read_data_s0,
    output logic                     step_issue_s0,
    output logic                     request_issue_s0,
    output held_t                    request_s0,
    output logic        [ PORTS-1:0] issue_plan_held_valid,
    output held_t       [ PORTS-1:0] issue_plan_held,
    output logic                     issue_pipe_valid_s1,
    output uop_t                     issue_pipe_uop_s1
);

  // ===========================================================================
  // Request queues
  // ===========================================================================

  localparam int unsigned CountWidth = $clog2(QUEUE_DEPTH + 1);

  logic  [PORTS-1:0]                  request_accept_s0;
  logic  [PORTS-1:0][ CountWidth-1:0] queue_count;
  held_t [PORTS-1:0][QUEUE_DEPTH-1:0] queue_entry;
  held_t [PORTS-1:0]                  offered_s0;
  logic                               wheel_busy_s0;
  logic                               wheel_queued_s0;
  logic                               held_issue_s0;
  logic                               bypass_issue_s0;
  uop_t                               request_uop_s0;
  uop_t                               issue_uop_s0;

  // Each port keeps its own queue, so a full queue stops only its own port.
  assign wheel_busy_s0   = plan_issue_busy[seq_wheel_port];
  assign wheel_queued_s0 = (queue_count[seq_wheel_port] != '0);
  assign held_issue_s0   = !wheel_busy_s0 && wheel_queued_s0;
  assign bypass_issue_s0 = !wheel_busy_s0 && !wheel_queued_s0 && request_accept_s0[seq_wheel_port];

  for (genvar port = 0; port < PORTS; port++) begin : g_queue
    logic                  hold_s0;
    logic                  release_s0;
    logic [CountWidth-1:0] slot_s0;

    assign cal_tcs_req_ready[port] = init_done && (queue_count[port] != CountWidth'(QUEUE_DEPTH));
    assign request_accept_s0[port] = tcs_cal_req_valid[port] && cal_tcs_req_ready[port];

    assign offered_s0[port].request = tcs_cal_req[port];
    assign offered_s0[port].may_raise = tcs_cal_req_may_raise[port];

    // A request that arrives in the issue cycle of its idle, empty port
    // goes straight to the pipeline.
    assign release_s0 = held_issue_s0 && (seq_wheel_port == PORT_W'(port));
    assign hold_s0 = request_accept_s0[port] &&
        !(bypass_issue_s0 && (seq_wheel_port == PORT_W'(port)));
    assign slot_s0 = queue_count[port] - CountWidth'(release_s0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_count[port] <= '0;
      end else if (hold_s0 != release_s0) begin
        queue_count[port] <= hold_s0 ? queue_count[port] + 1'b1 : queue_count[port] - 1'b1;
      end
    end

    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
      logic  write_s0;
      held_t next_s0;

      assign write_s0 = (hold_s0 && (slot_s0 == CountWidth'(slot))) || release_s0;

      always_comb begin
        next_s0 = offered_s0[port];
        if (release_s0 && !(hold_s0 && (slot_s0 == CountWidth'(slot)))) begin
          next_s0 = (slot + 1 < QUEUE_DEPTH) ? queue_entry[port][(slot+1)%QUEUE_DEPTH] : '0;
        end
      end

      always_ff @(posedge clk) begin
        if (write_s0) begin
          queue_entry[port][slot] <= next_s0;
        end
      end
    end

    assign issue_plan_held_valid[port] = (queue_count[port] != '0);
    assign issue_plan_held[port] = queue_entry[port][0];
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // A select held since the planner looked at an idle port comes with its
  // first step already planned, which replaces the start of the select.
  assign step_issue_s0 = plan_issue_valid_s0 && (wheel_busy_s0 || plan_issue_early_s0);
  assign request_issue_s0 = held_issue_s0 || bypass_issue_s0;
  assign request_s0 = held_issue_s0 ? queue_entry[seq_wheel_port][0] : offered_s0[seq_wheel_port];

  always_comb begin
    request_uop_s0            = '0;
    request_uop_s0.op         = request_s0.request.op;
    request_uop_s0.port       = request_s0.request.port;
    request_uop_s0.tenant     = request_s0.request.tenant;
    request_uop_s0.node       = request_s0.request.tcont;
    request_uop_s0.node_valid = (request_s0.request.op != CAL_SELECT);
    request_uop_s0.key_start  = request_s0.request.key_start;
    request_uop_s0.key_finish = request_s0.request.key_finish;
    request_uop_s0.vtime      = request_s0.request.vtime;
    request_uop_s0.may_raise  = request_s0.may_raise;
    request_uop_s0.spent      = request_s0.request.spent;
    request_uop_s0.late       = request_s0.request.late;
    unique case (request_s0.request.op)
      CAL_SELECT: request_uop_s0.kind = UOP_START;
      CAL_REMOVE: request_uop_s0.kind = UOP_REMOVE;
      default:    request_uop_s0.kind = UOP_INSERT;
    endcase
  end

  // A planned step that starts at a list head takes its node from the head
  // word that the planner read in the cycle before.
  always_comb begin
    issue_uop_s0 = step_issue_s0 ? plan_issue_uop_s0 : request_uop_s0;
    if (step_issue_s0 && plan_issue_head_read_s0) begin
      issue_uop_s0.node = head_issue_read_data_s0[plan_issue_uop_s0.port].head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pipe_valid_s1 <= 1'b0;
    end else begin
      issue_pipe_valid_s1 <= step_issue_s0 || request_issue_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_issue_s0 || request_issue_s0) begin
      issue_pipe_uop_s1 <= issue_uop_s0;
    end
  end

endmodule
