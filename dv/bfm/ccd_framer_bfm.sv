// ============================================================================
// ccd_framer_bfm.sv  ONU population answering grants with reports
// ============================================================================

module ccd_framer_bfm
  import ccd_pkg::*;
  import ccd_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [PORTS-1:0]       frame_sync,
    input logic [PORTS-1:0][15:0] tb_frame_count,

    output logic        s_axis_report_tvalid,
    input  logic        s_axis_report_tready,
    output logic [63:0] s_axis_report_tdata,
    output logic [ 2:0] s_axis_report_tid,

    input logic        m_axis_grant_tvalid,
    input logic        m_axis_grant_tready,
    input logic [63:0] m_axis_grant_tdata,
    input logic [ 2:0] m_axis_grant_tid,
    input logic [15:0] m_axis_grant_tuser,
    input logic        m_axis_grant_tlast
);

  typedef struct {
    logic [63:0] tdata;
    int          port;
    int          id;
  } out_rec_t;

  // ==========================================================================
  // Controls and counters
  // ==========================================================================

  bit       enable;
  bit       every_frame          [PORTS];
  int       gap_max;
  int       manual_next_id;
  int       manual_done_id;
  int       manual_stamp;
  longint   manual_cycle;
  int       sent                 [PORTS];
  int       dropped_sent         [PORTS];
  longint   first_transfer_cycle;

  out_rec_t release_q            [PORTS] [     8] [$];
  out_rec_t ready_q              [PORTS] [     $];
  out_rec_t manual_q             [    $];
  out_rec_t current;
  bit       current_valid;
  int       gap;
  int       rr_port;

  int       granted              [PORTS] [TCONTS];
  int       touched              [PORTS] [     $];

  initial begin
    s_axis_report_tvalid = 1'b0;
    s_axis_report_tdata  = '0;
    s_axis_report_tid    = '0;
    enable               = 1'b0;
    gap_max              = 3;
    manual_next_id       = 0;
    manual_done_id       = 0;
    manual_stamp         = 0;
    manual_cycle         = -1;
    current_valid        = 1'b0;
    gap                  = 0;
    rr_port              = 0;
    first_transfer_cycle = -1;
    foreach (sent[p]) begin
      sent[p] = 0;
      dropped_sent[p] = 0;
      every_frame[p] = 1'b0;
    end
    foreach (granted[p, i]) granted[p][i] = 0;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  always @(negedge rst_n) begin
    current_valid = 1'b0;
    gap = 0;
    manual_q.delete();
    manual_done_id = manual_next_id;
    for (int p = 0; p < PORTS; p++) begin
      ready_q[p].delete();
      for (int s = 0; s < 8; s++) release_q[p][s].delete();
      foreach (touched[p][n]) granted[p][touched[p][n]] = 0;
      touched[p].delete();
    end
  end

  // ==========================================================================
  // Grant monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && m_axis_grant_tvalid && m_axis_grant_tready) begin
      grant_rec_t rec;
      int         p;
      rec = m_axis_grant_tdata;
      p   = int'(m_axis_grant_tid);
      if (rec.kind == GRANT_ALLOC) begin
        if (granted[p][rec.tcont] == 0) touched[p].push_back(int'(rec.tcont));
        granted[p][rec.tcont] += int'(rec.size);
      end
      if (m_axis_grant_tlast) respond(p, int'(m_axis_grant_tuser));
    end
  end

  // Queue after the burst of frame f, or the words received in it. With
  // every_frame set, each reporting T-CONT of the port reports after every
  // map, granted or not.
  function automatic void respond(int p, int f);
    ccd_port_cfg cfg;
    int          now;
    cfg = mirror.at_frame(p, f);
    now = int'(tb_frame_count[p]);
    if (every_frame[p])
      for (int i = 0; i < TCONTS; i++)
      if (granted[p][i] == 0 && cfg.tcont[i].enable && cfg.tcont[i].reporting &&
          population.mode[p][i] != QUEUE_IDLE)
        touched[p].push_back(i);
    foreach (touched[p][n]) begin
      int i, g, words, release_frame;
      logic [63:0] tdata;
      out_rec_t    r;
      i = touched[p][n];
      g = granted[p][i];
      granted[p][i] = 0;
      if (!enable || !population.respond[p][i]) continue;
      case (population.mode[p][i])
        QUEUE_BACKLOG: begin
          population.queue[p][i] = BACKLOG_WORDS;
          words = g;
        end
        default: begin
          int elapsed;
          elapsed = frame_diff(f, population.last_frame[p][i]);
          if (elapsed > 0) begin
            longint q;
            q = longint'(population.queue[p][i]) + longint'(population.rate[p][i]) * elapsed;
            population.queue[p][i] = (q > 24'hFF_FFFF) ? 24'hFF_FFFF : int'(q);
            population.last_frame[p][i] = f;
          end
          words = (population.queue[p][i] < g) ? population.queue[p][i] : g;
          population.queue[p][i] -= words;
        end
      endcase
      if (cfg.tcont[i].reporting)
        tdata = {4'(KIND_OCCUPANCY), 16'(f), 12'(i), 8'd0, 24'(population.queue[p][i])};
      else tdata = {4'(KIND_RECEIVED), 16'(f), 12'(i), 8'd0, 24'(words)};
      r.tdata = tdata;
      r.port  = p;
      r.id    = -1;
      release_frame = f + population.rtt[p][i];
      if (frame_le(release_frame, now)) ready_q[p].push_back(r);
      else release_q[p][release_frame%8].push_back(r);
    end
    touched[p].delete();
  endfunction

  // Reports of a frame become eligible once its sync has passed
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (frame_sync[p]) begin
          int s;
          s = (int'(tb_frame_count[p]) + 1) % 8;
          while (release_q[p][s].size() > 0) ready_q[p].push_back(release_q[p][s].pop_front());
        end
      end
    end
  end

  // ==========================================================================
  // Report driver
  // ==========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_axis_report_tvalid <= 1'b0;
        continue;
      end
      if (current_valid && s_axis_report_tvalid && s_axis_report_tready) accepted();
      if (!current_valid) begin
        if (gap > 0) gap--;
        else pick();
      end
    end
  end

  function automatic void accepted();
    report_rec_t rec;
    int          p;
    int          stamp;
    p     = current.port;
    stamp = int'(tb_frame_count[p]);
    rec   = current.tdata;
    model.report(p, current.tdata, stamp);
    sent[p]++;
    if (first_transfer_cycle < 0) first_transfer_cycle = cycle_now;
    if ((rec.kind != KIND_OCCUPANCY && rec.kind != KIND_RECEIVED) || rec.tcont >= TCONTS ||
        frame_diff(
            int'(rec.frame), stamp
        ) > 0)
      dropped_sent[p]++;
    else if (rec.kind == KIND_OCCUPANCY)
      population.note_report(p, int'(rec.tcont), stamp, int'(rec.frame));
    if (current.id >= 0) begin
      manual_done_id = current.id;
      manual_stamp   = stamp;
      manual_cycle   = cycle_now;
    end
    current_valid = 1'b0;
    s_axis_report_tvalid <= 1'b0;
    gap = (gap_max > 0) ? $urandom_range(gap_max, 0) : 0;
  endfunction

  function automatic void pick();
    if (manual_q.size() > 0) current = manual_q.pop_front();
    else begin
      int p;
      p = -1;
      for (int n = 0; n < PORTS; n++) begin
        int q;
        q = (rr_port + n) % PORTS;
        if (ready_q[q].size() > 0) begin
          p = q;
          break;
        end
      end
      if (p < 0) return;
      rr_port = (p + 1) % PORTS;
      current = ready_q[p].pop_front();
    end
    current_valid = 1'b1;
    s_axis_report_tvalid <= 1'b1;
    s_axis_report_tdata  <= current.tdata;
    s_axis_report_tid    <= 3'(current.port);
  endfunction

  // ==========================================================================
  // Records on request
  // ==========================================================================

  // Queue a record ahead of the population's reports
  function automatic int post(int p, logic [63:0] tdata);
    out_rec_t r;
    r.tdata = tdata;
    r.port  = p;
    r.id    = ++manual_next_id;
    manual_q.push_back(r);
    return r.id;
  endfunction

  // Send one record and return the stamp it was given
  task automatic send(input int p, input logic [63:0] tdata, output int stamp);
    int id;
    id = post(p, tdata);
    while (manual_done_id < id) @(posedge clk);
    stamp = manual_stamp;
  endtask

  function automatic logic [63:0] occupancy(int f, int i, int words);
    return {4'(KIND_OCCUPANCY), 16'(f), 12'(i), 8'd0, 24'(words)};
  endfunction

  // Malformed records: 0 kind 0, 1 kind 5, 2 T-CONT out of range, 3 frame after stamp
  function automatic void inject(int p, int flavour, int i);
    int f;
    f = int'(tb_frame_count[p]);
    case (flavour)
      0:       void'(post(p, {4'd0, 16'(f), 12'(i), 8'd0, 24'd100}));
      1:       void'(post(p, {4'd5, 16'(f), 12'(i), 8'd0, 24'd100}));
      2:       void'(post(p, {4'(KIND_OCCUPANCY), 16'(f), 12'(TCONTS + i), 8'd0, 24'd100}));
      default: void'(post(p, {4'(KIND_OCCUPANCY), 16'(f + 100), 12'(i), 8'd0, 24'd100}));
    endcase
  endfunction

  // Records on request not yet offered
  function automatic int queued();
    return manual_q.size();
  endfunction

  function automatic int pending();
    int n;
    n = manual_q.size() + int'(current_valid);
    for (int p = 0; p < PORTS; p++) begin
      n += ready_q[p].size();
      for (int s = 0; s < 8; s++) n += release_q[p][s].size();
    end
    return n;
  endfunction

endmodule
