// ============================================================================
// ccd_tb_move_cases.svh  Moves and weight changes of idle T-CONTs
// ============================================================================

  // ==========================================================================
  // move_idle
  // ==========================================================================

  localparam int MoveHome        = 0;
  localparam int MoveAway        = 1;
  localparam int MoveOnward      = 2;
  localparam int MoveMembers     = 8;
  localparam int MoveAnchors     = 56;
  localparam int MoveAwayAnchors = 16;
  localparam int MoveWords       = 1024;
  localparam int MoveReturnWords = 64;

  // Two movers in each group, named by what the commit of their idle build
  // changes and where the commit after it puts them
  typedef enum int {
    MOVE_BACK,
    MOVE_BACK_WEIGHTS,
    MOVE_WEIGHTS,
    MOVE_ON
  } move_group_e;

  // Tenant 0 holds the eight movers and 56 backlogged T-CONTs, and tenant 1,
  // at twice the tenant weight, 16 backlogged T-CONTs, all at T-CONT weight 1
  // with a round of 1,024 words. Every T-CONT starts with the same tags, and
  // the movers come first in the pass, so the first surplus build serves each
  // mover's 1,024-word queue in one round while the virtual time of tenant 0
  // gains about a fifth of a round.
  function automatic ccd_port_cfg move_idle_plan();
    ccd_port_cfg c;
    c = ccd_plan::common();
    c.port.max_alloc            = 16'(MoveWords);
    c.port.poll_budget          = 8'd0;
    c.tenant[MoveHome].weight   = 6'd0;
    c.tenant[MoveAway].weight   = 6'd1;
    c.tenant[MoveOnward].weight = 6'd2;
    for (int i = 0; i < MoveMembers + MoveAnchors + MoveAwayAnchors; i++) begin
      c.tcont[i].enable     = 1'b1;
      c.tcont[i].reporting  = 1'b1;
      c.tcont[i].tenant     = 4'((i < MoveMembers + MoveAnchors) ? MoveHome : MoveAway);
      c.tcont[i].nonassured = 16'd8192;
      c.tcont[i].besteffort = 16'd0;
      c.tcont[i].weight_na  = 6'd0;
      c.tcont[i].weight_be  = 6'd0;
    end
    return c;
  endfunction

  // Step 0 is the commit for the idle build and step 1 the one for the return
  task automatic move_idle_commit(input int step, output int stamp);
    ccd_port_cfg plan;
    int writes;
    bit admits;
    host.settle(0);
    plan = mirror.shadow[0].copy();
    for (int m = 0; m < MoveMembers; m++) begin
      move_group_e group;
      group = move_group_e'(m / 2);
      if (step == 0) begin
        if (group != MOVE_WEIGHTS) plan.tcont[m].tenant = 4'(MoveAway);
        if (group inside {MOVE_BACK_WEIGHTS, MOVE_WEIGHTS}) begin
          plan.tcont[m].weight_na = 6'd1;
          plan.tcont[m].weight_be = 6'd1;
        end
      end else begin
        plan.tcont[m].tenant = 4'((group == MOVE_ON) ? MoveOnward : MoveHome);
      end
    end
    host.program_port(0, plan, writes);
    host.commit(0, admits, stamp);
    if (!admits) fail($sformatf("move step %0d plan fails admission", step));
  endtask

  // ==========================================================================
  // Model state of the movers, sampled after every build of port 0
  // ==========================================================================

  // Entry and finish tag of each mover after its last build with surplus
  // demand, and whether a build without surplus demand has since found its
  // tenant or weights changed
  typedef struct {
    bit         ran;
    int         tenant;
    logic [5:0] weight_na;
    logic [5:0] weight_be;
    tag_t       finish;
    bit         moved;
    bit         reweighted;
  } move_track_t;

  move_track_t move_track   [MoveMembers];
  tag_t        move_vtime   [TENANTS];
  int          move_returned[MoveMembers];
  int          move_back;
  int          move_back_ahead;
  int          move_onward;
  int          move_reweighted;
  longint      move_lead_max;

  // The lead of a mover back under the tenant of its last run is its finish
  // tag after that run against the tenant's virtual time before the build,
  // both from builds that the two rules for recording a tenant make alike
  function automatic void move_idle_build(int frame);
    ccd_port_cfg c;
    c = mirror.at_frame(0, frame);
    for (int m = 0; m < MoveMembers; m++) begin
      tcont_cfg_t entry;
      int na, be;
      bit tenant_differs, weights_differ;
      entry = c.tcont[m];
      model.surplus_offer(0, m, na, be);
      tenant_differs = int'(entry.tenant) != move_track[m].tenant;
      weights_differ = entry.weight_na != move_track[m].weight_na ||
          entry.weight_be != move_track[m].weight_be;

      // no surplus demand
      if (na + be == 0) begin
        if (move_track[m].ran && c.serves(m)) begin
          if (tenant_differs) move_track[m].moved = 1'b1;
          if (weights_differ) move_track[m].reweighted = 1'b1;
        end
        continue;
      end

      // demand back
      if (move_track[m].moved && !tenant_differs) begin
        longint lead;
        lead = longint'($signed(move_track[m].finish - move_vtime[entry.tenant]));
        move_back++;
        if (lead > move_lead_max) move_lead_max = lead;
        if (lead > 0) begin
          move_back_ahead++;
          if (move_returned[m] < 0) move_returned[m] = frame;
        end
      end else if (move_track[m].moved) begin
        move_onward++;
      end else if (move_track[m].reweighted) begin
        move_reweighted++;
      end
      move_track[m] = '{
          ran: 1'b1,
          tenant: int'(entry.tenant),
          weight_na: entry.weight_na,
          weight_be: entry.weight_be,
          finish: model.tcont_finish(0, m),
          moved: 1'b0,
          reweighted: 1'b0
      };
    end
    foreach (move_vtime[t]) move_vtime[t] = model.tenant_virtual_time(0, t);
  endfunction

  // The checker queues the model's map half a cycle after the sync, when the
  // model has finished the build
  task automatic move_idle_watch();
    foreach (move_track[m]) begin
      move_track[m].ran = 1'b0;
      move_returned[m]  = -1;
    end
    move_back       = 0;
    move_back_ahead = 0;
    move_onward     = 0;
    move_reweighted = 0;
    move_lead_max   = 0;
    fork
      begin
        int last;
        last = -1;
        forever begin
          ccd_expect e;
          @(posedge ccd_tb_top.clk);
          if (ccd_tb_top.u_checker.expq[0].size() == 0) continue;
          e = ccd_tb_top.u_checker.expq[0][$];
          if (e.frame == last) continue;
          last = e.frame;
          move_idle_build(e.frame);
        end
      end
    join_none
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // The movers are served in the first surplus build and have no surplus
  // demand in the next, whose commit moves six of them to tenant 1 and raises
  // the weights of four. The commit after it sends four back to tenant 0 and
  // two on to tenant 2, with 64 words of demand each, while the virtual time
  // of tenant 0 is still about 600 words at weight 1 behind their finish tags. Every
  // map is compared with the model by the map checker.
  task automatic test_move_idle(output int min_maps);
    ccd_port_cfg c;
    int n, first, stamp, latest, pending;
    string waits;
    n = frames(12, 8);
    watchdog(longint'(n + 40) * FRAME_CYCLES);
    bring_up();
    c = move_idle_plan();
    ccd_plan::populate(0, c, 1'b1);
    for (int m = 0; m < MoveMembers; m++) begin
      population.mode[0][m]    = QUEUE_FILL;
      population.rate[0][m]    = 0;
      population.queue[0][m]   = MoveWords;
      population.respond[0][m] = 1'b0;
    end
    configure(0, c);
    move_idle_watch();
    review_watch();
    start(8'h01, 1'b1);
    check_guaranteed = 1'b1;

    // Stamp of the movers' first reports
    for (int m = 0; m < MoveMembers; m++)
    while (population.sent[0][m].size() == 0) @(posedge ccd_tb_top.clk);
    first = population.sent[0][0][0].stamp;
    for (int m = 1; m < MoveMembers; m++)
    if (population.sent[0][m][0].stamp != first)
      fail("the movers' first reports were stamped in different frames");

    // Commit for the idle build, made in the frame of the serving build
    while (frame_diff(count(0), first + 1) < 0) @(posedge ccd_tb_top.clk);
    move_idle_commit(0, stamp);
    if (stamp != first + 1) fail($sformatf("idle commit stamped %0d, not %0d", stamp, first + 1));

    // Commit and reports for the return
    while (frame_diff(count(0), first + 2) < 0) @(posedge ccd_tb_top.clk);
    move_idle_commit(1, stamp);
    if (stamp != first + 2)
      fail($sformatf("return commit stamped %0d, not %0d", stamp, first + 2));
    for (int m = 0; m < MoveMembers; m++) begin
      ccd_tb_top.u_framer.send(0, ccd_tb_top.u_framer.occupancy(count(0), m, MoveReturnWords),
                               stamp);
      if (stamp != first + 2) fail($sformatf("return report of T-CONT %0d stamped %0d", m, stamp));
    end
    wait_all_frames(n, 8'h01);
    quiesce();

    // Maps from the return to the first grant of each mover moved back
    latest  = -1;
    pending = 0;
    waits   = "";
    for (int m = 0; m < MoveMembers; m++) begin
      int got;
      if (move_returned[m] < 0) continue;
      got = -1;
      for (int f = move_returned[m]; frame_diff(f, ccd_tb_top.u_checker.last_done_frame[0]) <= 0;
           f++)
      if (review_tcont_words(0, f, m) > 0) begin
        got = frame_diff(f, move_returned[m]);
        break;
      end
      if (got < 0) pending++;
      else if (got > latest) latest = got;
      waits = {waits, $sformatf(" %0d:%0d", m, got)};
    end
    $display(
        "FIGURE move_idle: %0d T-CONTs moved without surplus demand came back with demand to the tenant they last ran under, %0d of them with the finish tag ahead of its virtual time (lead up to %0.1f words at weight 1), %0d moved on to another tenant, %0d got demand back after a weight change without surplus demand",
        move_back, move_back_ahead, real'(move_lead_max) / real'(1 << TAG_FRAC), move_onward,
        move_reweighted);
    $display(
        "FIGURE move_idle_wait: movers back in the map of frame %0d first granted up to %0d maps later, %0d not granted by the end (T-CONT:maps%s)",
        move_returned[0], latest, pending, waits);
    if (move_back_ahead == 0)
      fail("no T-CONT came back with demand to the tenant it last ran under while its finish tag led");
    if (move_onward == 0) fail("no T-CONT moved on with demand after a move without surplus demand");
    if (move_reweighted == 0)
      fail("no T-CONT got demand back after a weight change without surplus demand");
    final_checks();
    min_maps = PORTS * (n - 4);
  endtask
