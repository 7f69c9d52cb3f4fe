// =============================================================================
// ccd_calendar_plan.sv
// Select context and look-ahead planning of select steps
// =============================================================================

module ccd_calendar_plan
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [     PORT_W-1:0] seq_wheel_port,
    input  logic                             issue_plan_start_s0,
    input  logic                             issue_plan_finish_s0,
    input  logic           [   TENANT_W-1:0] issue_plan_tenant_s0,
    input  tag_t                             issue_plan_vtime_s0,
    input  logic                             issue_plan_may_raise_s0,
    input  logic                             issue_plan_spent_s0,
    input  logic           [      PORTS-1:0] issue_plan_held_valid,
    input  held_t          [      PORTS-1:0] issue_plan_held,
    input  select_update_t                   pipe_plan_select_s3,
    output logic           [     PORT_W-1:0] plan_state_port_l1,
    output logic           [   TENANT_W-1:0] plan_state_tenant_l1,
    output logic           [   TENANT_W-1:0] plan_state_held_tenant_l1,
    input  tenant_state_t                    state_plan_tenant_l1,
    input  tenant_state_t                    state_plan_held_l1,
    output logic                             plan_list_enable_l3,
    output logic           [     PORT_W-1:0] plan_list_port_l3,
    output logic           [LIST_ADDR_W-1:0] plan_list_address_l3,
    output logic           [      PORTS-1:0] plan_issue_busy,
    output logic                             plan_issue_valid_s0,
    output logic                             plan_issue_early_s0,
    output logic                             plan_issue_head_read_s0,
    output uop_t                             plan_issue_uop_s0
);

  // ===========================================================================
  // Select context per port
  // ===========================================================================

  logic     [TENANT_W-1:0] context_tenant       [PORTS];
  tag_t                    context_vtime        [PORTS];
  logic                    context_may_raise    [PORTS];
  logic                    context_spent        [PORTS];
  logic                    context_wait_done    [PORTS];
  logic                    context_walk_active  [PORTS];
  cal_sel_e                context_walk_calendar[PORTS];
  logic     [ TCONT_W-1:0] context_cursor       [PORTS];

  for (genvar port = 0; port < PORTS; port++) begin : g_context
    logic start_hit_s0;
    logic update_hit_s3;

    assign start_hit_s0 = issue_plan_start_s0 && (seq_wheel_port == PORT_W'(port));
    assign update_hit_s3 = pipe_plan_select_s3.valid && (pipe_plan_select_s3.port == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plan_issue_busy[port] <= 1'b0;
      end else if (seq_wheel_port == PORT_W'(port)) begin
        if (issue_plan_start_s0 || issue_plan_finish_s0) begin
          plan_issue_busy[port] <= issue_plan_start_s0 && !issue_plan_finish_s0;
        end
      end else if (update_hit_s3 && pipe_plan_select_s3.finish) begin
        plan_issue_busy[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_tenant[port]    <= '0;
        context_may_raise[port] <= 1'b0;
        context_spent[port]     <= 1'b0;
      end else if (start_hit_s0) begin
        context_tenant[port]    <= issue_plan_tenant_s0;
        context_may_raise[port] <= issue_plan_may_raise_s0;
        context_spent[port]     <= issue_plan_spent_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_vtime[port] <= '0;
      end else if (start_hit_s0) begin
        context_vtime[port] <= issue_plan_vtime_s0;
      end else if (update_hit_s3 && pipe_plan_select_s3.vtime_write) begin
        context_vtime[port] <= pipe_plan_select_s3.vtime;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_wait_done[port] <= 1'b0;
      end else if (start_hit_s0 || (update_hit_s3 && pipe_plan_select_s3.restart)) begin
        context_wait_done[port] <= 1'b0;
      end else if (update_hit_s3 && pipe_plan_select_s3.wait_done) begin
        context_wait_done[port] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_walk_active[port] <= 1'b0;
      end else if (start_hit_s0) begin
        context_walk_active[port] <= 1'b0;
      end else if (update_hit_s3 && pipe_plan_select_s3.walk_write) begin
        context_walk_active[port] <= pipe_plan_select_s3.walk_active;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_walk_calendar[port] <= CAL_SEL_READY;
        context_cursor[port]        <= '0;
      end else if (update_hit_s3 && pipe_plan_select_s3.walk_write) begin
        context_walk_calendar[port] <= pipe_plan_select_s3.walk_calendar;
        context_cursor[port]        <= pipe_plan_select_s3.cursor;
      end
    end
  end

  // ===========================================================================
  // L1: calendar register lookup and rotation
  // ===========================================================================

  typedef struct packed {
    logic [BUCKETS-1:0] rotated;
    logic [SPANS-1:0]   spans_after;
    logic [BLOCKS-1:0]  blocks_after;
    logic               overflow;
    logic               late;
    logic [BASE_W-1:0]  base;
  } cal_view_t;

  typedef struct packed {
    logic                early;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    tag_t                vtime;
    logic                walk_active;
    cal_sel_e            walk_calendar;
    logic [TCONT_W-1:0]  cursor;
    logic                may_raise;
    logic                spent;
    logic                wait_done;
    cal_view_t           ready;
    cal_view_t           waiting;
  } look_l2_t;

  logic      look_valid_l1;
  logic      look_valid_l2;
  look_l2_t  look_l1;
  look_l2_t  look_l2;
  cal_view_t view_l1       [CALENDARS];
  tag_t      vtime_l1;

  // The planned port is taken from a flop rather than the wheel input, so the
  // input delay of the wheel stays off the calendar register lookup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state_port_l1 <= PORT_W'(WHEEL_AHEAD);
    end else begin
      plan_state_port_l1 <= seq_wheel_port + PORT_W'(WHEEL_AHEAD + 1);
    end
  end

  // Early start of a held select on an idle port
  held_t held_l1;
  logic  early_l1;

  assign held_l1 = issue_plan_held[plan_state_port_l1];
  assign early_l1 = !plan_issue_busy[plan_state_port_l1] &&
      issue_plan_held_valid[plan_state_port_l1] && (held_l1.request.op == CAL_SELECT);

  // Both the port's own tenant and the tenant of its held select are looked
  // up, and the early start picks one afterwards, so the early decision stays
  // off the lookup.
  logic          [TENANT_W-1:0] tenant_l1;
  tenant_state_t                state_l1;

  assign plan_state_tenant_l1 = context_tenant[plan_state_port_l1];
  assign plan_state_held_tenant_l1 = held_l1.request.tenant;
  assign tenant_l1 = early_l1 ? held_l1.request.tenant : context_tenant[plan_state_port_l1];
  assign state_l1 = early_l1 ? state_plan_held_l1 : state_plan_tenant_l1;

  // Bit 0 of the rotated map is the bucket of the base. Bit 0 of the span
  // view is the span after the base span, and bit 0 of the block view the
  // block list after the base block's own, which comes last.
  for (genvar calendar = 0; calendar < CALENDARS; calendar++) begin : g_view
    logic [2*BUCKETS-1:0] doubled_l1;
    logic [2*BUCKETS-1:0] shifted_l1;
    logic [  SPANS-1:0]   spans_shifted_l1;
    logic [2*BLOCKS-1:0]  blocks_doubled_l1;
    logic [2*BLOCKS-1:0]  blocks_shifted_l1;

    assign doubled_l1 = {2{state_l1[calendar].map}};
    assign shifted_l1 = doubled_l1 >> state_l1[calendar].base[BUCKET_IDX_W-1:0];
    assign spans_shifted_l1 = state_l1[calendar].spans >>
        state_l1[calendar].base[SPAN_LSB+:SPAN_IDX_W];
    assign blocks_doubled_l1 = {2{state_l1[calendar].blocks}};
    assign blocks_shifted_l1 = blocks_doubled_l1 >>
        state_l1[calendar].base[BLOCK_LSB+:BLOCK_IDX_W];

    logic unused_shifted_l1;
    assign unused_shifted_l1 = ^{shifted_l1[2*BUCKETS-1:BUCKETS], spans_shifted_l1[0],
                                 blocks_shifted_l1[2*BLOCKS-1:BLOCKS+1], blocks_shifted_l1[0]};

    always_comb begin
      view_l1[calendar].rotated      = shifted_l1[BUCKETS-1:0];
      view_l1[calendar].spans_after  = SPANS'(spans_shifted_l1[SPANS-1:1]);
      view_l1[calendar].blocks_after = blocks_shifted_l1[BLOCKS:1];
      view_l1[calendar].overflow     = (|state_l1[calendar].spans) ||
          (|state_l1[calendar].blocks);
      view_l1[calendar].late         = state_l1[calendar].late;
      view_l1[calendar].base         = state_l1[calendar].base;
    end
  end

  always_comb begin
    look_valid_l1 = plan_issue_busy[plan_state_port_l1] || early_l1;
    look_l1.early = early_l1;
    look_l1.port = plan_state_port_l1;
    look_l1.tenant = tenant_l1;
    look_l1.vtime = vtime_l1;
    look_l1.walk_active = context_walk_active[plan_state_port_l1];
    look_l1.walk_calendar = context_walk_calendar[plan_state_port_l1];
    look_l1.cursor = context_cursor[plan_state_port_l1];
    look_l1.may_raise = context_may_raise[plan_state_port_l1];
    look_l1.spent = context_spent[plan_state_port_l1];
    look_l1.wait_done = context_wait_done[plan_state_port_l1];
    look_l1.ready = view_l1[CAL_SEL_READY];
    look_l1.waiting = view_l1[CAL_SEL_WAIT];
    if (early_l1) begin
      look_l1.walk_active = 1'b0;
      look_l1.may_raise   = held_l1.may_raise;
      look_l1.spent       = held_l1.request.spent;
      look_l1.wait_done   = 1'b0;
    end
  end

  assign vtime_l1 = early_l1 ? held_l1.request.vtime : context_vtime[plan_state_port_l1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_l2 <= 1'b0;
    end else begin
      look_valid_l2 <= look_valid_l1;
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid_l1) begin
      look_l2.early         <= look_l1.early;
      look_l2.port          <= look_l1.port;
      look_l2.tenant        <= look_l1.tenant;
      look_l2.vtime         <= look_l1.vtime;
      look_l2.walk_active   <= look_l1.walk_active;
      look_l2.walk_calendar <= look_l1.walk_calendar;
      look_l2.cursor        <= look_l1.cursor;
      look_l2.may_raise     <= look_l1.may_raise;
      look_l2.spent         <= look_l1.spent;
      look_l2.wait_done     <= look_l1.wait_done;
      look_l2.ready         <= look_l1.ready;
      look_l2.waiting       <= look_l1.waiting;
    end
  end

  // ===========================================================================
  // L2: step decision and find-first
  // ===========================================================================

  typedef struct packed {
    logic                    early;
    uop_e                    kind;
    logic [PORT_W-1:0]       port;
    logic [TENANT_W-1:0]     tenant;
    cal_sel_e                calendar;
    tag_t                    vtime;
    logic [TCONT_W-1:0]      cursor;
    logic                    head_read;
    logic                    node_valid;
    logic                    from_map;
    logic                    wait_check;
    list_t                   wait_list;
    logic [BASE_W-1:0]       base;
    logic                    may_raise;
    logic                    spent;
    logic [BUCKET_IDX_W-1:0] offset;
  } look_l3_t;

  logic                        look_valid_l3;
  look_l3_t                    look_l3;
  look_l3_t                    step_l2;
  logic      [     GROUPS-1:0] ready_group_any_l2;
  logic      [     GROUPS-1:0] wait_group_any_l2;
  logic                        ready_map_any_l2;
  logic                        wait_map_any_l2;
  logic                        ready_nonempty_l2;
  logic                        wait_nonempty_l2;
  logic      [     BASE_W-1:0] vtime_distance_l2;
  logic                        wait_not_due_l2;
  logic                        wait_open_l2;
  logic                        wait_settled_l2;
  logic                        ready_walk_l2;
  logic                        check_l2;
  cal_sel_e                    step_calendar_l2;
  cal_view_t                   norm_view_l2;
  logic      [     GROUPS-1:0] norm_group_any_l2;
  logic      [GROUP_IDX_W-1:0] first_group_l2;
  logic      [   MEMBER_W-1:0] first_member_l2;
  logic      [    GROUP_W-1:0] group_bits_l2;
  logic                        norm_span_l2;
  logic      [ SPAN_IDX_W-1:0] span_offset_l2;
  logic      [BLOCK_IDX_W-1:0] block_offset_l2;
  logic      [ SPAN_IDX_W-1:0] norm_span_index_l2;
  logic      [BLOCK_NUM_W-1:0] norm_block_l2;
  logic      [     BASE_W-1:0] norm_base_l2;
  list_t                       norm_list_l2;
  list_t                       head_list_l2;
  logic      [LIST_ADDR_W-1:0] head_address_l2;
  logic      [LIST_ADDR_W-1:0] head_address_l3;

  // Group summaries of the rotated maps
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      ready_group_any_l2[group] = |look_l2.ready.rotated[group*GROUP_W+:GROUP_W];
      wait_group_any_l2[group]  = |look_l2.waiting.rotated[group*GROUP_W+:GROUP_W];
    end
  end

  assign ready_map_any_l2 = |ready_group_any_l2;
  assign wait_map_any_l2 = |wait_group_any_l2;
  assign ready_nonempty_l2 = ready_map_any_l2 || look_l2.ready.overflow || look_l2.ready.late;
  assign wait_nonempty_l2 = wait_map_any_l2 || look_l2.waiting.overflow || look_l2.waiting.late;

  // With the late list empty, every entry of the base bucket has a key in the
  // bucket of the base. A virtual time behind that bucket, by less than half
  // the tag range, is before each of those keys. The distance is taken here
  // rather than in L1 to keep the subtraction off the register lookup.
  assign vtime_distance_l2 = look_l2.vtime[TAG_W-1:BUCKET_SHIFT] - look_l2.waiting.base;
  assign wait_not_due_l2 = vtime_distance_l2[BASE_W-1] && (|vtime_distance_l2[BASE_W-2:0]);

  // The first wait entry stays where it is when its key is known to be after
  // the virtual time, so the move step is skipped unless the select may raise
  // the virtual time to that entry. A late entry can be due while the virtual
  // time is behind the base, so an occupied late list keeps the move.
  assign wait_settled_l2 = look_l2.waiting.rotated[0] && !look_l2.waiting.late &&
      wait_not_due_l2 && !(look_l2.may_raise && !ready_nonempty_l2);

  // Wait moves end for this select once the first wait entry was not moved
  assign wait_open_l2 = wait_nonempty_l2 && !look_l2.wait_done && !wait_settled_l2;

  // The check of the first wait entry rides on the pop or empty answer when
  // that entry heads the wait late list or base bucket, the select cannot
  // raise v[t] to it and the ready calendar needs no walk. A check that finds
  // the entry due moves it in place of the answer, and the next step is
  // planned from the calendars as that move leaves them.
  assign ready_walk_l2 = !ready_map_any_l2 && look_l2.ready.overflow && !look_l2.ready.late;
  assign check_l2 = wait_open_l2 && (look_l2.waiting.rotated[0] || look_l2.waiting.late) &&
      !(look_l2.may_raise && !ready_nonempty_l2) && !ready_walk_l2;

  // Calendar of the step, ahead of the decision so that the find-first does
  // not wait for it
  always_comb begin
    if (look_l2.walk_active) begin
      step_calendar_l2 = look_l2.walk_calendar;
    end else if (wait_open_l2 && !check_l2) begin
      step_calendar_l2 = CAL_SEL_WAIT;
    end else begin
      step_calendar_l2 = CAL_SEL_READY;
    end
  end

  // Step decision, in the order of the selection rules
  always_comb begin
    step_l2           = '0;
    step_l2.early     = look_l2.early;
    step_l2.port      = look_l2.port;
    step_l2.tenant    = look_l2.tenant;
    step_l2.vtime     = look_l2.vtime;
    step_l2.may_raise = look_l2.may_raise;
    step_l2.spent     = look_l2.spent;
    step_l2.cursor    = look_l2.cursor;
    step_l2.kind      = UOP_EMPTY;
    step_l2.calendar  = CAL_SEL_READY;
    if (look_l2.walk_active) begin
      step_l2.kind       = UOP_WALK;
      step_l2.calendar   = look_l2.walk_calendar;
      step_l2.node_valid = 1'b1;
    end else if (wait_open_l2 && !wait_map_any_l2 && look_l2.waiting.overflow &&
                 !look_l2.waiting.late) begin
      step_l2.kind     = UOP_NORMALIZE;
      step_l2.calendar = CAL_SEL_WAIT;
    end else if (wait_open_l2 && !check_l2) begin
      step_l2.kind       = UOP_MOVE;
      step_l2.calendar   = CAL_SEL_WAIT;
      step_l2.head_read  = 1'b1;
      step_l2.node_valid = 1'b1;
      step_l2.from_map   = !look_l2.waiting.rotated[0] && !look_l2.waiting.late;
    end else if (ready_nonempty_l2 && ready_walk_l2) begin
      step_l2.kind     = UOP_NORMALIZE;
      step_l2.calendar = CAL_SEL_READY;
    end else if (ready_nonempty_l2) begin
      step_l2.kind       = UOP_POP;
      step_l2.calendar   = CAL_SEL_READY;
      step_l2.head_read  = 1'b1;
      step_l2.node_valid = 1'b1;
      step_l2.from_map   = !look_l2.ready.rotated[0] && !look_l2.ready.late;
    end

    // A base move is a step of its own only when it leaves the span and is
    // followed by a walk. A move within the span is written by the move or
    // pop that takes the first entry.
    step_l2.wait_check  = check_l2 && !look_l2.walk_active &&
        ((step_l2.kind == UOP_POP) || (step_l2.kind == UOP_EMPTY));
    step_l2.wait_list = look_l2.waiting.late ? LATE_LIST :
        '{kind: LIST_BUCKET, index: look_l2.waiting.base[BUCKET_IDX_W-1:0]};
    step_l2.base = norm_view_l2.base;
    step_l2.offset = {first_group_l2, first_member_l2};
    if (step_l2.kind == UOP_NORMALIZE) begin
      step_l2.head_read  = 1'b1;
      step_l2.node_valid = 1'b1;
      step_l2.base       = norm_base_l2;
      step_l2.offset     = '0;
    end
  end

  // Find-first on the calendar of the step. A move or pop whose base bucket
  // is empty takes the head of the first occupied bucket and moves the base
  // there in the same step.
  assign norm_view_l2 = (step_calendar_l2 == CAL_SEL_WAIT) ? look_l2.waiting : look_l2.ready;
  assign norm_group_any_l2 = (step_calendar_l2 == CAL_SEL_WAIT) ? wait_group_any_l2 :
      ready_group_any_l2;

  assign first_group_l2 = GROUP_IDX_W'(first_set(BUCKETS'(norm_group_any_l2)));

  assign group_bits_l2 = norm_view_l2.rotated[first_group_l2*GROUP_W+:GROUP_W];

  assign first_member_l2 = MEMBER_W'(first_set(BUCKETS'(group_bits_l2)));

  // First occupied span list after the base span, else the first occupied
  // block list after the base block, the base block's own index last
  assign span_offset_l2 = SPAN_IDX_W'(first_set(BUCKETS'(norm_view_l2.spans_after[SPANS-2:0])));
  assign block_offset_l2 = BLOCK_IDX_W'(first_set(BUCKETS'(norm_view_l2.blocks_after)));

  assign norm_span_l2 = |norm_view_l2.spans_after;
  assign norm_span_index_l2 = norm_view_l2.base[SPAN_LSB+:SPAN_IDX_W] + span_offset_l2 + 1'b1;
  assign norm_block_l2 = norm_view_l2.base[BLOCK_LSB+:BLOCK_NUM_W] +
      BLOCK_NUM_W'(block_offset_l2) + 1'b1;

  always_comb begin
    if (norm_span_l2) begin
      norm_base_l2 = {norm_view_l2.base[BLOCK_LSB+:BLOCK_NUM_W], norm_span_index_l2,
                      BUCKET_IDX_W'(0)};
      norm_list_l2 = '{kind: LIST_SPAN, index: LIST_IDX_W'(norm_span_index_l2)};
    end else begin
      norm_base_l2 = {norm_block_l2, SPAN_IDX_W'(0), BUCKET_IDX_W'(0)};
      norm_list_l2 = '{kind: LIST_BLOCK, index: LIST_IDX_W'(norm_block_l2[BLOCK_IDX_W-1:0])};
    end
  end

  // The step decision reads the overflow flags of both calendars directly
  logic unused_norm_overflow_l2;
  assign unused_norm_overflow_l2 = norm_view_l2.overflow;

  // Head of the walked list, the late list or the first occupied bucket
  // from the base. The offset of a late head is unused, because a step that
  // takes it moves no base.
  always_comb begin
    if (step_l2.kind == UOP_NORMALIZE) begin
      head_list_l2 = norm_list_l2;
    end else if (norm_view_l2.late) begin
      head_list_l2 = LATE_LIST;
    end else begin
      head_list_l2 = '{
          kind: LIST_BUCKET,
          index: LIST_IDX_W'(norm_view_l2.base[BUCKET_IDX_W-1:0] + step_l2.offset)
      };
    end
  end

  assign head_address_l2 = list_address(look_l2.tenant, step_l2.calendar, head_list_l2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_l3 <= 1'b0;
    end else begin
      look_valid_l3 <= look_valid_l2;
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid_l2) begin
      look_l3.early       <= step_l2.early;
      look_l3.kind        <= step_l2.kind;
      look_l3.port        <= step_l2.port;
      look_l3.tenant      <= step_l2.tenant;
      look_l3.calendar    <= step_l2.calendar;
      look_l3.vtime       <= step_l2.vtime;
      look_l3.cursor      <= step_l2.cursor;
      look_l3.head_read   <= step_l2.head_read;
      head_address_l3     <= head_address_l2;
      look_l3.node_valid  <= step_l2.node_valid;
      look_l3.from_map    <= step_l2.from_map;
      look_l3.wait_check  <= step_l2.wait_check;
      look_l3.wait_list   <= step_l2.wait_list;
      look_l3.base        <= step_l2.base;
      look_l3.offset      <= step_l2.offset;
      look_l3.may_raise   <= step_l2.may_raise;
      look_l3.spent       <= step_l2.spent;
    end
  end

  // ===========================================================================
  // L3: head read and the new base
  // ===========================================================================

  // The head word arrives in the issue cycle, where it names the node.
  assign plan_list_enable_l3  = look_valid_l3 && look_l3.head_read;
  assign plan_list_port_l3    = look_l3.port;
  assign plan_list_address_l3 = head_address_l3;

  uop_t step_l3;

  always_comb begin
    step_l3             = '0;
    step_l3.kind        = look_l3.kind;
    step_l3.op          = CAL_SELECT;
    step_l3.port        = look_l3.port;
    step_l3.tenant      = look_l3.tenant;
    step_l3.node        = look_l3.cursor;
    step_l3.node_valid  = look_l3.node_valid;
    step_l3.calendar    = look_l3.calendar;
    step_l3.from_map    = look_l3.from_map;
    step_l3.wait_check  = look_l3.wait_check;
    step_l3.wait_list   = look_l3.wait_list;
    step_l3.base        = look_l3.base + BASE_W'(look_l3.offset);
    step_l3.vtime       = look_l3.vtime;
    step_l3.may_raise   = look_l3.may_raise;
    step_l3.spent       = look_l3.spent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_issue_valid_s0 <= 1'b0;
    end else begin
      plan_issue_valid_s0 <= look_valid_l3;
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid_l3) begin
      plan_issue_uop_s0       <= step_l3;
      plan_issue_head_read_s0 <= look_l3.head_read;
      plan_issue_early_s0     <= look_l3.early;
    end
  end

endmodule
