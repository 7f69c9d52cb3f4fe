// =============================================================================
// ccd_calendar_link.sv
// List words and node links of stages 4 to 7
// =============================================================================

module ccd_calendar_link
  import ccd_pkg::*;
  import ccd_calendar_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      pipe_link_valid_s4,
    input  link_stage_t               pipe_link_stage_s4,
    input  list_entry_t   [PORTS-1:0] list_link_read_data,
    output state_update_t             link_state_update_s4,
    output list_access_t              link_list_access_s4,
    output link_access_t              link_next_access_s4,
    output link_access_t              link_prev_access_s4,
    output list_access_t              link_list_access_s5,
    output list_access_t              link_list_access_s6,
    output link_access_t              link_next_access_s6,
    output link_access_t              link_prev_access_s6,
    output info_access_t              link_info_access_s6,
    output logic                      cal_tcs_resp_valid,
    output cal_resp_t                 cal_tcs_resp
);

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [TCONT_W-1:0] node;
    logic               remove;
    logic               insert;
    logic               prepend;
    logic               keep;
    node_info_t         info;
    logic               respond;
    cal_resp_t          response;
  } stage6_t;

  typedef struct packed {
    stage6_t                link;
    logic                   was_head;
    logic                   was_tail;
    logic [TCONT_W-1:0]     prev_index;
    logic [TCONT_W-1:0]     next_index;
    logic                   merge;
    logic                   rewrite_old;
    logic [LIST_ADDR_W-1:0] old_address;
    list_entry_t            old_entry;
    logic [TENANT_W-1:0]    target_tenant;
    cal_sel_e               target_calendar;
    list_t                  target_list;
    logic                   target_occupied;
  } stage5_t;

  // ===========================================================================
  // Stage 4: calendar registers, target list read
  // ===========================================================================

  logic    [LIST_ADDR_W-1:0] target_list_address_s4;
  logic                      append_s4;
  logic                      end_write_s4;
  logic                      head_write_s4;
  logic                      valid_s5;
  stage5_t                   stage_s5;

  assign target_list_address_s4 = list_address(
      pipe_link_stage_s4.target_tenant,
      pipe_link_stage_s4.target_calendar,
      pipe_link_stage_s4.target_list
  );
  assign append_s4 = pipe_link_stage_s4.insert && pipe_link_stage_s4.target_occupied;

  // The late unlink of a checking step is a client of the top level
  logic unused_late_s4;
  assign unused_late_s4 = pipe_link_stage_s4.late_unlink;

  // The node ends its new list, or heads it for a late insert
  assign end_write_s4 = pipe_link_valid_s4 && pipe_link_stage_s4.insert &&
      !pipe_link_stage_s4.prepend;
  assign head_write_s4 = pipe_link_valid_s4 && pipe_link_stage_s4.insert &&
      pipe_link_stage_s4.prepend;

  always_comb begin
    link_state_update_s4                 = '0;
    link_state_update_s4.valid           = pipe_link_valid_s4;
    link_state_update_s4.port            = pipe_link_stage_s4.port;
    link_state_update_s4.clear           = pipe_link_stage_s4.remove && pipe_link_stage_s4.emptied;
    link_state_update_s4.clear_tenant    = pipe_link_stage_s4.old_tenant;
    link_state_update_s4.clear_calendar  = pipe_link_stage_s4.old_calendar;
    link_state_update_s4.clear_list      = pipe_link_stage_s4.old_list;
    link_state_update_s4.set             = pipe_link_stage_s4.insert;
    link_state_update_s4.base_write      = pipe_link_stage_s4.base_write;
    link_state_update_s4.target_tenant   = pipe_link_stage_s4.target_tenant;
    link_state_update_s4.target_calendar = pipe_link_stage_s4.target_calendar;
    link_state_update_s4.target_list     = pipe_link_stage_s4.target_list;
    link_state_update_s4.target_base     = pipe_link_stage_s4.base;
    link_state_update_s4.rebase          = pipe_link_stage_s4.rebase;
    link_state_update_s4.rebase_calendar = pipe_link_stage_s4.rebase_calendar;
    link_state_update_s4.rebase_base     = pipe_link_stage_s4.rebase_base;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= pipe_link_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_link_valid_s4) begin
      stage_s5.link.port <= pipe_link_stage_s4.port;
      stage_s5.link.node <= pipe_link_stage_s4.node;
      stage_s5.link.remove <= pipe_link_stage_s4.remove;
      stage_s5.link.insert <= pipe_link_stage_s4.insert;
      stage_s5.link.prepend <= pipe_link_stage_s4.prepend;
      stage_s5.link.keep <= pipe_link_stage_s4.keep;
      stage_s5.link.info <= pipe_link_stage_s4.info;
      stage_s5.link.respond <= pipe_link_stage_s4.respond;
      stage_s5.link.response <= pipe_link_stage_s4.response;
      stage_s5.was_head <= pipe_link_stage_s4.was_head;
      stage_s5.was_tail <= pipe_link_stage_s4.was_tail;
      stage_s5.prev_index <= pipe_link_stage_s4.prev_index;
      stage_s5.next_index <= pipe_link_stage_s4.next_index;
      stage_s5.merge <= pipe_link_stage_s4.merge;
      stage_s5.rewrite_old <= pipe_link_stage_s4.rewrite_old;
      stage_s5.old_address <= list_address(
          pipe_link_stage_s4.old_tenant,
          pipe_link_stage_s4.old_calendar,
          pipe_link_stage_s4.old_list
      );
      stage_s5.old_entry <= pipe_link_stage_s4.old_held ? pipe_link_stage_s4.old_entry :
          list_link_read_data[pipe_link_stage_s4.port];
      stage_s5.target_tenant <= pipe_link_stage_s4.target_tenant;
      stage_s5.target_calendar <= pipe_link_stage_s4.target_calendar;
      stage_s5.target_list <= pipe_link_stage_s4.target_list;
      stage_s5.target_occupied <= pipe_link_stage_s4.target_occupied;
    end
  end

  // ===========================================================================
  // Stage 5: old list word, neighbour in the target list
  // ===========================================================================

  list_entry_t                   target_entry_s5;
  list_entry_t                   old_entry_after_s5;
  logic        [    TCONT_W-1:0] target_head_s5;
  logic        [    TCONT_W-1:0] target_tail_s5;
  link_t                         neighbour_s5;
  list_entry_t                   new_entry_s5;
  link_t                         neighbour_s6;
  list_entry_t                   new_entry_s6;
  logic        [LIST_ADDR_W-1:0] target_list_address_s6;
  logic                          valid_s6;
  stage6_t                       stage_s6;

  assign target_entry_s5 = list_link_read_data[stage_s5.link.port];

  assign old_entry_after_s5.head = stage_s5.was_head ? stage_s5.next_index :
      stage_s5.old_entry.head;
  assign old_entry_after_s5.tail = stage_s5.was_tail ? stage_s5.prev_index :
      stage_s5.old_entry.tail;

  // The target word was read before the unlink of a move within one list.
  assign target_head_s5 = (stage_s5.merge && stage_s5.was_head) ? stage_s5.next_index :
      target_entry_s5.head;
  assign target_tail_s5 = (stage_s5.merge && stage_s5.was_tail) ? stage_s5.prev_index :
      target_entry_s5.tail;

  // New list word and the entry that the node is linked to, the old tail or
  // for a late insert the old head
  always_comb begin
    neighbour_s5.valid = stage_s5.link.insert && stage_s5.target_occupied;
    new_entry_s5.head  = stage_s5.link.node;
    new_entry_s5.tail  = stage_s5.link.node;
    if (stage_s5.link.prepend) begin
      neighbour_s5.index = target_head_s5;
      if (stage_s5.target_occupied) new_entry_s5.tail = target_tail_s5;
    end else begin
      neighbour_s5.index = target_tail_s5;
      if (stage_s5.target_occupied) new_entry_s5.head = target_head_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      stage_s6 <= stage_s5.link;
      neighbour_s6 <= neighbour_s5;
      new_entry_s6 <= new_entry_s5;
      target_list_address_s6 <= list_address(
          stage_s5.target_tenant, stage_s5.target_calendar, stage_s5.target_list
      );
    end
  end

  // ===========================================================================
  // Stage 6: link the node, response
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_tcs_resp_valid <= 1'b0;
    end else begin
      cal_tcs_resp_valid <= valid_s6 && stage_s6.respond;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_tcs_resp <= '0;
    end else if (valid_s6 && stage_s6.respond) begin
      cal_tcs_resp <= stage_s6.response;
    end
  end

  // ===========================================================================
  // RAM clients
  // ===========================================================================

  // Stage 4 end of list, target list read
  assign link_next_access_s4 = '{
          end_write_s4,
          1'b1,
          pipe_link_stage_s4.port,
          pipe_link_stage_s4.node,
          '0
      };
  assign link_prev_access_s4 = '{
          head_write_s4,
          1'b1,
          pipe_link_stage_s4.port,
          pipe_link_stage_s4.node,
          '0
      };
  assign link_list_access_s4 = '{
          pipe_link_valid_s4 && append_s4,
          1'b0,
          pipe_link_stage_s4.port,
          target_list_address_s4,
          '0
      };

  // Stage 5 old list word
  assign link_list_access_s5 = '{
          valid_s5 && stage_s5.rewrite_old,
          1'b1,
          stage_s5.link.port,
          stage_s5.old_address,
          old_entry_after_s5
      };

  // Stage 6 target list word, links to the neighbour, node entry. A late
  // insert swaps the roles of the two link banks.
  link_access_t node_link_s6;
  link_access_t neighbour_link_s6;

  assign node_link_s6 = '{
          valid_s6 && stage_s6.insert,
          1'b1,
          stage_s6.port,
          stage_s6.node,
          neighbour_s6
      };
  assign neighbour_link_s6 = '{
          valid_s6 && neighbour_s6.valid,
          1'b1,
          stage_s6.port,
          neighbour_s6.index,
          '{1'b1, stage_s6.node}
      };

  assign link_list_access_s6 = '{
          valid_s6 && stage_s6.insert,
          1'b1,
          stage_s6.port,
          target_list_address_s6,
          new_entry_s6
      };
  assign link_next_access_s6 = stage_s6.prepend ? node_link_s6 : neighbour_link_s6;
  assign link_prev_access_s6 = stage_s6.prepend ? neighbour_link_s6 : node_link_s6;
  assign link_info_access_s6 = '{
          valid_s6 && (stage_s6.insert || stage_s6.remove || stage_s6.keep),
          1'b1,
          stage_s6.port,
          stage_s6.node,
          stage_s6.info
      };

endmodule
