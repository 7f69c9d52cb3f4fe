// ============================================================================
// ccd_hint_bfm.sv  Fronthaul hint source
// ============================================================================

module ccd_hint_bfm
  import ccd_pkg::*;
  import ccd_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [PORTS-1:0][15:0] tb_frame_count,

    output logic        s_axis_hint_tvalid,
    input  logic        s_axis_hint_tready,
    output logic [63:0] s_axis_hint_tdata,
    output logic [ 2:0] s_axis_hint_tid
);

  localparam int HINT_TIMELY = 0;
  localparam int HINT_LATE = 1;
  localparam int HINT_DROPPED = 2;

  typedef struct {
    int port;
    int kind;
    int tcont;
    int words;
    int ahead;
  } hint_req_t;

  // ==========================================================================
  // Controls and counters
  // ==========================================================================

  int        gap_max;
  longint    last_transfer_cycle;
  int        sent                [PORTS];
  int        timely              [PORTS];
  int        late                [PORTS];
  int        dropped             [PORTS];

  hint_req_t queue               [    $];
  hint_req_t current;
  bit        current_valid;
  int        gap;

  initial begin
    s_axis_hint_tvalid  = 1'b0;
    s_axis_hint_tdata   = '0;
    s_axis_hint_tid     = '0;
    gap_max             = 2;
    last_transfer_cycle = -1;
    current_valid       = 1'b0;
    gap                 = 0;
    clear_counts();
  end

  function automatic void clear_counts();
    foreach (sent[p]) begin
      sent[p]    = 0;
      timely[p]  = 0;
      late[p]    = 0;
      dropped[p] = 0;
    end
  endfunction

  always @(negedge rst_n) begin
    current_valid = 1'b0;
    queue.delete();
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_axis_hint_tvalid <= 1'b0;
        continue;
      end
      if (current_valid && s_axis_hint_tvalid && s_axis_hint_tready) accepted();
      if (!current_valid) begin
        if (gap > 0) gap--;
        else if (queue.size() > 0) begin
          int f;
          current = queue.pop_front();
          f = int'(tb_frame_count[current.port]) + current.ahead;
          current_valid = 1'b1;
          s_axis_hint_tvalid <= 1'b1;
          s_axis_hint_tdata <= {
            4'(current.kind), 16'(f), 12'(current.tcont), 16'd0, 16'(current.words)
          };
          s_axis_hint_tid <= 3'(current.port);
        end
      end
    end
  end

  function automatic void accepted();
    int p, stamp, expected, got;
    hint_rec_t    rec;
    hint_region_t region;
    p        = current.port;
    stamp    = int'(tb_frame_count[p]);
    rec      = s_axis_hint_tdata;
    got      = model.hint(p, s_axis_hint_tdata, stamp);
    expected = classify(p, rec, stamp, region);
    if (got != expected)
      fail($sformatf(
           "hint: port %0d T-CONT %0d frame %0d stamp %0d is class %0d, model %0d",
           p,
           rec.tcont,
           rec.frame,
           stamp,
           expected,
           got
           ));
    sent[p]++;
    last_transfer_cycle = cycle_now;
    case (expected)
      HINT_TIMELY: begin
        timely[p]++;
        add_hint_region(p, region);
      end
      HINT_LATE: late[p]++;
      default:   dropped[p]++;
    endcase
    current_valid = 1'b0;
    s_axis_hint_tvalid <= 1'b0;
    gap = (gap_max > 0) ? $urandom_range(gap_max, 0) : 0;
  endfunction

  // Checks of the hint in the order of the specification
  function automatic int classify(int p, hint_rec_t rec, int stamp, output hint_region_t region);
    ccd_port_cfg cfg;
    int          d;
    int          chosen;
    region = '{default: 0};
    d = frame_diff(int'(rec.frame), stamp);
    if (rec.kind != KIND_HINT || rec.tcont >= TCONTS) return HINT_DROPPED;
    if (d <= 1) return HINT_LATE;
    if (d > HINT_AHEAD) return HINT_DROPPED;
    cfg = mirror.at_frame(p, stamp + 1);
    chosen = -1;
    foreach (cfg.placement[n]) begin
      if (chosen < 0 && cfg.placement[n].enable && cfg.placement[n].cooperative &&
          int'(cfg.placement[n].tcont) == int'(rec.tcont) && cfg.due(
              n, int'(rec.frame)
          ))
        chosen = n;
    end
    if (chosen < 0 || rec.words < MIN_GRANT || rec.words > cfg.placement[chosen].words)
      return HINT_DROPPED;
    region.frame     = int'(rec.frame);
    region.placement = chosen;
    region.tcont     = int'(rec.tcont);
    region.start     = int'(cfg.placement[chosen].start);
    region.words     = int'(rec.words);
    return HINT_TIMELY;
  endfunction

  // ==========================================================================
  // Hints on request
  // ==========================================================================

  // Hint for the frame AHEAD frames after the stamp it is presented with
  function automatic void post(int p, int tcont, int words, int ahead);
    post_raw(p, KIND_HINT, tcont, words, ahead);
  endfunction

  function automatic void post_raw(int p, int kind, int tcont, int words, int ahead);
    hint_req_t r;
    r.port  = p;
    r.kind  = kind;
    r.tcont = tcont;
    r.words = words;
    r.ahead = ahead;
    queue.push_back(r);
  endfunction

  // Hints on request not yet offered
  function automatic int queued();
    return queue.size();
  endfunction

  function automatic int pending();
    return queue.size() + int'(current_valid);
  endfunction

endmodule
