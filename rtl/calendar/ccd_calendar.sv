// =============================================================================
// ccd_calendar.sv
// Ready and wait calendars of every port and tenant
// =============================================================================

module ccd_calendar
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic      [PORT_W-1:0]              seq_wheel_port,
    output logic                                cal_seq_init_done,
    input  logic      [ PORTS-1:0]              tcs_cal_req_valid,
    input  cal_req_t  [ PORTS-1:0]              tcs_cal_req,
    input  logic      [ PORTS-1:0]              tcs_cal_req_may_raise,
    output logic      [ PORTS-1:0]              cal_tcs_req_ready,
    output logic                                cal_tcs_resp_valid,
    output cal_resp_t                           cal_tcs_resp,
    output logic      [ PORTS-1:0][TENANTS-1:0] cal_tcs_occupied,
    input  logic      [ PORTS-1:0][ TCONTS-1:0] pck_cal_tcont_has
);

  // ===========================================================================
  // Widths and RAM clients
  // ===========================================================================

  localparam int unsigned NodeAddressWidth = TCONT_W;
  localparam logic [NodeAddressWidth-1:0] InitLast = NodeAddressWidth'(TCONTS - 1);

  info_access_t [    INFO_CLIENTS-1:0]             info_access;
  link_access_t [    PREV_CLIENTS-1:0]             prev_access;
  link_access_t [    NEXT_CLIENTS-1:0]             next_access;
  list_access_t [    LIST_CLIENTS-1:0]             list_access;

  logic         [           PORTS-1:0][INFO_W-1:0] info_read_data;
  logic         [           PORTS-1:0][LINK_W-1:0] prev_read_data;
  logic         [           PORTS-1:0][LINK_W-1:0] next_read_data;
  list_entry_t  [           PORTS-1:0]             list_read_data;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic                                            init_active;
  logic         [NodeAddressWidth-1:0]             init_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
    end else if (init_active && (init_address == InitLast)) begin
      init_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_address <= '0;
    end else if (init_active) begin
      init_address <= init_address + 1'b1;
    end
  end

  assign cal_seq_init_done = !init_active;

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic  [PORTS-1:0] plan_issue_busy;
  logic              plan_issue_valid_s0;
  logic              plan_issue_early_s0;
  logic              plan_issue_head_read_s0;
  uop_t              plan_issue_uop_s0;
  logic              step_issue_s0;
  logic              request_issue_s0;
  held_t             request_s0;
  logic  [PORTS-1:0] issue_plan_held_valid;
  held_t [PORTS-1:0] issue_plan_held;
  logic              valid_s1;
  uop_t              uop_s1;

  ccd_calendar_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_wheel_port         (seq_wheel_port),
      .init_done              (!init_active),
      .tcs_cal_req_valid      (tcs_cal_req_valid),
      .tcs_cal_req            (tcs_cal_req),
      .tcs_cal_req_may_raise  (tcs_cal_req_may_raise),
      .cal_tcs_req_ready      (cal_tcs_req_ready),
      .plan_issue_busy        (plan_issue_busy),
      .plan_issue_valid_s0    (plan_issue_valid_s0),
      .plan_issue_early_s0    (plan_issue_early_s0),
      .plan_issue_head_read_s0(plan_issue_head_read_s0),
      .plan_issue_uop_s0      (plan_issue_uop_s0),
      .head_issue_read_data_s0(list_read_data),
      .step_issue_s0          (step_issue_s0),
      .request_issue_s0       (request_issue_s0),
      .request_s0             (request_s0),
      .issue_plan_held_valid  (issue_plan_held_valid),
      .issue_plan_held        (issue_plan_held),
      .issue_pipe_valid_s1    (valid_s1),
      .issue_pipe_uop_s1      (uop_s1)
  );

  // ===========================================================================
  // Stage 1: node reads, calendar registers, ready or wait
  // ===========================================================================

  typedef struct packed {
    uop_t       uop;
    cal_sel_e   target_calendar;
    cal_state_t target;
    logic       allocated;
  } stage2_t;

  tenant_state_t state_pipe_tenant_s1;
  logic          node_read_s1;
  cal_sel_e      target_calendar_s1;
  logic          valid_s2;
  stage2_t       stage_s2;

  assign node_read_s1 = valid_s1 && uop_s1.node_valid && (uop_s1.kind != UOP_START);

  always_comb begin
    unique case (uop_s1.kind)
      UOP_INSERT: begin
        target_calendar_s1 = (uop_s1.late || tag_le(uop_s1.key_start, uop_s1.vtime)) ?
            CAL_SEL_READY : CAL_SEL_WAIT;
      end
      UOP_NORMALIZE, UOP_WALK: target_calendar_s1 = uop_s1.calendar;
      default: target_calendar_s1 = CAL_SEL_READY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // Word of the first wait list, read in the issue cycle of a checking step
  logic               check_valid_s2;
  logic [ PORT_W-1:0] check_port_s2;
  list_entry_t        check_entry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s2 <= 1'b0;
    end else begin
      check_valid_s2 <= valid_s1 && uop_s1.wait_check;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && uop_s1.wait_check) begin
      check_port_s2  <= uop_s1.port;
      check_entry_s2 <= list_read_data[uop_s1.port];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      stage_s2.uop             <= uop_s1;
      stage_s2.target_calendar <= target_calendar_s1;
      stage_s2.target          <= state_pipe_tenant_s1[target_calendar_s1];
      stage_s2.allocated       <= pck_cal_tcont_has[uop_s1.port][uop_s1.node];
    end
  end

  // ===========================================================================
  // Stage 2: node data and the position of the key against the base
  // ===========================================================================

  typedef struct packed {
    uop_t       uop;
    cal_sel_e   target_calendar;
    cal_state_t target;
    node_info_t info;
    link_t      prev;
    link_t      next;
    tag_t       key;
    logic       behind;
    logic       same_span;
    logic       same_block;
    logic       due;
    logic       allocated;
  } stage3_t;

  node_info_t              info_s2;
  link_t                   prev_s2;
  link_t                   next_s2;
  tag_t                    key_s2;
  logic       [BASE_W-1:0] distance_s2;
  logic                    same_span_s2;
  logic                    same_block_s2;
  logic                    valid_s3;
  stage3_t                 stage_s3;

  assign info_s2 = node_info_t'(info_read_data[stage_s2.uop.port]);
  assign prev_s2 = link_t'(prev_read_data[stage_s2.uop.port]);
  assign next_s2 = link_t'(next_read_data[stage_s2.uop.port]);

  always_comb begin
    unique case (stage_s2.uop.kind)
      UOP_INSERT: begin
        key_s2 =
            filed_key(stage_s2.target_calendar, stage_s2.uop.key_start, stage_s2.uop.key_finish);
      end
      UOP_MOVE: key_s2 = info_s2.key_finish;
      default:  key_s2 = filed_key(stage_s2.uop.calendar, info_s2.key_start, info_s2.key_finish);
    endcase
  end

  // The base has no low bits, so only the upper halves are subtracted.
  assign distance_s2   = key_s2[TAG_W-1:BUCKET_SHIFT] - stage_s2.target.base;
  assign same_span_s2  = key_s2[TAG_W-1:SPAN_SHIFT] == stage_s2.target.base[BASE_W-1:SPAN_LSB];
  assign same_block_s2 = key_s2[TAG_W-1:BLOCK_SHIFT] == stage_s2.target.base[BASE_W-1:BLOCK_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  list_entry_t check_entry_s3;

  always_ff @(posedge clk) begin
    if (check_valid_s2) begin
      check_entry_s3 <= check_entry_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      stage_s3.uop             <= stage_s2.uop;
      stage_s3.target_calendar <= stage_s2.target_calendar;
      stage_s3.target          <= stage_s2.target;
      stage_s3.info            <= stage_s2.uop.node_valid ? info_s2 : '0;
      stage_s3.prev            <= prev_s2;
      stage_s3.next            <= next_s2;
      stage_s3.key             <= key_s2;
      stage_s3.behind          <= distance_s2[BASE_W-1];
      stage_s3.same_span       <= same_span_s2;
      stage_s3.same_block      <= same_block_s2;
      stage_s3.due             <= tag_le(info_s2.key_start, stage_s2.uop.vtime);
      stage_s3.allocated       <= stage_s2.allocated;
    end
  end

  // ===========================================================================
  // Stage 3: unlink, target list
  // ===========================================================================

  uop_t                             uop_s3;
  node_info_t                       check_info_s3;
  logic                             check_due_s3;
  logic                             unlink_s3;
  logic                             remove_s3;
  logic                             insert_s3;
  logic                             emptied_s3;
  logic                             same_calendar_s3;
  logic                             keep_s3;
  logic                             old_emptied_s3;
  list_mask_t                       old_mask_s3;
  cal_state_t                       target_after_s3;
  logic                             calendar_empty_s3;
  list_t                            bucket_list_s3;
  list_t                            span_list_s3;
  list_t                            block_list_s3;
  list_t                            target_list_s3;
  logic                             target_occupied_s3;
  logic           [   TENANT_W-1:0] old_tenant_s3;
  list_t                            old_list_s3;
  cal_sel_e                         old_calendar_s3;
  logic                             same_list_s3;
  logic                             merge_s3;
  logic                             rewrite_old_s3;
  logic           [LIST_ADDR_W-1:0] old_list_address_s3;
  link_stage_t                      stage_s4_next;
  logic                             valid_s4;
  link_stage_t                      stage_s4;
  logic                             ready_empty_s3;
  logic                             move_taken_s3;
  logic           [    TCONT_W-1:0] check_node_s3;
  link_t                            check_next_s3;
  tag_t                             check_key_s3;
  logic           [     BASE_W-1:0] check_distance_s3;
  list_t                            check_list_s3;
  logic                             check_occupied_s3;
  link_stage_t                      check_move_s3;
  logic                             aside_s3;
  select_update_t                   pipe_plan_select_s3;

  assign uop_s3 = stage_s3.uop;
  assign old_tenant_s3 = stage_s3.info.tenant;
  assign old_calendar_s3 = stage_s3.info.calendar;
  assign old_list_s3 = stage_s3.info.list;

  // The first wait entry moves when its key is due, or when the ready calendar
  // is empty and the request allows the virtual time to rise to that key.
  assign ready_empty_s3 = !calendar_occupied(stage_s3.target);
  assign move_taken_s3 = (uop_s3.kind == UOP_MOVE) &&
      (stage_s3.due || (uop_s3.may_raise && ready_empty_s3));

  // A checked wait entry that is due turns the pop or empty answer into the
  // move of that entry. Both forms are built here and the choice is
  // registered into stage 4, so no RAM enable of stages 0 to 3 waits for the
  // key comparison.
  assign check_info_s3 = node_info_t'(info_read_data[uop_s3.port]);
  assign check_due_s3 = valid_s3 && uop_s3.wait_check && tag_le(
      check_info_s3.key_start, uop_s3.vtime
  );

  // A pop of a select made with the budget spent sets aside an entry that
  // holds no allocation, and the select starts again in the next turn.
  assign aside_s3 = valid_s3 && (uop_s3.kind == UOP_POP) && uop_s3.spent && !check_due_s3 &&
      !stage_s3.allocated;

  // A reinsert into the calendar whose late list holds the node leaves it in
  // place, so that a pass update cannot push an owed T-CONT back.
  assign keep_s3 = valid_s3 && (uop_s3.kind == UOP_INSERT) && stage_s3.info.linked &&
      same_calendar_s3 && (old_list_s3.kind == LIST_LATE);

  assign unlink_s3 = valid_s3 && !keep_s3 && (
      (((uop_s3.kind == UOP_INSERT) || (uop_s3.kind == UOP_REMOVE)) && stage_s3.info.linked) ||
      move_taken_s3 || (uop_s3.kind == UOP_POP) || (uop_s3.kind == UOP_WALK));
  assign remove_s3 = unlink_s3 && !check_due_s3;

  assign insert_s3 = valid_s3 && !keep_s3 &&
      ((uop_s3.kind == UOP_INSERT) || move_taken_s3 || (uop_s3.kind == UOP_WALK));

  assign emptied_s3 = unlink_s3 && !stage_s3.prev.valid && !stage_s3.next.valid;

  // Target calendar as it stands after the removal
  assign same_calendar_s3 = (old_tenant_s3 == uop_s3.tenant) &&
      (old_calendar_s3 == stage_s3.target_calendar);

  // Lists of the target calendar once the node has left its own
  assign old_emptied_s3 = emptied_s3 && same_calendar_s3;

  assign old_mask_s3 = old_emptied_s3 ? list_mask(old_list_s3) : '0;

  always_comb begin
    target_after_s3        = stage_s3.target;
    target_after_s3.map    = stage_s3.target.map & ~old_mask_s3.map;
    target_after_s3.spans  = stage_s3.target.spans & ~old_mask_s3.spans;
    target_after_s3.blocks = stage_s3.target.blocks & ~old_mask_s3.blocks;
    target_after_s3.late   = stage_s3.target.late && !old_mask_s3.late;
  end

  assign calendar_empty_s3 = !calendar_occupied(target_after_s3);

  assign bucket_list_s3 = '{
          kind: LIST_BUCKET,
          index: LIST_IDX_W'(stage_s3.key[BUCKET_SHIFT+:BUCKET_IDX_W])
      };
  assign span_list_s3 = '{
          kind: LIST_SPAN,
          index: LIST_IDX_W'(stage_s3.key[SPAN_SHIFT+:SPAN_IDX_W])
      };
  assign block_list_s3 = '{
          kind: LIST_BLOCK,
          index: LIST_IDX_W'(stage_s3.key[BLOCK_SHIFT+:BLOCK_IDX_W])
      };

  // Filing by the position of the key against the base
  always_comb begin
    if (uop_s3.late || keep_s3) begin
      target_list_s3 = LATE_LIST;
    end else if (calendar_empty_s3) begin
      target_list_s3 = bucket_list_s3;
    end else if (stage_s3.behind) begin
      target_list_s3 = LATE_LIST;
    end else if (stage_s3.same_span) begin
      target_list_s3 = bucket_list_s3;
    end else if (stage_s3.same_block) begin
      target_list_s3 = span_list_s3;
    end else begin
      target_list_s3 = block_list_s3;
    end
  end

  always_comb begin
    unique case (target_list_s3.kind)
      LIST_SPAN: begin
        target_occupied_s3 = target_after_s3.spans[target_list_s3.index[SPAN_IDX_W-1:0]];
      end
      LIST_BLOCK: begin
        target_occupied_s3 = target_after_s3.blocks[target_list_s3.index[BLOCK_IDX_W-1:0]];
      end
      LIST_LATE: target_occupied_s3 = target_after_s3.late;
      default: begin
        target_occupied_s3 = !calendar_empty_s3 &&
            target_after_s3.map[target_list_s3.index[BUCKET_IDX_W-1:0]];
      end
    endcase
  end

  assign old_list_address_s3 = list_address(old_tenant_s3, old_calendar_s3, old_list_s3);

  // A move within one list folds into the append, so the old list word is
  // rewritten only when the node leaves its list from one of its ends. The
  // target word is read in cycle 4, before a rewrite of the old word could
  // land in cycle 5, so the merge takes the old ends from the node's links.
  assign same_list_s3 = same_calendar_s3 && (old_list_s3 == target_list_s3);
  assign merge_s3 = unlink_s3 && insert_s3 && same_list_s3;
  assign rewrite_old_s3 = unlink_s3 && !emptied_s3 && !merge_s3 &&
      (!stage_s3.prev.valid || !stage_s3.next.valid);

  // Walk cursor, walk start, raised virtual time and the end of wait moves
  always_comb begin
    pipe_plan_select_s3               = '0;
    pipe_plan_select_s3.valid         = valid_s3;
    pipe_plan_select_s3.port          = uop_s3.port;
    pipe_plan_select_s3.walk_calendar = uop_s3.calendar;
    pipe_plan_select_s3.vtime         = stage_s3.info.key_start;
    unique case (uop_s3.kind)
      UOP_WALK: begin
        pipe_plan_select_s3.walk_write  = 1'b1;
        pipe_plan_select_s3.walk_active = stage_s3.next.valid;
        pipe_plan_select_s3.cursor      = stage_s3.next.index;
      end
      UOP_NORMALIZE: begin
        pipe_plan_select_s3.walk_write  = 1'b1;
        pipe_plan_select_s3.walk_active = uop_s3.node_valid;
        pipe_plan_select_s3.cursor      = uop_s3.node;
      end
      UOP_MOVE: begin
        pipe_plan_select_s3.vtime_write = move_taken_s3 && !stage_s3.due;
        pipe_plan_select_s3.wait_done   = !move_taken_s3;
      end
      UOP_POP: begin
        pipe_plan_select_s3.finish    = (uop_s3.wait_check || uop_s3.spent) && !check_due_s3 &&
            !aside_s3;
        pipe_plan_select_s3.restart = aside_s3;
      end
      UOP_EMPTY: begin
        pipe_plan_select_s3.finish    = uop_s3.wait_check && !check_due_s3;
      end
      default: begin
      end
    endcase
  end

  // Next stage and the response
  always_comb begin
    stage_s4_next = '0;
    stage_s4_next.port = uop_s3.port;
    stage_s4_next.node = uop_s3.node;
    stage_s4_next.remove = remove_s3;
    stage_s4_next.late_unlink = uop_s3.wait_check;
    stage_s4_next.insert = insert_s3;
    stage_s4_next.emptied = emptied_s3;
    stage_s4_next.was_head = !stage_s3.prev.valid;
    stage_s4_next.was_tail = !stage_s3.next.valid;
    stage_s4_next.prev_index = stage_s3.prev.index;
    stage_s4_next.next_index = stage_s3.next.index;
    stage_s4_next.merge = merge_s3;
    stage_s4_next.prepend = uop_s3.late;
    stage_s4_next.keep = keep_s3;
    stage_s4_next.rewrite_old = rewrite_old_s3 && !check_due_s3;
    stage_s4_next.old_tenant = old_tenant_s3;
    stage_s4_next.old_calendar = old_calendar_s3;
    stage_s4_next.old_list = old_list_s3;
    stage_s4_next.target_tenant = uop_s3.tenant;
    stage_s4_next.target_calendar = stage_s3.target_calendar;
    stage_s4_next.target_list = target_list_s3;
    stage_s4_next.target_occupied = target_occupied_s3;
    stage_s4_next.base_write = (insert_s3 && calendar_empty_s3) || (uop_s3.kind == UOP_NORMALIZE);
    stage_s4_next.base                = (uop_s3.kind == UOP_NORMALIZE) ? uop_s3.base :
        stage_s3.key[TAG_W-1:BUCKET_SHIFT];
    stage_s4_next.rebase = uop_s3.from_map && !check_due_s3 &&
        ((uop_s3.kind == UOP_MOVE) || (uop_s3.kind == UOP_POP));
    stage_s4_next.rebase_calendar = uop_s3.calendar;
    stage_s4_next.rebase_base = uop_s3.base;
    stage_s4_next.info.linked = insert_s3 || keep_s3;
    stage_s4_next.info.tenant = uop_s3.tenant;
    stage_s4_next.info.calendar = stage_s3.target_calendar;
    stage_s4_next.info.list = target_list_s3;
    stage_s4_next.info.key_start      = (uop_s3.kind == UOP_INSERT) ? uop_s3.key_start :
        stage_s3.info.key_start;
    stage_s4_next.info.key_finish     = (uop_s3.kind == UOP_INSERT) ? uop_s3.key_finish :
        stage_s3.info.key_finish;

    stage_s4_next.respond             = ((uop_s3.kind == UOP_INSERT) ||
        (uop_s3.kind == UOP_REMOVE) || (uop_s3.kind == UOP_POP) || (uop_s3.kind == UOP_EMPTY)) &&
        !check_due_s3;
    stage_s4_next.response.op = uop_s3.op;
    stage_s4_next.response.port = uop_s3.port;
    stage_s4_next.response.tenant = uop_s3.tenant;
    stage_s4_next.response.tcont = uop_s3.node;
    stage_s4_next.response.key_start = uop_s3.key_start;
    stage_s4_next.response.key_finish = uop_s3.key_finish;
    stage_s4_next.response.vtime = uop_s3.vtime;
    unique case (uop_s3.kind)
      UOP_INSERT: stage_s4_next.response.found = stage_s3.info.linked;
      UOP_REMOVE: begin
        stage_s4_next.response.found = stage_s3.info.linked;
        if (stage_s3.info.linked) begin
          stage_s4_next.response.tenant     = old_tenant_s3;
          stage_s4_next.response.key_start  = stage_s3.info.key_start;
          stage_s4_next.response.key_finish = stage_s3.info.key_finish;
        end
      end
      UOP_POP: begin
        stage_s4_next.response.found      = 1'b1;
        stage_s4_next.response.key_start  = stage_s3.info.key_start;
        stage_s4_next.response.key_finish = stage_s3.info.key_finish;
        stage_s4_next.response.aside      = aside_s3;
        stage_s4_next.response.has        = stage_s3.allocated;
      end
      default: begin
        stage_s4_next.response.found      = 1'b0;
        stage_s4_next.response.tcont      = '0;
        stage_s4_next.response.key_start  = '0;
        stage_s4_next.response.key_finish = '0;
      end
    endcase
  end

  // ===========================================================================
  // Stage 3: move of a due checked wait entry
  // ===========================================================================

  // The checked entry heads the first wait list, whose word was read in the
  // issue cycle and whose first list needs no base move. It is filed by its
  // finish key against the ready registers read in stage 1, which the step
  // leaves unchanged in this form.
  assign check_node_s3 = check_entry_s3.head;
  assign check_next_s3 = link_t'(next_read_data[uop_s3.port]);
  assign check_key_s3 = filed_key(CAL_SEL_READY, check_info_s3.key_start,
                                  check_info_s3.key_finish);
  assign check_distance_s3 = check_key_s3[TAG_W-1:BUCKET_SHIFT] - stage_s3.target.base;

  always_comb begin
    if (ready_empty_s3) begin
      check_list_s3 = '{kind: LIST_BUCKET,
                        index: LIST_IDX_W'(check_key_s3[BUCKET_SHIFT+:BUCKET_IDX_W])};
    end else if (check_distance_s3[BASE_W-1]) begin
      check_list_s3 = LATE_LIST;
    end else if (check_key_s3[TAG_W-1:SPAN_SHIFT] ==
                 stage_s3.target.base[BASE_W-1:SPAN_LSB]) begin
      check_list_s3 = '{kind: LIST_BUCKET,
                        index: LIST_IDX_W'(check_key_s3[BUCKET_SHIFT+:BUCKET_IDX_W])};
    end else if (check_key_s3[TAG_W-1:BLOCK_SHIFT] ==
                 stage_s3.target.base[BASE_W-1:BLOCK_LSB]) begin
      check_list_s3 = '{kind: LIST_SPAN, index: LIST_IDX_W'(check_key_s3[SPAN_SHIFT+:SPAN_IDX_W])};
    end else begin
      check_list_s3 = '{kind: LIST_BLOCK,
                        index: LIST_IDX_W'(check_key_s3[BLOCK_SHIFT+:BLOCK_IDX_W])};
    end
  end

  always_comb begin
    unique case (check_list_s3.kind)
      LIST_SPAN:  check_occupied_s3 = stage_s3.target.spans[check_list_s3.index[SPAN_IDX_W-1:0]];
      LIST_BLOCK: check_occupied_s3 = stage_s3.target.blocks[check_list_s3.index[BLOCK_IDX_W-1:0]];
      LIST_LATE:  check_occupied_s3 = stage_s3.target.late;
      default: begin
        check_occupied_s3 = !ready_empty_s3 &&
            stage_s3.target.map[check_list_s3.index[BUCKET_IDX_W-1:0]];
      end
    endcase
  end

  always_comb begin
    check_move_s3                 = '0;
    check_move_s3.port            = uop_s3.port;
    check_move_s3.node            = check_node_s3;
    check_move_s3.remove          = 1'b1;
    check_move_s3.late_unlink     = 1'b1;
    check_move_s3.insert          = 1'b1;
    check_move_s3.emptied         = !check_next_s3.valid;
    check_move_s3.was_head        = 1'b1;
    check_move_s3.was_tail        = !check_next_s3.valid;
    check_move_s3.next_index      = check_next_s3.index;
    check_move_s3.rewrite_old     = check_next_s3.valid;
    check_move_s3.old_held        = 1'b1;
    check_move_s3.old_entry       = check_entry_s3;
    check_move_s3.old_tenant      = check_info_s3.tenant;
    check_move_s3.old_calendar    = check_info_s3.calendar;
    check_move_s3.old_list        = check_info_s3.list;
    check_move_s3.target_tenant   = uop_s3.tenant;
    check_move_s3.target_calendar = CAL_SEL_READY;
    check_move_s3.target_list     = check_list_s3;
    check_move_s3.target_occupied = check_occupied_s3;
    check_move_s3.base_write      = ready_empty_s3;
    check_move_s3.base            = check_key_s3[TAG_W-1:BUCKET_SHIFT];
    check_move_s3.rebase_calendar = CAL_SEL_WAIT;
    check_move_s3.info            = '{
        linked: 1'b1,
        tenant: uop_s3.tenant,
        calendar: CAL_SEL_READY,
        list: check_list_s3,
        key_start: check_info_s3.key_start,
        key_finish: check_info_s3.key_finish
    };
  end

  logic unused_check_s3;
  assign unused_check_s3 = ^{uop_s3.wait_list, check_info_s3.linked,
                            check_key_s3[BUCKET_SHIFT-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      stage_s4 <= check_due_s3 ? check_move_s3 : stage_s4_next;
    end
  end

  // ===========================================================================
  // Stages 4 to 7: list words, node links, response
  // ===========================================================================

  state_update_t pipe_state_update_s4;
  list_access_t  link_list_access_s4;
  link_access_t  link_next_access_s4;
  link_access_t  link_prev_access_s4;
  list_access_t  link_list_access_s5;
  list_access_t  link_list_access_s6;
  link_access_t  link_next_access_s6;
  link_access_t  link_prev_access_s6;
  info_access_t  link_info_access_s6;

  ccd_calendar_link u_link (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_link_valid_s4  (valid_s4),
      .pipe_link_stage_s4  (stage_s4),
      .list_link_read_data (list_read_data),
      .link_state_update_s4(pipe_state_update_s4),
      .link_list_access_s4 (link_list_access_s4),
      .link_next_access_s4 (link_next_access_s4),
      .link_prev_access_s4 (link_prev_access_s4),
      .link_list_access_s5 (link_list_access_s5),
      .link_list_access_s6 (link_list_access_s6),
      .link_next_access_s6 (link_next_access_s6),
      .link_prev_access_s6 (link_prev_access_s6),
      .link_info_access_s6 (link_info_access_s6),
      .cal_tcs_resp_valid  (cal_tcs_resp_valid),
      .cal_tcs_resp        (cal_tcs_resp)
  );

  // ===========================================================================
  // RAM clients
  // ===========================================================================

  // Slot plan. Stage sN runs in cycle N after the issue cycle of its port,
  // and each RAM bank belongs to one port. The planner stages L1 to L3 of the
  // next select step run in cycles 5 to 7 of the turn before it. A select
  // at the head of its port queue by cycle 5 on an idle port is planned there
  // too, and its first step takes the place of the start.
  //
  //   RAM   cycle 0   cycle 1   cycle 2   cycle 3       cycle 4       cycle 5    cycle 6       cycle 7
  //   info            read n    read W                                           write n
  //   prev            read n              write X.prev  (X.prev)                 write n.prev
  //   next            read n    read W    write P.next  write n.next             write T.next
  //   list  read W                        read old      read new      write old  write new     read (L3)
  //
  // n is the node of the turn and P and X its neighbours before it is
  // unlinked. A filing appends n behind the old tail T. A late insert is its
  // mirror and puts n ahead of the old head H, writing n.prev in cycle 4 and
  // n.next and H.prev in cycle 6. A reinsert that keeps its place in a late
  // list writes n's entry alone. The old list word is read and written only
  // when n leaves its list from one end without emptying it. A pop or empty
  // answer that checks the first wait entry W reads the word of the first
  // wait list in cycle 0 and W's entry and next link in cycle 2, and unlinks
  // in cycle 4. When W is due, n becomes W from cycle 4 on, and the old word
  // written in cycle 5 is the one read in cycle 0.
  // Calendar registers are written at the end of cycle 4 and read in cycle 1
  // and L1.

  logic                   plan_list_enable_l3;
  logic [     PORT_W-1:0] plan_list_port_l3;
  logic [LIST_ADDR_W-1:0] plan_list_address_l3;

  always_comb begin
    info_access = '0;
    prev_access = '0;
    next_access = '0;
    list_access = '0;

    // Issue cycle head of the first wait list for a checking step
    list_access[5] = '{
        step_issue_s0 && plan_issue_uop_s0.wait_check,
        1'b0,
        plan_issue_uop_s0.port,
        list_address(plan_issue_uop_s0.tenant, CAL_SEL_WAIT, plan_issue_uop_s0.wait_list),
        '0
    };

    // Stage 1 reads
    info_access[0] = '{node_read_s1, 1'b0, uop_s1.port, uop_s1.node, '0};
    prev_access[0] = '{node_read_s1, 1'b0, uop_s1.port, uop_s1.node, '0};
    next_access[0] = '{node_read_s1, 1'b0, uop_s1.port, uop_s1.node, '0};

    // Stage 2 entry and next link of the checked wait entry
    info_access[2] = '{check_valid_s2, 1'b0, check_port_s2, check_entry_s2.head, '0};
    next_access[4] = '{check_valid_s2, 1'b0, check_port_s2, check_entry_s2.head, '0};

    // Stage 3 unlink, at stage 4 for a checking step
    prev_access[1] = '{
        unlink_s3 && !uop_s3.wait_check && stage_s3.next.valid,
        1'b1,
        uop_s3.port,
        stage_s3.next.index,
        stage_s3.prev
    };
    next_access[1] = '{
        unlink_s3 && !uop_s3.wait_check && stage_s3.prev.valid,
        1'b1,
        uop_s3.port,
        stage_s3.prev.index,
        stage_s3.next
    };
    list_access[0] = '{rewrite_old_s3, 1'b0, uop_s3.port, old_list_address_s3, '0};

    // Stage 4 unlink of a checking pop
    prev_access[3] = '{
        valid_s4 && stage_s4.remove && stage_s4.late_unlink && !stage_s4.was_tail,
        1'b1,
        stage_s4.port,
        stage_s4.next_index,
        '{!stage_s4.was_head, stage_s4.prev_index}
    };

    // Stages 4 to 7 list words and links
    next_access[2] = link_next_access_s4;
    prev_access[4] = link_prev_access_s4;
    list_access[1] = link_list_access_s4;
    list_access[2] = link_list_access_s5;
    list_access[3] = link_list_access_s6;
    next_access[3] = link_next_access_s6;
    prev_access[2] = link_prev_access_s6;
    info_access[1] = link_info_access_s6;

    // Planner head read
    list_access[4] = '{plan_list_enable_l3, 1'b0, plan_list_port_l3, plan_list_address_l3, '0};
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  ccd_calendar_memory u_memory (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_memory_write_s0  (init_active),
      .init_memory_address_s0(init_address),
      .pipe_info_access_s0   (info_access),
      .pipe_prev_access_s0   (prev_access),
      .pipe_next_access_s0   (next_access),
      .pipe_list_access_s0   (list_access),
      .info_pipe_read_data_s1(info_read_data),
      .prev_pipe_read_data_s1(prev_read_data),
      .next_pipe_read_data_s1(next_read_data),
      .list_pipe_read_data_s1(list_read_data)
  );

  // ===========================================================================
  // Calendar registers and planner
  // ===========================================================================

  logic          [  PORT_W-1:0] plan_state_port_l1;
  logic          [TENANT_W-1:0] plan_state_tenant_l1;
  logic          [TENANT_W-1:0] plan_state_held_tenant_l1;
  tenant_state_t                state_plan_tenant_l1;
  tenant_state_t                state_plan_held_l1;

  ccd_calendar_state u_state (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_state_port_s1       (uop_s1.port),
      .pipe_state_tenant_s1     (uop_s1.tenant),
      .state_pipe_tenant_s1     (state_pipe_tenant_s1),
      .plan_state_port_l1       (plan_state_port_l1),
      .plan_state_tenant_l1     (plan_state_tenant_l1),
      .plan_state_held_tenant_l1(plan_state_held_tenant_l1),
      .state_plan_tenant_l1     (state_plan_tenant_l1),
      .state_plan_held_l1       (state_plan_held_l1),
      .pipe_state_update_s4     (pipe_state_update_s4),
      .cal_tcs_occupied         (cal_tcs_occupied)
  );

  ccd_calendar_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .seq_wheel_port(seq_wheel_port),
      .issue_plan_start_s0(request_issue_s0 && (request_s0.request.op == CAL_SELECT)),
      .issue_plan_finish_s0  (step_issue_s0 && !plan_issue_uop_s0.wait_check &&
                              (((plan_issue_uop_s0.kind == UOP_POP) &&
                                !plan_issue_uop_s0.spent) ||
                               (plan_issue_uop_s0.kind == UOP_EMPTY))),
      .issue_plan_tenant_s0(request_s0.request.tenant),
      .issue_plan_vtime_s0(request_s0.request.vtime),
      .issue_plan_may_raise_s0(request_s0.may_raise),
      .issue_plan_spent_s0(request_s0.request.spent),
      .issue_plan_held_valid(issue_plan_held_valid),
      .issue_plan_held(issue_plan_held),
      .pipe_plan_select_s3(pipe_plan_select_s3),
      .plan_state_port_l1(plan_state_port_l1),
      .plan_state_tenant_l1(plan_state_tenant_l1),
      .plan_state_held_tenant_l1(plan_state_held_tenant_l1),
      .state_plan_tenant_l1(state_plan_tenant_l1),
      .state_plan_held_l1(state_plan_held_l1),
      .plan_list_enable_l3(plan_list_enable_l3),
      .plan_list_port_l3(plan_list_port_l3),
      .plan_list_address_l3(plan_list_address_l3),
      .plan_issue_busy(plan_issue_busy),
      .plan_issue_valid_s0(plan_issue_valid_s0),
      .plan_issue_early_s0(plan_issue_early_s0),
      .plan_issue_head_read_s0(plan_issue_head_read_s0),
      .plan_issue_uop_s0(plan_issue_uop_s0)
  );

endmodule
