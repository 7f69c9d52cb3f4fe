// =============================================================================
// ccd_cfg_large.sv
// T-CONT and ONU tables with admission sums
// =============================================================================

// Slot plan of bank p, in cycles after the wheel cycle of port p:
//
//   offset  T-CONT RAM               count RAM                 other
//   0       pass read                                          op issue, dirty scan
//   1       op read (both halves)
//   2                                                          pass ONU lookup
//   3       op write                 read first ONU
//   4                                write first, read second  GW and GN update
//   5                                write second
//   6                                                          host done
//
// Both generations of a T-CONT entry share one RAM word, so one read returns
// the shadow and the active entry and a shadow write keeps the active half.
// The pass reads the active half only and the op pipeline writes the shadow
// half only, so the two never need a bypass.
module ccd_cfg_large
  import ccd_pkg::*;
#(
    localparam int GwWidth       = 27,
    localparam int GnWidth       = TCONT_W + 1,
    localparam int OnuCountWidth = TCONT_W + 1,
    localparam int ProfileCountW = ONU_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PORT_W-1:0] seq_wheel_port,

    // Pass reads
    input  logic                       sla_cfg_tcont_req_valid,
    input  logic       [   PORT_W-1:0] sla_cfg_tcont_req_port,
    input  logic       [  TCONT_W-1:0] sla_cfg_tcont_req_index,
    output logic                       cfg_sla_tcont_rsp_valid,
    output tcont_cfg_t                 cfg_sla_tcont_rsp_entry,
    output logic       [PROFILE_W-1:0] cfg_sla_tcont_rsp_profile,

    // Host operations
    input  logic                       bank_large_op_valid,
    input  logic                       bank_large_op_write,
    input  logic                       bank_large_op_onu,
    input  logic       [   PORT_W-1:0] bank_large_op_port,
    input  logic       [  TCONT_W-1:0] bank_large_op_index,
    input  logic                       bank_large_op_active,
    input  tcont_cfg_t                 bank_large_op_tcont,
    input  logic       [PROFILE_W-1:0] bank_large_op_profile,
    output logic                       large_bank_op_done,
    output tcont_cfg_t                 large_bank_read_tcont,
    output logic       [PROFILE_W-1:0] large_bank_read_profile,

    // Generation control
    input  logic [PORTS-1:0] bank_large_flip,
    input  logic [PORTS-1:0] bank_large_discard,
    output logic [PORTS-1:0] large_bank_copy_busy,
    output logic             large_bank_init_done,

    // Admission sums of the shadow
    output logic [GwWidth-1:0] large_adm_gw[PORTS],
    output logic [GnWidth-1:0] large_adm_gn[PORTS],
    output logic [ProfileCountW-1:0] large_adm_profile_onus[PORTS][PROFILES]
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int EntryWidth = $bits(tcont_cfg_t);
  localparam int WordWidth = 2 * EntryWidth;
  localparam int GroupWidth = 32;
  localparam int GroupIndexW = $clog2(GroupWidth);
  localparam int TcontGroups = TCONTS / GroupWidth;
  localparam int OnuGroups = ONUS / GroupWidth;
  localparam int GroupW = $clog2(TcontGroups);
  localparam int WeightWidth = WORD_W + 1;
  localparam int DeltaWidth = WeightWidth + 1;
  localparam logic [WORD_W-1:0] MinGrant = WORD_W'(MIN_GRANT);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_COPY,
    WALK_REVERT_TCONT,
    WALK_REVERT_ONU
  } walk_mode_e;

  typedef enum logic [1:0] {
    OP_READ,
    OP_WRITE,
    OP_COPY,
    OP_REVERT
  } op_kind_e;

  typedef struct packed {
    logic                 valid;
    op_kind_e             kind;
    logic                 host;
    logic                 onu;
    logic [PORT_W-1:0]    port;
    logic [TCONT_W-1:0]   index;
    logic                 active;
    tcont_cfg_t           tcont;
    logic [PROFILE_W-1:0] profile;
  } op_t;

  typedef struct packed {
    logic             valid;
    logic [ONU_W-1:0] onu;
  } count_op_t;

  typedef struct packed {
    logic              valid;
    logic              host;
    logic [PORT_W-1:0] port;
  } op_tail_t;

  typedef struct packed {
    logic               valid;
    logic               host;
    logic               onu;
    logic [PORT_W-1:0]  port;
    logic [TCONT_W-1:0] index;
  } op_mid_t;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------

  // Words that a T-CONT entry adds to GW
  function automatic logic [WeightWidth-1:0] guaranteed_words(
      logic enable, logic [WORD_W-1:0] fixed, logic [WORD_W-1:0] assured);
    logic [WORD_W-1:0] assured_effective;
    assured_effective = (assured == '0) ? '0 : (assured < MinGrant) ? MinGrant : assured;
    return enable ? WeightWidth'(fixed) + WeightWidth'(assured_effective) : '0;
  endfunction

  function automatic logic is_guaranteed(logic enable, logic [WORD_W-1:0] fixed,
                                         logic [WORD_W-1:0] assured);
    return enable && (fixed != '0 || assured != '0);
  endfunction

  function automatic logic [GroupIndexW:0] first_set(logic [GroupWidth-1:0] bits);
    logic [GroupIndexW:0] result;
    result = '0;
    for (int bit_index = GroupWidth - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) begin
        result = {1'b1, GroupIndexW'(bit_index)};
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic               sweep_active_q;
  logic [TCONT_W-1:0] sweep_index_q;

  ccd_init_sweep #(
      .COUNT(TCONTS)
  ) u_init_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_active(sweep_active_q),
      .sweep_index (sweep_index_q)
  );

  assign large_bank_init_done = !sweep_active_q;

  // ---------------------------------------------------------------------------
  // Per-port state
  // ---------------------------------------------------------------------------

  logic       [        PORTS-1:0]                            active_bank_q;
  logic       [        PORTS-1:0][TCONTS-1:0]                tcont_dirty_q;
  logic       [        PORTS-1:0][  ONUS-1:0]                onu_dirty_q;
  logic       [        PORTS-1:0][  ONUS-1:0][PROFILE_W-1:0] onu_shadow_q;
  logic       [        PORTS-1:0][  ONUS-1:0][PROFILE_W-1:0] onu_active_q;
  walk_mode_e                                                walk_mode_q    [PORTS];
  logic       [       GroupW-1:0]                            walk_group_q   [PORTS];
  logic       [      GwWidth-1:0]                            gw_q           [PORTS];
  logic       [      GnWidth-1:0]                            gn_q           [PORTS];
  logic       [ProfileCountW-1:0]                            profile_onus_q [PORTS] [PROFILES];

  logic       [    WordWidth-1:0]                            ram_read_data  [PORTS];
  logic       [OnuCountWidth-1:0]                            count_read_data[PORTS];

  for (genvar port = 0; port < PORTS; port++) begin : g_sums
    assign large_adm_gw[port] = gw_q[port];
    assign large_adm_gn[port] = gn_q[port];
    assign large_adm_profile_onus[port] = profile_onus_q[port];
    assign large_bank_copy_busy[port] = (walk_mode_q[port] != WALK_IDLE);
  end

  // ---------------------------------------------------------------------------
  // Host operation, held until the wheel reaches its port
  // ---------------------------------------------------------------------------

  op_t  host_q;
  logic host_issue;

  assign host_issue = host_q.valid && (host_q.port == seq_wheel_port) && !sweep_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q <= '0;
    end else if (bank_large_op_valid) begin
      host_q.valid   <= 1'b1;
      host_q.kind    <= bank_large_op_write ? OP_WRITE : OP_READ;
      host_q.host    <= 1'b1;
      host_q.onu     <= bank_large_op_onu;
      host_q.port    <= bank_large_op_port;
      host_q.index   <= bank_large_op_index;
      host_q.active  <= bank_large_op_active;
      host_q.tcont   <= bank_large_op_tcont;
      host_q.profile <= bank_large_op_profile;
    end else if (host_issue) begin
      host_q.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Copy walk, one dirty entry per turn
  // ---------------------------------------------------------------------------

  walk_mode_e                  walk_mode_now;
  logic       [    GroupW-1:0] walk_group_now;
  logic       [GroupWidth-1:0] walk_bits;
  logic       [ GroupIndexW:0] walk_first;
  logic                        walk_found;
  logic                        walk_last_group;
  logic       [   TCONT_W-1:0] walk_index;
  logic                        walk_issue;
  op_t                         issue_op;

  assign walk_mode_now = walk_mode_q[seq_wheel_port];
  assign walk_group_now = walk_group_q[seq_wheel_port];
  assign walk_bits = (walk_mode_now == WALK_REVERT_ONU) ?
      onu_dirty_q[seq_wheel_port][walk_group_now[$clog2(
      OnuGroups
  )-1:0]*GroupWidth+:GroupWidth] :
      tcont_dirty_q[seq_wheel_port][walk_group_now*GroupWidth+:GroupWidth];
  assign walk_first = first_set(walk_bits);
  assign walk_found = walk_first[GroupIndexW];
  assign walk_index = {walk_group_now, walk_first[GroupIndexW-1:0]};
  assign walk_last_group = (walk_mode_now == WALK_REVERT_ONU) ?
      (walk_group_now == GroupW'(OnuGroups - 1)) : (walk_group_now == GroupW'(TcontGroups - 1));
  assign walk_issue = (walk_mode_now != WALK_IDLE) && walk_found && !host_issue && !sweep_active_q;

  always_comb begin
    issue_op = '0;
    if (host_issue) begin
      issue_op = host_q;
    end else if (walk_issue) begin
      issue_op.valid = 1'b1;
      issue_op.kind  = (walk_mode_now == WALK_COPY) ? OP_COPY : OP_REVERT;
      issue_op.onu   = (walk_mode_now == WALK_REVERT_ONU);
      issue_op.port  = seq_wheel_port;
      issue_op.index = walk_index;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_walk
    logic wheel_here;
    logic walk_step;

    assign wheel_here = (seq_wheel_port == PORT_W'(port)) && !sweep_active_q;
    assign walk_step = wheel_here && (walk_mode_q[port] != WALK_IDLE) && !host_issue && !walk_found;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_mode_q[port]  <= WALK_IDLE;
        walk_group_q[port] <= '0;
      end else if (bank_large_flip[port]) begin
        walk_mode_q[port]  <= WALK_COPY;
        walk_group_q[port] <= '0;
      end else if (bank_large_discard[port]) begin
        walk_mode_q[port]  <= WALK_REVERT_TCONT;
        walk_group_q[port] <= '0;
      end else if (walk_step) begin
        walk_group_q[port] <= walk_last_group ? '0 : walk_group_q[port] + 1'b1;
        if (walk_last_group) begin
          walk_mode_q[port] <= (walk_mode_q[port] == WALK_REVERT_TCONT) ? WALK_REVERT_ONU :
              WALK_IDLE;
        end
      end
    end

    // Dirty maps: set by a host write, cleared when the walk takes the entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tcont_dirty_q[port] <= '0;
      end else if (wheel_here && issue_op.valid && !issue_op.onu &&
                   issue_op.kind inside {OP_WRITE, OP_COPY, OP_REVERT}) begin
        tcont_dirty_q[port][issue_op.index] <= (issue_op.kind == OP_WRITE);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        onu_dirty_q[port] <= '0;
      end else if (bank_large_flip[port]) begin
        onu_dirty_q[port] <= '0;
      end else if (wheel_here && issue_op.valid && issue_op.onu &&
                   issue_op.kind inside {OP_WRITE, OP_REVERT}) begin
        onu_dirty_q[port][issue_op.index[ONU_W-1:0]] <= (issue_op.kind == OP_WRITE);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_bank_q[port] <= 1'b0;
      end else if (bank_large_flip[port]) begin
        active_bank_q[port] <= !active_bank_q[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------

  op_t op_s1;
  op_t op_s2;
  op_mid_t op_s3;
  op_tail_t op_s4;
  logic [ONU_W-1:0] op_onu_s4;
  op_tail_t op_s5;
  logic host_done_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= '0;
      op_s2 <= '0;
      op_s3 <= '0;
      op_s4 <= '0;
      op_onu_s4 <= '0;
      op_s5 <= '0;
      host_done_s6 <= 1'b0;
    end else begin
      op_s1 <= issue_op;
      op_s2 <= op_s1;
      op_s3 <= '{
          valid: op_s2.valid,
          host: op_s2.host,
          onu: op_s2.onu,
          port: op_s2.port,
          index: op_s2.index
      };
      op_s4 <= '{valid: op_s3.valid, host: op_s3.host, port: op_s3.port};
      op_onu_s4 <= op_s3.index[ONU_W-1:0];
      op_s5 <= op_s4;
      host_done_s6 <= op_s5.valid && op_s5.host;
    end
  end

  // Both halves of the word read in offset 1
  logic       [WordWidth-1:0] op_word_s2;
  logic                       op_bank_s2;
  tcont_cfg_t                 op_active_s2;
  tcont_cfg_t                 op_shadow_s2;
  tcont_cfg_t                 op_new_s2;
  logic       [PROFILE_W-1:0] onu_active_s2;
  logic       [PROFILE_W-1:0] onu_shadow_s2;

  assign op_word_s2 = ram_read_data[op_s2.port];
  assign op_bank_s2 = active_bank_q[op_s2.port];
  assign op_active_s2 = op_bank_s2 ? op_word_s2[WordWidth-1-:EntryWidth] :
      op_word_s2[EntryWidth-1:0];
  assign op_shadow_s2 = op_bank_s2 ? op_word_s2[EntryWidth-1:0] :
      op_word_s2[WordWidth-1-:EntryWidth];
  assign op_new_s2 = (op_s2.kind == OP_WRITE) ? op_s2.tcont : op_active_s2;
  assign onu_active_s2 = onu_active_q[op_s2.port][op_s2.index[ONU_W-1:0]];
  assign onu_shadow_s2 = onu_shadow_q[op_s2.port][op_s2.index[ONU_W-1:0]];

  // Stage 3: write word, contributions and the two count updates
  logic [  WordWidth-1:0] write_word_s3;
  logic                   tcont_write_s3;
  logic [WeightWidth-1:0] old_words_s3;
  logic [WeightWidth-1:0] new_words_s3;
  logic                   old_guaranteed_s3;
  logic                   new_guaranteed_s3;
  logic [      ONU_W-1:0] old_onu_s3;
  logic [      ONU_W-1:0] new_onu_s3;
  logic [  PROFILE_W-1:0] onu_old_profile_s3;
  logic [  PROFILE_W-1:0] onu_new_profile_s3;
  logic                   account_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word_s3           <= '0;
      tcont_write_s3          <= 1'b0;
      old_words_s3            <= '0;
      new_words_s3            <= '0;
      old_guaranteed_s3       <= 1'b0;
      new_guaranteed_s3       <= 1'b0;
      old_onu_s3              <= '0;
      new_onu_s3              <= '0;
      onu_old_profile_s3      <= '0;
      onu_new_profile_s3      <= '0;
      account_s3              <= 1'b0;
      large_bank_read_tcont   <= '0;
      large_bank_read_profile <= '0;
    end else if (op_s2.valid) begin
      write_word_s3 <= op_bank_s2 ? {op_active_s2, op_new_s2} : {op_new_s2, op_active_s2};
      tcont_write_s3 <= !op_s2.onu && (op_s2.kind != OP_READ);
      old_words_s3 <= guaranteed_words(
          op_shadow_s2.enable, op_shadow_s2.fixed, op_shadow_s2.assured
      );
      new_words_s3 <= guaranteed_words(op_new_s2.enable, op_new_s2.fixed, op_new_s2.assured);
      old_guaranteed_s3 <= is_guaranteed(
          op_shadow_s2.enable, op_shadow_s2.fixed, op_shadow_s2.assured
      );
      new_guaranteed_s3 <= is_guaranteed(op_new_s2.enable, op_new_s2.fixed, op_new_s2.assured);
      old_onu_s3 <= op_shadow_s2.onu;
      new_onu_s3 <= op_new_s2.onu;
      onu_old_profile_s3 <= onu_shadow_s2;
      onu_new_profile_s3 <= (op_s2.kind == OP_WRITE) ? op_s2.profile : onu_active_s2;
      account_s3 <= op_s2.kind inside {OP_WRITE, OP_REVERT};
      if (op_s2.kind == OP_READ) begin
        large_bank_read_tcont   <= op_s2.active ? op_active_s2 : op_shadow_s2;
        large_bank_read_profile <= op_s2.active ? onu_active_s2 : onu_shadow_s2;
      end
    end
  end

  // The old ONU loses a guaranteed T-CONT and the new one gains one; an
  // entry that stays guaranteed on the same ONU changes no count.
  count_op_t count_first_s3;
  count_op_t count_second_s3;
  logic      same_onu_s3;

  assign same_onu_s3 = old_guaranteed_s3 && new_guaranteed_s3 && (old_onu_s3 == new_onu_s3);
  assign count_first_s3.valid = op_s3.valid && account_s3 && !op_s3.onu && old_guaranteed_s3 &&
      !same_onu_s3;
  assign count_first_s3.onu = old_onu_s3;
  assign count_second_s3.valid = op_s3.valid && account_s3 && !op_s3.onu && new_guaranteed_s3 &&
      !same_onu_s3;
  assign count_second_s3.onu = new_onu_s3;

  // Stage 4: GW and GN deltas, first count update
  logic signed [DeltaWidth-1:0] words_delta_s4;
  logic signed [           1:0] count_delta_s4;
  logic                         sums_update_s4;
  count_op_t                    count_first_s4;
  count_op_t                    count_second_s4;
  count_op_t                    count_second_s5;
  logic                         onu_account_s4;
  logic        [ PROFILE_W-1:0] onu_old_profile_s4;
  logic        [ PROFILE_W-1:0] onu_new_profile_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_delta_s4     <= '0;
      count_delta_s4     <= '0;
      sums_update_s4     <= 1'b0;
      count_first_s4     <= '0;
      count_second_s4    <= '0;
      count_second_s5    <= '0;
      onu_account_s4     <= 1'b0;
      onu_old_profile_s4 <= '0;
      onu_new_profile_s4 <= '0;
    end else begin
      words_delta_s4     <= DeltaWidth'(new_words_s3) - DeltaWidth'(old_words_s3);
      count_delta_s4     <= 2'(new_guaranteed_s3) - 2'(old_guaranteed_s3);
      sums_update_s4     <= op_s3.valid && account_s3 && !op_s3.onu;
      count_first_s4     <= count_first_s3;
      count_second_s4    <= count_second_s3;
      count_second_s5    <= count_second_s4;
      onu_account_s4     <= op_s3.valid && account_s3 && op_s3.onu;
      onu_old_profile_s4 <= onu_old_profile_s3;
      onu_new_profile_s4 <= onu_new_profile_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-port RAMs and sums
  // ---------------------------------------------------------------------------

  // Pass pipeline
  logic                    pass_s1;
  logic       [PORT_W-1:0] pass_port_s1;
  logic                    pass_s2;
  tcont_cfg_t              pass_entry_s2;
  logic       [PORT_W-1:0] pass_port_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_s1 <= 1'b0;
      pass_s2 <= 1'b0;
      cfg_sla_tcont_rsp_valid <= 1'b0;
    end else begin
      pass_s1 <= sla_cfg_tcont_req_valid && !sweep_active_q;
      pass_s2 <= pass_s1;
      cfg_sla_tcont_rsp_valid <= pass_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_port_s1 <= '0;
    end else if (sla_cfg_tcont_req_valid) begin
      pass_port_s1 <= sla_cfg_tcont_req_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_entry_s2 <= '0;
      pass_port_s2  <= '0;
    end else if (pass_s1) begin
      pass_entry_s2 <= active_bank_q[pass_port_s1] ?
          ram_read_data[pass_port_s1][WordWidth-1-:EntryWidth] :
          ram_read_data[pass_port_s1][EntryWidth-1:0];
      pass_port_s2 <= pass_port_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sla_tcont_rsp_entry   <= '0;
      cfg_sla_tcont_rsp_profile <= '0;
    end else if (pass_s2) begin
      cfg_sla_tcont_rsp_entry   <= pass_entry_s2;
      cfg_sla_tcont_rsp_profile <= onu_active_q[pass_port_s2][pass_entry_s2.onu];
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic                     ram_enable;
    logic                     ram_write;
    logic [      TCONT_W-1:0] ram_address;
    logic [    WordWidth-1:0] ram_write_data;
    logic                     pass_here;
    logic                     read_here;
    logic                     write_here;

    logic                     count_read_enable;
    logic [        ONU_W-1:0] count_read_address;
    logic                     count_write_enable;
    logic [        ONU_W-1:0] count_write_address;
    logic [OnuCountWidth-1:0] count_write_data;
    logic                     first_here_s4;
    logic                     second_here_s5;
    logic                     onu_here_s4;
    logic                     sums_here_s4;

    assign pass_here  = sla_cfg_tcont_req_valid && (sla_cfg_tcont_req_port == PORT_W'(port));
    assign read_here  = op_s1.valid && !op_s1.onu && (op_s1.port == PORT_W'(port));
    assign write_here = op_s3.valid && tcont_write_s3 && (op_s3.port == PORT_W'(port));

    // T-CONT RAM
    always_comb begin
      ram_enable     = 1'b0;
      ram_write      = 1'b0;
      ram_address    = '0;
      ram_write_data = '0;
      if (sweep_active_q) begin
        ram_enable  = 1'b1;
        ram_write   = 1'b1;
        ram_address = sweep_index_q;
      end else if (pass_here) begin
        ram_enable  = 1'b1;
        ram_address = sla_cfg_tcont_req_index;
      end else if (read_here) begin
        ram_enable  = 1'b1;
        ram_address = op_s1.index;
      end else if (write_here) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = op_s3.index;
        ram_write_data = write_word_s3;
      end
    end

    ccd_ram_sp #(
        .DEPTH(TCONTS),
        .WIDTH(WordWidth)
    ) u_tcont_ram (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (ram_enable),
        .client_ram_write_s0     (ram_write),
        .client_ram_address_s0   (ram_address),
        .client_ram_write_data_s0(ram_write_data),
        .ram_client_read_data_s1 (ram_read_data[port])
    );

    // Count RAM: guaranteed T-CONTs per ONU of the shadow
    assign first_here_s4 = count_first_s4.valid && (op_s4.port == PORT_W'(port));
    assign second_here_s5 = count_second_s5.valid && (op_s5.port == PORT_W'(port));
    assign onu_here_s4 = onu_account_s4 && (op_s4.port == PORT_W'(port));
    assign sums_here_s4 = sums_update_s4 && (op_s4.port == PORT_W'(port));

    always_comb begin
      count_read_enable  = 1'b0;
      count_read_address = '0;
      if (op_s3.port == PORT_W'(port) && op_s3.valid) begin
        if (op_s3.onu) begin
          count_read_enable  = account_s3;
          count_read_address = op_s3.index[ONU_W-1:0];
        end else begin
          count_read_enable  = count_first_s3.valid;
          count_read_address = count_first_s3.onu;
        end
      end else if (op_s4.port == PORT_W'(port) && count_second_s4.valid) begin
        count_read_enable  = 1'b1;
        count_read_address = count_second_s4.onu;
      end
    end

    always_comb begin
      count_write_enable  = 1'b0;
      count_write_address = '0;
      count_write_data    = '0;
      if (sweep_active_q) begin
        count_write_enable  = 1'b1;
        count_write_address = sweep_index_q[ONU_W-1:0];
      end else if (first_here_s4) begin
        count_write_enable  = 1'b1;
        count_write_address = count_first_s4.onu;
        count_write_data    = count_read_data[port] - 1'b1;
      end else if (second_here_s5) begin
        count_write_enable  = 1'b1;
        count_write_address = count_second_s5.onu;
        count_write_data    = count_read_data[port] + 1'b1;
      end
    end

    ccd_ram_1r1w #(
        .DEPTH(ONUS),
        .WIDTH(OnuCountWidth)
    ) u_count_ram (
        .clk                  (clk),
        .rst_n                (rst_n),
        .writer_ram_enable_s0 (count_write_enable),
        .writer_ram_address_s0(count_write_address),
        .writer_ram_data_s0   (count_write_data),
        .reader_ram_enable_s0 (count_read_enable),
        .reader_ram_address_s0(count_read_address),
        .ram_reader_data_s1   (count_read_data[port])
    );

    // GW and GN
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gw_q[port] <= '0;
        gn_q[port] <= '0;
      end else if (sums_here_s4) begin
        gw_q[port] <= gw_q[port] + GwWidth'(words_delta_s4);
        gn_q[port] <= gn_q[port] + GnWidth'(count_delta_s4);
      end
    end

    // ONUs with a guaranteed T-CONT, per profile of the shadow
    logic                 first_empties;
    logic                 second_fills;
    logic                 onu_moves;
    logic [PROFILE_W-1:0] first_profile;
    logic [PROFILE_W-1:0] second_profile;

    assign first_empties = first_here_s4 && (count_read_data[port] == OnuCountWidth'(1));
    assign second_fills = second_here_s5 && (count_read_data[port] == '0);
    assign onu_moves = onu_here_s4 && (count_read_data[port] != '0) &&
        (onu_old_profile_s4 != onu_new_profile_s4);
    assign first_profile = onu_shadow_q[port][count_first_s4.onu];
    assign second_profile = onu_shadow_q[port][count_second_s5.onu];

    for (genvar profile = 0; profile < PROFILES; profile++) begin : g_profile
      logic decrement;
      logic increment;

      assign decrement = (first_empties && first_profile == PROFILE_W'(profile)) ||
          (onu_moves && onu_old_profile_s4 == PROFILE_W'(profile));
      assign increment = (second_fills && second_profile == PROFILE_W'(profile)) ||
          (onu_moves && onu_new_profile_s4 == PROFILE_W'(profile));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          profile_onus_q[port][profile] <= '0;
        end else if (decrement != increment) begin
          profile_onus_q[port][profile] <= increment ? profile_onus_q[port][profile] + 1'b1 :
              profile_onus_q[port][profile] - 1'b1;
        end
      end
    end

    // ONU profiles: shadow written in offset 4, active loaded at a flip
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        onu_shadow_q[port] <= '0;
      end else if (onu_here_s4) begin
        onu_shadow_q[port][op_onu_s4] <= onu_new_profile_s4;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        onu_active_q[port] <= '0;
      end else if (bank_large_flip[port]) begin
        onu_active_q[port] <= onu_shadow_q[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host done
  // ---------------------------------------------------------------------------

  assign large_bank_op_done = host_done_s6;

endmodule
