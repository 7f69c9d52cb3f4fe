// ============================================================================
// ccd_tcont_cal_queue.sv  Calendar request queue of one port
// ============================================================================

module ccd_tcont_cal_queue
  import ccd_pkg::*;
  import ccd_tcont_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  cal_push_t                        pipe_queue_push_s7,
    input  queued_req_t [TCS_CAL_PUSHES-1:0] pipe_queue_entry_s7,
    input  logic                             cal_queue_ready,
    output logic                             queue_cal_valid,
    output queued_req_t                      queue_cal_head,
    output cal_count_t                       queue_pipe_count
);

  localparam int unsigned PointerWidth = $clog2(TCS_CAL_QUEUE_DEPTH);

  typedef logic [PointerWidth-1:0] pointer_t;

  // The pointers wrap by overflow
  if (2 ** PointerWidth != TCS_CAL_QUEUE_DEPTH) begin : g_depth_check
    $error("TCS_CAL_QUEUE_DEPTH must be a power of two");
  end

  // ==========================================================================
  // Pushes in order
  // ==========================================================================

  // Pushes of one cycle fill consecutive entries from the write pointer, the
  // lowest push first. A gap in the push vector is closed up.
  pointer_t                        write_pointer;
  pointer_t   [TCS_CAL_PUSHES-1:0] push_pointer;
  cal_count_t                      push_count;

  always_comb begin
    push_count = '0;
    for (int push = 0; push < TCS_CAL_PUSHES; push++) begin
      push_pointer[push] = write_pointer + pointer_t'(push_count);
      if (pipe_queue_push_s7[push]) push_count = push_count + 1'b1;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  queued_req_t entries      [TCS_CAL_QUEUE_DEPTH];
  pointer_t    read_pointer;
  logic        pop;

  assign pop = queue_cal_valid && cal_queue_ready;

  for (genvar entry = 0; entry < TCS_CAL_QUEUE_DEPTH; entry++) begin : g_entry
    logic        write;
    queued_req_t write_data;

    always_comb begin
      write      = 1'b0;
      write_data = pipe_queue_entry_s7[0];
      for (int push = 0; push < TCS_CAL_PUSHES; push++) begin
        if (pipe_queue_push_s7[push] && push_pointer[push] == pointer_t'(entry)) begin
          write      = 1'b1;
          write_data = pipe_queue_entry_s7[push];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entries[entry] <= '0;
      end else if (write) begin
        entries[entry] <= write_data;
      end
    end
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else if (push_count != '0) begin
      write_pointer <= write_pointer + pointer_t'(push_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= '0;
    end else if (pop) begin
      read_pointer <= read_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_pipe_count <= '0;
    end else if (push_count != '0 || pop) begin
      queue_pipe_count <= queue_pipe_count + push_count - cal_count_t'(pop);
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign queue_cal_valid = queue_pipe_count != '0;
  assign queue_cal_head  = entries[read_pointer];

endmodule
