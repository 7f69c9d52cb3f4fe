// =============================================================================
// ccd_cfg_bank.sv
// Two-generation configuration tables, commit and admission
// =============================================================================

module ccd_cfg_bank
  import ccd_pkg::*;
#(
    localparam int DataWidth = 32,
    localparam int IndWords  = 4
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic   [PORT_W-1:0]              seq_wheel_port,
    input  logic   [ PORTS-1:0][FRAME_W-1:0] seq_all_build,
    input  phase_e [ PORTS-1:0]              seq_all_phase,
    input  logic   [ PORTS-1:0]              seq_all_phase_start,
    output logic                             cfg_seq_init_done,
    output logic   [ PORTS-1:0]              cfg_seq_done,
    output logic   [ PORTS-1:0]              cfg_seq_decided,

    // Pass reads
    input  logic                       sla_cfg_tcont_req_valid,
    input  logic       [   PORT_W-1:0] sla_cfg_tcont_req_port,
    input  logic       [  TCONT_W-1:0] sla_cfg_tcont_req_index,
    output logic                       cfg_sla_tcont_rsp_valid,
    output tcont_cfg_t                 cfg_sla_tcont_rsp_entry,
    output logic       [PROFILE_W-1:0] cfg_sla_tcont_rsp_profile,

    // Active tables
    output tenant_cfg_t    [PORTS-1:0][   TENANTS-1:0] cfg_all_tenant,
    output profile_cfg_t   [PORTS-1:0][  PROFILES-1:0] cfg_all_profile,
    output placement_cfg_t [PORTS-1:0][PLACEMENTS-1:0] cfg_all_placement,
    output port_cfg_t      [PORTS-1:0]                 cfg_all_port,
    output logic           [PORTS-1:0][OVERHEAD_W-1:0] cfg_all_hmax,
    output logic           [PORTS-1:0]                 cfg_all_flip,

    // Indirect access
    input  logic                                  reg_cfg_ind_valid,
    input  ind_op_e                               reg_cfg_ind_op,
    input  table_e                                reg_cfg_ind_table,
    input  logic    [  PORT_W-1:0]                reg_cfg_ind_port,
    input  logic    [ TCONT_W-1:0]                reg_cfg_ind_index,
    input  logic                                  reg_cfg_ind_active,
    input  logic    [IndWords-1:0][DataWidth-1:0] reg_cfg_ind_data,
    output logic                                  cfg_reg_ind_done,
    output result_e                               cfg_reg_ind_result,
    output logic    [IndWords-1:0][DataWidth-1:0] cfg_reg_ind_data,

    // Commands
    input  logic                  reg_cfg_cmd_valid,
    input  cmd_op_e               reg_cfg_cmd_op,
    input  logic    [ PORT_W-1:0] reg_cfg_cmd_port,
    input  logic    [FRAME_W-1:0] reg_cfg_cmd_stamp,
    output logic                  cfg_reg_cmd_done,
    output result_e               cfg_reg_cmd_result,
    output logic    [  PORTS-1:0] cfg_reg_commit_pending,
    output logic    [  PORTS-1:0] cfg_reg_copy_busy,

    // Events
    output logic              cfg_evt_commit_done,
    output logic [PORT_W-1:0] cfg_evt_commit_done_port,
    output logic              cfg_evt_commit_rejected,
    output logic [PORT_W-1:0] cfg_evt_commit_rejected_port
);

  // ---------------------------------------------------------------------------
  // Widths and types
  // ---------------------------------------------------------------------------

  localparam int GwWidth = 27;
  localparam int GnWidth = TCONT_W + 1;
  localparam int ProfileCountW = ONU_W + 1;
  localparam logic [WORD_W-1:0] MinGrant = WORD_W'(MIN_GRANT);

  typedef logic [IndWords-1:0][DataWidth-1:0] ind_words_t;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_SMALL_READ,
    HOST_LARGE
  } host_state_e;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_ADMISSION
  } cmd_state_e;

  // ---------------------------------------------------------------------------
  // Entry layouts
  // ---------------------------------------------------------------------------

  function automatic tcont_cfg_t unpack_tcont(ind_words_t words);
    tcont_cfg_t entry;
    entry.fixed      = words[0][15:0];
    entry.assured    = words[0][31:16];
    entry.nonassured = words[1][15:0];
    entry.besteffort = words[1][31:16];
    entry.alloc_id   = words[2][13:0];
    entry.onu        = words[2][21:14];
    entry.tenant     = words[2][25:22];
    entry.enable     = words[2][26];
    entry.reporting  = words[2][27];
    entry.weight_na  = words[3][5:0];
    entry.weight_be  = words[3][13:8];
    return entry;
  endfunction

  function automatic ind_words_t pack_tcont(tcont_cfg_t entry);
    ind_words_t words;
    words    = '0;
    words[0] = {entry.assured, entry.fixed};
    words[1] = {entry.besteffort, entry.nonassured};
    words[2] = {4'd0, entry.reporting, entry.enable, entry.tenant, entry.onu, entry.alloc_id};
    words[3] = {18'd0, entry.weight_be, 2'd0, entry.weight_na};
    return words;
  endfunction

  function automatic tenant_cfg_t unpack_tenant(logic [1:0][DataWidth-1:0] words);
    tenant_cfg_t entry;
    entry.enable   = words[0][0];
    entry.weight   = words[0][13:8];
    entry.min_rate = words[1][15:0];
    entry.max_rate = words[1][31:16];
    return entry;
  endfunction

  function automatic ind_words_t pack_tenant(tenant_cfg_t entry);
    ind_words_t words;
    words    = '0;
    words[0] = {18'd0, entry.weight, 7'd0, entry.enable};
    words[1] = {entry.max_rate, entry.min_rate};
    return words;
  endfunction

  function automatic placement_cfg_t unpack_placement(logic [2:0][DataWidth-1:0] words);
    placement_cfg_t entry;
    entry.start       = words[0][15:0];
    entry.words       = words[0][31:16];
    entry.tcont       = words[1][9:0];
    entry.enable      = words[1][16];
    entry.cooperative = words[1][17];
    entry.period_log  = words[1][26:24];
    entry.phase       = words[2][7:0];
    return entry;
  endfunction

  function automatic ind_words_t pack_placement(placement_cfg_t entry);
    ind_words_t words;
    words    = '0;
    words[0] = {entry.words, entry.start};
    words[1] = {5'd0, entry.period_log, 6'd0, entry.cooperative, entry.enable, 6'd0, entry.tcont};
    words[2] = {24'd0, entry.phase};
    return words;
  endfunction

  function automatic port_cfg_t unpack_port(logic [1:0][DataWidth-1:0] words);
    port_cfg_t entry;
    entry.grain         = words[0][15:0];
    entry.max_alloc     = words[0][31:16];
    entry.poll_interval = words[1][7:0];
    entry.poll_budget   = words[1][15:8];
    return entry;
  endfunction

  function automatic ind_words_t pack_port(port_cfg_t entry);
    ind_words_t words;
    words    = '0;
    words[0] = {entry.max_alloc, entry.grain};
    words[1] = {16'd0, entry.poll_budget, entry.poll_interval};
    return words;
  endfunction

  // ---------------------------------------------------------------------------
  // Submodule wiring
  // ---------------------------------------------------------------------------

  logic                                               bank_large_op_valid;
  logic                                               large_bank_op_done;
  tcont_cfg_t                                         large_bank_read_tcont;
  logic           [    PROFILE_W-1:0]                 large_bank_read_profile;
  logic           [        PORTS-1:0]                 large_bank_copy_busy;
  logic                                               large_bank_init_done;
  logic           [      GwWidth-1:0]                 large_adm_gw            [PORTS];
  logic           [      GnWidth-1:0]                 large_adm_gn            [PORTS];
  logic           [ProfileCountW-1:0]                 large_adm_profile_onus  [PORTS] [PROFILES];

  logic                                               bank_small_write_valid;
  logic                                               bank_small_read_valid;
  tenant_cfg_t                                        small_bank_tenant;
  profile_cfg_t                                       small_bank_profile;
  placement_cfg_t                                     small_bank_placement;
  port_cfg_t                                          small_bank_port_cfg;
  tenant_cfg_t    [        PORTS-1:0][   TENANTS-1:0] small_adm_tenant;
  profile_cfg_t   [        PORTS-1:0][  PROFILES-1:0] small_adm_profile;
  placement_cfg_t [        PORTS-1:0][PLACEMENTS-1:0] small_adm_placement;
  port_cfg_t      [        PORTS-1:0]                 small_adm_port;

  logic           [        PORTS-1:0]                 flip_q;
  logic           [        PORTS-1:0]                 discard_q;
  logic                                               bank_adm_start;
  logic                                               adm_bank_done;
  logic                                               adm_bank_pass;

  // ---------------------------------------------------------------------------
  // Indirect access
  // ---------------------------------------------------------------------------

  tcont_cfg_t                                         request_tcont;
  tenant_cfg_t                                        request_tenant;
  profile_cfg_t                                       request_profile;
  placement_cfg_t                                     request_placement;
  port_cfg_t                                          request_port_cfg;
  logic                                               request_large;
  logic                                               request_write;
  logic                                               request_closed;
  logic                                               request_bad_value;
  result_e                                            request_refusal;
  logic                                               request_refused;

  assign request_tcont = unpack_tcont(reg_cfg_ind_data);
  assign request_tenant = unpack_tenant(reg_cfg_ind_data[1:0]);
  assign request_profile = '{overhead: reg_cfg_ind_data[0][OVERHEAD_W-1:0]};
  assign request_placement = unpack_placement(reg_cfg_ind_data[2:0]);
  assign request_port_cfg = unpack_port(reg_cfg_ind_data[1:0]);
  assign request_large = reg_cfg_ind_table inside {TABLE_TCONT, TABLE_ONU};
  assign request_write = (reg_cfg_ind_op == IND_WRITE);
  assign request_closed = cfg_reg_commit_pending[reg_cfg_ind_port] ||
      cfg_reg_copy_busy[reg_cfg_ind_port];

  always_comb begin
    request_bad_value = 1'b0;
    unique case (reg_cfg_ind_table)
      TABLE_TCONT: begin
        request_bad_value = (request_tcont.fixed != '0) && (request_tcont.fixed < MinGrant);
      end
      TABLE_PLACEMENT: begin
        request_bad_value = request_placement.enable && (request_placement.words < MinGrant);
      end
      TABLE_PORT: begin
        request_bad_value = (request_port_cfg.grain < WORD_W'(GRAIN_MIN)) ||
            (request_port_cfg.grain > WORD_W'(GRAIN_MAX)) ||
            (request_port_cfg.max_alloc < WORD_W'(MAX_ALLOC_MIN)) ||
            (request_port_cfg.max_alloc > WORD_W'(FRAME_WORDS)) ||
            (request_port_cfg.poll_budget > 8'(POLL_BUDGET_MAX));
      end
      default: request_bad_value = 1'b0;
    endcase
  end

  always_comb begin
    request_refused = 1'b0;
    request_refusal = RESULT_OK;
    if (request_write && request_closed) begin
      request_refused = 1'b1;
      request_refusal = RESULT_BUSY;
    end else if (request_write && request_bad_value) begin
      request_refused = 1'b1;
      request_refusal = RESULT_BAD_VALUE;
    end
  end

  host_state_e host_state_q;
  table_e      host_table_q;

  assign bank_large_op_valid = reg_cfg_ind_valid && !request_refused && request_large;
  assign bank_small_write_valid = reg_cfg_ind_valid && !request_refused && !request_large &&
      request_write;
  assign bank_small_read_valid = reg_cfg_ind_valid && !request_large && !request_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q <= HOST_IDLE;
    end else begin
      unique case (host_state_q)
        HOST_IDLE: begin
          if (bank_large_op_valid) begin
            host_state_q <= HOST_LARGE;
          end else if (bank_small_read_valid) begin
            host_state_q <= HOST_SMALL_READ;
          end
        end
        HOST_SMALL_READ: host_state_q <= HOST_IDLE;
        HOST_LARGE: begin
          if (large_bank_op_done) begin
            host_state_q <= HOST_IDLE;
          end
        end
        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_table_q <= TABLE_TCONT;
    end else if (reg_cfg_ind_valid) begin
      host_table_q <= reg_cfg_ind_table;
    end
  end

  ind_words_t read_words;

  always_comb begin
    unique case (host_table_q)
      TABLE_TCONT: read_words = pack_tcont(large_bank_read_tcont);
      TABLE_ONU:
      read_words = {{(IndWords - 1) * DataWidth{1'b0}}, DataWidth'(large_bank_read_profile)};
      TABLE_TENANT: read_words = pack_tenant(small_bank_tenant);
      TABLE_PROFILE:
      read_words = {{(IndWords - 1) * DataWidth{1'b0}}, DataWidth'(small_bank_profile.overhead)};
      TABLE_PLACEMENT: read_words = pack_placement(small_bank_placement);
      TABLE_PORT: read_words = pack_port(small_bank_port_cfg);
      default: read_words = '0;
    endcase
  end

  // Refusals and small writes answer in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_reg_ind_done   <= 1'b0;
      cfg_reg_ind_result <= RESULT_OK;
    end else begin
      cfg_reg_ind_done <= (reg_cfg_ind_valid && (request_refused || bank_small_write_valid)) ||
          (host_state_q == HOST_SMALL_READ) || (host_state_q == HOST_LARGE && large_bank_op_done);
      if (reg_cfg_ind_valid) begin
        cfg_reg_ind_result <= request_refusal;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_reg_ind_data <= '0;
    end else if (host_state_q == HOST_SMALL_READ ||
                 (host_state_q == HOST_LARGE && large_bank_op_done)) begin
      cfg_reg_ind_data <= read_words;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  logic       [  PORTS-1:0] commit_pending_q;
  logic       [  PORTS-1:0] admission_ready_q;
  logic       [  PORTS-1:0] admission_pass_q;
  logic       [FRAME_W-1:0] commit_stamp_q    [PORTS];
  cmd_state_e               cmd_state_q;
  logic       [ PORT_W-1:0] cmd_port_q;
  logic                     cmd_closed;
  logic                     cmd_commit;
  logic                     cmd_discard;

  assign cmd_closed = commit_pending_q[reg_cfg_cmd_port] || cfg_reg_copy_busy[reg_cfg_cmd_port];
  assign cmd_commit = reg_cfg_cmd_valid && (reg_cfg_cmd_op == CMD_COMMIT) && !cmd_closed;
  assign cmd_discard = reg_cfg_cmd_valid && (reg_cfg_cmd_op == CMD_DISCARD) && !cmd_closed;
  assign bank_adm_start = cmd_commit;

  // The walk starts a cycle after the flip or discard pulse, and the pending
  // commit clears in the flip cycle, so the pulses keep the port closed across
  // that gap.
  assign cfg_reg_commit_pending = commit_pending_q;
  assign cfg_reg_copy_busy = large_bank_copy_busy | flip_q | discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
    end else if (cmd_commit) begin
      cmd_state_q <= CMD_ADMISSION;
    end else if (adm_bank_done) begin
      cmd_state_q <= CMD_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_port_q <= '0;
    end else if (cmd_commit) begin
      cmd_port_q <= reg_cfg_cmd_port;
    end
  end

  // A commit is answered when its admission result is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_reg_cmd_done   <= 1'b0;
      cfg_reg_cmd_result <= RESULT_OK;
    end else begin
      cfg_reg_cmd_done <= (reg_cfg_cmd_valid && !cmd_commit) ||
          (cmd_state_q == CMD_ADMISSION && adm_bank_done);
      if (reg_cfg_cmd_valid) begin
        cfg_reg_cmd_result <= !(reg_cfg_cmd_op inside {CMD_COMMIT, CMD_DISCARD}) ?
            RESULT_BAD_VALUE : cmd_closed ? RESULT_BUSY : RESULT_OK;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      discard_q <= cmd_discard ? (PORTS'(1) << reg_cfg_cmd_port) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary decision
  // ---------------------------------------------------------------------------

  // The decision waits one full turn after the phase start, so that a CMD
  // write made in the cycle of the sync has reached the commit state.
  logic [  PORTS-1:0] boundary_open_q;
  logic [  PORTS-1:0] boundary_armed_q;
  logic [FRAME_W-1:0] boundary_build_q [PORTS];
  logic [  PORTS-1:0] reject_q;
  logic [  PORTS-1:0] decided_q;
  logic [  PORTS-1:0] decided_cut_q;
  logic [  PORTS-1:0] flip_done_q;
  logic [  PORTS-1:0] reject_done_q;
  logic [  PORTS-1:0] decided_done_q;
  logic [  PORTS-1:0] boundary_done_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic wheel_here;
    logic boundary_begins;
    logic decide;
    logic eligible;

    assign wheel_here = (seq_wheel_port == PORT_W'(port));
    assign boundary_begins = seq_all_phase_start[port] && (seq_all_phase[port] == PHASE_BOUNDARY);
    assign decide = wheel_here && boundary_open_q[port] && boundary_armed_q[port] &&
        !(commit_pending_q[port] && !admission_ready_q[port]);
    assign eligible = commit_pending_q[port] && admission_ready_q[port] && frame_before(
        commit_stamp_q[port], boundary_build_q[port]
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_open_q[port]  <= 1'b0;
        boundary_armed_q[port] <= 1'b0;
      end else if (boundary_begins) begin
        boundary_open_q[port]  <= 1'b1;
        boundary_armed_q[port] <= 1'b0;
      end else if (decide) begin
        boundary_open_q[port]  <= 1'b0;
        boundary_armed_q[port] <= 1'b0;
      end else if (wheel_here && boundary_open_q[port]) begin
        boundary_armed_q[port] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_build_q[port] <= '0;
      end else if (boundary_begins) begin
        boundary_build_q[port] <= seq_all_build[port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_pending_q[port] <= 1'b0;
        commit_stamp_q[port]   <= '0;
      end else if (cmd_commit && reg_cfg_cmd_port == PORT_W'(port)) begin
        commit_pending_q[port] <= 1'b1;
        commit_stamp_q[port]   <= reg_cfg_cmd_stamp;
      end else if (decide && eligible) begin
        commit_pending_q[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admission_ready_q[port] <= 1'b0;
        admission_pass_q[port]  <= 1'b0;
      end else if (cmd_commit && reg_cfg_cmd_port == PORT_W'(port)) begin
        admission_ready_q[port] <= 1'b0;
      end else if (adm_bank_done && cmd_port_q == PORT_W'(port)) begin
        admission_ready_q[port] <= 1'b1;
        admission_pass_q[port]  <= adm_bank_pass;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flip_q[port]        <= 1'b0;
        reject_q[port]      <= 1'b0;
        decided_q[port]     <= 1'b0;
        decided_cut_q[port] <= 1'b0;
      end else begin
        flip_q[port]        <= decide && eligible && admission_pass_q[port];
        reject_q[port]      <= decide && eligible && !admission_pass_q[port];
        decided_q[port]     <= decide;
        decided_cut_q[port] <= decide && boundary_begins;
      end
    end

    // A decision still in flight when the next boundary of the port begins
    // belongs to the build that the sync cut. It completes, so that the commit
    // state stays consistent, but gives no boundary done, because the sequencer
    // would count that done for the new build.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        boundary_done_q[port] <= 1'b0;
      end else begin
        boundary_done_q[port] <= decided_q[port] && !decided_cut_q[port] && !boundary_begins;
      end
    end
  end

  // Outputs one cycle after the flip, when the new tables are visible
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_done_q    <= '0;
      reject_done_q  <= '0;
      decided_done_q <= '0;
    end else begin
      flip_done_q    <= flip_q;
      reject_done_q  <= reject_q;
      decided_done_q <= decided_q;
    end
  end

  assign cfg_all_flip = flip_done_q;
  assign cfg_seq_decided = decided_done_q;
  assign cfg_seq_done = boundary_done_q;

  logic [PORT_W-1:0] flip_port;
  logic [PORT_W-1:0] reject_port;

  always_comb begin
    flip_port   = '0;
    reject_port = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (flip_done_q[port]) begin
        flip_port = PORT_W'(port);
      end
      if (reject_done_q[port]) begin
        reject_port = PORT_W'(port);
      end
    end
  end

  assign cfg_evt_commit_done = |flip_done_q;
  assign cfg_evt_commit_done_port = flip_port;
  assign cfg_evt_commit_rejected = |reject_done_q;
  assign cfg_evt_commit_rejected_port = reject_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_seq_init_done <= 1'b0;
    end else begin
      cfg_seq_init_done <= large_bank_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------

  // The wheel steps by one every cycle, so a register loaded with the next
  // port holds the current one. The large tables decode it for thousands of
  // entries, and the local copy keeps the input and its fanout off those
  // paths.
  logic [PORT_W-1:0] wheel_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel_port_q <= '0;
    end else begin
      wheel_port_q <= seq_wheel_port + 1'b1;
    end
  end

  ccd_cfg_large u_large (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_wheel_port           (wheel_port_q),
      .sla_cfg_tcont_req_valid  (sla_cfg_tcont_req_valid),
      .sla_cfg_tcont_req_port   (sla_cfg_tcont_req_port),
      .sla_cfg_tcont_req_index  (sla_cfg_tcont_req_index),
      .cfg_sla_tcont_rsp_valid  (cfg_sla_tcont_rsp_valid),
      .cfg_sla_tcont_rsp_entry  (cfg_sla_tcont_rsp_entry),
      .cfg_sla_tcont_rsp_profile(cfg_sla_tcont_rsp_profile),
      .bank_large_op_valid      (bank_large_op_valid),
      .bank_large_op_write      (request_write),
      .bank_large_op_onu        (reg_cfg_ind_table == TABLE_ONU),
      .bank_large_op_port       (reg_cfg_ind_port),
      .bank_large_op_index      (reg_cfg_ind_index),
      .bank_large_op_active     (reg_cfg_ind_active),
      .bank_large_op_tcont      (request_tcont),
      .bank_large_op_profile    (reg_cfg_ind_data[0][PROFILE_W-1:0]),
      .large_bank_op_done       (large_bank_op_done),
      .large_bank_read_tcont    (large_bank_read_tcont),
      .large_bank_read_profile  (large_bank_read_profile),
      .bank_large_flip          (flip_q),
      .bank_large_discard       (discard_q),
      .large_bank_copy_busy     (large_bank_copy_busy),
      .large_bank_init_done     (large_bank_init_done),
      .large_adm_gw             (large_adm_gw),
      .large_adm_gn             (large_adm_gn),
      .large_adm_profile_onus   (large_adm_profile_onus)
  );

  ccd_cfg_small u_small (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bank_small_write_valid(bank_small_write_valid),
      .bank_small_table      (reg_cfg_ind_table),
      .bank_small_port       (reg_cfg_ind_port),
      .bank_small_index      (reg_cfg_ind_index[PLACE_W-1:0]),
      .bank_small_active     (reg_cfg_ind_active),
      .bank_small_tenant     (request_tenant),
      .bank_small_profile    (request_profile),
      .bank_small_placement  (request_placement),
      .bank_small_port_cfg   (request_port_cfg),
      .bank_small_read_valid (bank_small_read_valid),
      .small_bank_tenant     (small_bank_tenant),
      .small_bank_profile    (small_bank_profile),
      .small_bank_placement  (small_bank_placement),
      .small_bank_port_cfg   (small_bank_port_cfg),
      .bank_small_flip       (flip_q),
      .bank_small_discard    (discard_q),
      .cfg_all_tenant        (cfg_all_tenant),
      .cfg_all_profile       (cfg_all_profile),
      .cfg_all_placement     (cfg_all_placement),
      .cfg_all_port          (cfg_all_port),
      .cfg_all_hmax          (cfg_all_hmax),
      .small_adm_tenant      (small_adm_tenant),
      .small_adm_profile     (small_adm_profile),
      .small_adm_placement   (small_adm_placement),
      .small_adm_port        (small_adm_port)
  );

  ccd_cfg_admission u_admission (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bank_adm_start        (bank_adm_start),
      .bank_adm_port         (reg_cfg_cmd_port),
      .adm_bank_done         (adm_bank_done),
      .adm_bank_pass         (adm_bank_pass),
      .small_adm_tenant      (small_adm_tenant),
      .small_adm_profile     (small_adm_profile),
      .small_adm_placement   (small_adm_placement),
      .small_adm_port        (small_adm_port),
      .large_adm_gw          (large_adm_gw),
      .large_adm_gn          (large_adm_gn),
      .large_adm_profile_onus(large_adm_profile_onus)
  );

endmodule
