// =============================================================================
// ccd_stats.sv
// Live and snapshot counters per port
// =============================================================================

// Every source adds into small accumulators, which are folded into the
// counter RAM of their port in its wheel turns: one tenant entry and the port
// entry per turn, so a tenant's counters trail by at most 16 turns.
//
// Slot plan of bank p, in cycles after the wheel cycle of port p:
//
//   offset  counter RAM
//   0       read tenant entry
//   1       read port entry
//   2       write tenant entry
//   3       write port entry
//   4       host read
//   5       snapshot copy read
//   6       snapshot copy write
module ccd_stats
  import ccd_pkg::*;
#(
    localparam int DataWidth  = 32,
    localparam int IndWords   = 4,
    localparam int StatIndexW = 5,
    localparam int UnmetWidth = STAT_W,
    localparam int BeatWidth  = PORT_W + TENANT_W + 2 * STAT_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PORT_W-1:0] seq_wheel_port,

    output logic sts_seq_init_done,

    // Port events
    input logic              seq_evt_build,
    input logic [PORT_W-1:0] seq_evt_build_port,
    input logic              seq_evt_overrun,
    input logic [PORT_W-1:0] seq_evt_overrun_port,
    input logic              plc_evt_late,
    input logic [PORT_W-1:0] plc_evt_late_port,
    input logic              ing_evt_dropped,
    input logic [PORT_W-1:0] ing_evt_dropped_port,
    input logic              plc_evt_dropped,
    input logic [PORT_W-1:0] plc_evt_dropped_port,
    input logic              ing_evt_stale,
    input logic [PORT_W-1:0] ing_evt_stale_port,
    input logic              cfg_evt_commit_done,
    input logic [PORT_W-1:0] cfg_evt_commit_done_port,
    input logic              cfg_evt_commit_rejected,
    input logic [PORT_W-1:0] cfg_evt_commit_rejected_port,
    input logic              plc_evt_quiet_deferred,
    input logic [PORT_W-1:0] plc_evt_quiet_deferred_port,
    input logic              plc_evt_quiet_placed,
    input logic [PORT_W-1:0] plc_evt_quiet_placed_port,

    // Granted words per queued grant record
    input logic                map_sts_grant_valid,
    input logic [  PORT_W-1:0] map_sts_grant_port,
    input logic [TENANT_W-1:0] map_sts_grant_tenant,
    input logic [  WORD_W-1:0] map_sts_grant_words,

    // Tenant results at the end of a surplus phase
    input logic                 tns_sts_stat_valid,
    input logic [BeatWidth-1:0] tns_sts_stat,

    // Host reads
    input  logic                                 reg_sts_read_valid,
    input  logic                                 reg_sts_read_snapshot,
    input  logic [    PORT_W-1:0]                reg_sts_read_port,
    input  logic [StatIndexW-1:0]                reg_sts_read_index,
    output logic                                 sts_reg_read_done,
    output logic [  IndWords-1:0][DataWidth-1:0] sts_reg_read_data
);

  // ---------------------------------------------------------------------------
  // Widths and entry layout
  // ---------------------------------------------------------------------------

  localparam int LiveEntries = TENANTS + 1;
  localparam int Entries = 2 * LiveEntries;
  localparam int EntryW = $clog2(Entries);
  localparam int EntryWidth = IndWords * DataWidth;
  localparam logic [EntryW-1:0] PortEntry = EntryW'(TENANTS);
  localparam logic [EntryW-1:0] SnapshotBase = EntryW'(LiveEntries);

  // Accumulators cover one flush interval plus the initialization sweep
  localparam int GrantAccW = 24;
  localparam int SurplusAccW = SURPLUS_W + 1;
  localparam int StarvedAccW = 2;
  localparam int EventAccW = 6;
  localparam int DroppedAccW = EventAccW + 1;

  typedef struct packed {
    logic [DataWidth-1:0] starved_frames;
    logic [DataWidth-1:0] unmet_words;
    logic [DataWidth-1:0] surplus_words;
    logic [DataWidth-1:0] granted_words;
  } tenant_entry_t;

  typedef struct packed {
    logic [7:0]  quiet_placed;
    logic [7:0]  quiet_deferred;
    logic [7:0]  commits_rejected;
    logic [7:0]  commits_accepted;
    logic [15:0] stale;
    logic [15:0] dropped;
    logic [15:0] late_hints;
    logic [15:0] overruns;
    logic [31:0] frames;
  } port_entry_t;

  typedef struct packed {
    logic [GrantAccW-1:0]   granted;
    logic [SurplusAccW-1:0] surplus;
    logic [UnmetWidth-1:0]  unmet;
    logic [StarvedAccW-1:0] starved;
  } tenant_acc_t;

  typedef struct packed {
    logic [EventAccW-1:0]   frames;
    logic [EventAccW-1:0]   overruns;
    logic [EventAccW-1:0]   late_hints;
    logic [DroppedAccW-1:0] dropped;
    logic [EventAccW-1:0]   stale;
    logic [EventAccW-1:0]   commits_accepted;
    logic [EventAccW-1:0]   commits_rejected;
    logic [EventAccW-1:0]   quiet_deferred;
    logic [EventAccW-1:0]   quiet_placed;
  } port_acc_t;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic              sweep_active_q;
  logic [EntryW-1:0] sweep_index_q;

  ccd_init_sweep #(
      .COUNT(Entries)
  ) u_init_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_active(sweep_active_q),
      .sweep_index (sweep_index_q)
  );

  assign sts_seq_init_done = !sweep_active_q;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [WORD_W-1:0]   words;
  } grant_in_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [TENANT_W-1:0]   tenant;
    logic [SURPLUS_W-1:0]  surplus;
    logic [UnmetWidth-1:0] unmet;
    logic                  starved;
  } tenant_in_t;

  grant_in_t              grant_q;
  tenant_in_t             tenant_q;
  logic       [PORTS-1:0] build_q;
  logic       [PORTS-1:0] overrun_q;
  logic       [PORTS-1:0] late_q;
  logic       [PORTS-1:0] ing_dropped_q;
  logic       [PORTS-1:0] plc_dropped_q;
  logic       [PORTS-1:0] stale_q;
  logic       [PORTS-1:0] accepted_q;
  logic       [PORTS-1:0] rejected_q;
  logic       [PORTS-1:0] deferred_q;
  logic       [PORTS-1:0] placed_q;

  function automatic logic [PORTS-1:0] port_bit(logic valid, logic [PORT_W-1:0] port);
    return valid ? (PORTS'(1) << port) : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_q       <= '0;
      overrun_q     <= '0;
      late_q        <= '0;
      ing_dropped_q <= '0;
      plc_dropped_q <= '0;
      stale_q       <= '0;
      accepted_q    <= '0;
      rejected_q    <= '0;
      deferred_q    <= '0;
      placed_q      <= '0;
    end else begin
      build_q       <= port_bit(seq_evt_build, seq_evt_build_port);
      overrun_q     <= port_bit(seq_evt_overrun, seq_evt_overrun_port);
      late_q        <= port_bit(plc_evt_late, plc_evt_late_port);
      ing_dropped_q <= port_bit(ing_evt_dropped, ing_evt_dropped_port);
      plc_dropped_q <= port_bit(plc_evt_dropped, plc_evt_dropped_port);
      stale_q       <= port_bit(ing_evt_stale, ing_evt_stale_port);
      accepted_q    <= port_bit(cfg_evt_commit_done, cfg_evt_commit_done_port);
      rejected_q    <= port_bit(cfg_evt_commit_rejected, cfg_evt_commit_rejected_port);
      deferred_q    <= port_bit(plc_evt_quiet_deferred, plc_evt_quiet_deferred_port);
      placed_q      <= port_bit(plc_evt_quiet_placed, plc_evt_quiet_placed_port);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.valid  <= 1'b0;
      tenant_q.valid <= 1'b0;
    end else begin
      grant_q.valid  <= map_sts_grant_valid;
      tenant_q.valid <= tns_sts_stat_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.port   <= '0;
      grant_q.tenant <= '0;
      grant_q.words  <= '0;
    end else if (map_sts_grant_valid) begin
      grant_q.port   <= map_sts_grant_port;
      grant_q.tenant <= map_sts_grant_tenant;
      grant_q.words  <= map_sts_grant_words;
    end
  end

  // Beat layout of the tenant scheduler: port, tenant, surplus, unmet, starved
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic [STAT_W-1:0]   surplus_words;
    logic [STAT_W-1:0]   unmet_words;
    logic                starved;
  } beat_t;

  beat_t beat;

  assign beat = tns_sts_stat;

  logic unused_surplus_high;
  assign unused_surplus_high = ^beat.surplus_words[STAT_W-1:SURPLUS_W];

  // A tenant gets at most one frame of surplus words, which fits SURPLUS_W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_q.port    <= '0;
      tenant_q.tenant  <= '0;
      tenant_q.surplus <= '0;
      tenant_q.unmet   <= '0;
      tenant_q.starved <= 1'b0;
    end else if (tns_sts_stat_valid) begin
      tenant_q.port    <= beat.port;
      tenant_q.tenant  <= beat.tenant;
      tenant_q.surplus <= beat.surplus_words[SURPLUS_W-1:0];
      tenant_q.unmet   <= beat.unmet_words;
      tenant_q.starved <= beat.starved;
    end
  end


  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------

  logic        [TENANT_W-1:0] flush_tenant_q   [PORTS];
  tenant_acc_t                tenant_acc_q     [PORTS] [TENANTS];
  port_acc_t                  port_acc_q       [PORTS];
  tenant_acc_t                flush_tenant_acc;
  port_acc_t                  flush_port_acc;
  logic                       flush_now;

  // A port is flushed in its wheel cycle; the accumulator restarts from the
  // increments of that same cycle, so no event is lost.
  assign flush_now = !sweep_active_q;
  assign flush_tenant_acc = tenant_acc_q[seq_wheel_port][flush_tenant_q[seq_wheel_port]];
  assign flush_port_acc = port_acc_q[seq_wheel_port];

  // Flush selects are decoded a cycle ahead from the next wheel port, which
  // keeps the wheel decode off the accumulator adders. The wheel steps by one
  // every cycle, and the checker holds it to that.
  logic [PORT_W-1:0]              wheel_next;
  logic                           flush_next;
  logic [ PORTS-1:0]              flush_port_q;
  logic [ PORTS-1:0][TENANTS-1:0] flush_select_q;

  assign wheel_next = seq_wheel_port + 1'b1;
  assign flush_next = !sweep_active_q || (sweep_index_q == EntryW'(Entries - 1));

  for (genvar port = 0; port < PORTS; port++) begin : g_acc
    logic flush_port;

    assign flush_port = flush_port_q[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_port_q[port]   <= 1'b0;
        flush_select_q[port] <= '0;
      end else begin
        flush_port_q[port] <= flush_next && (wheel_next == PORT_W'(port));
        for (int tenant = 0; tenant < TENANTS; tenant++) begin
          flush_select_q[port][tenant] <= flush_next && (wheel_next == PORT_W'(port)) &&
              (flush_tenant_q[port] == TENANT_W'(tenant));
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_tenant_q[port] <= '0;
      end else if (flush_port) begin
        flush_tenant_q[port] <= flush_tenant_q[port] + 1'b1;
      end
    end

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic        flush_here;
      logic        grant_here;
      logic        tenant_here;
      tenant_acc_t base;

      assign flush_here = flush_select_q[port][tenant];
      assign grant_here = grant_q.valid && (grant_q.port == PORT_W'(port)) &&
          (grant_q.tenant == TENANT_W'(tenant));
      assign tenant_here = tenant_q.valid && (tenant_q.port == PORT_W'(port)) &&
          (tenant_q.tenant == TENANT_W'(tenant));
      assign base = flush_here ? '0 : tenant_acc_q[port][tenant];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tenant_acc_q[port][tenant] <= '0;
        end else if (flush_here || grant_here || tenant_here) begin
          tenant_acc_q[port][tenant].granted <= base.granted +
              (grant_here ? GrantAccW'(grant_q.words) : '0);
          tenant_acc_q[port][tenant].surplus <= base.surplus +
              (tenant_here ? SurplusAccW'(tenant_q.surplus) : '0);
          tenant_acc_q[port][tenant].unmet <= base.unmet + (tenant_here ? tenant_q.unmet : '0);
          tenant_acc_q[port][tenant].starved <= base.starved +
              StarvedAccW'(tenant_here && tenant_q.starved);
        end
      end
    end

    port_acc_t port_base;

    assign port_base = flush_port ? '0 : port_acc_q[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_acc_q[port] <= '0;
      end else begin
        port_acc_q[port].frames <= port_base.frames + EventAccW'(build_q[port]);
        port_acc_q[port].overruns <= port_base.overruns + EventAccW'(overrun_q[port]);
        port_acc_q[port].late_hints <= port_base.late_hints + EventAccW'(late_q[port]);
        port_acc_q[port].dropped <= port_base.dropped + DroppedAccW'(ing_dropped_q[port]) +
            DroppedAccW'(plc_dropped_q[port]);
        port_acc_q[port].stale <= port_base.stale + EventAccW'(stale_q[port]);
        port_acc_q[port].commits_accepted <= port_base.commits_accepted +
            EventAccW'(accepted_q[port]);
        port_acc_q[port].commits_rejected <= port_base.commits_rejected +
            EventAccW'(rejected_q[port]);
        port_acc_q[port].quiet_deferred <= port_base.quiet_deferred + EventAccW'(deferred_q[port]);
        port_acc_q[port].quiet_placed <= port_base.quiet_placed + EventAccW'(placed_q[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update pipeline
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
  } flush_t;

  flush_t                         flush_s1;
  flush_t                         flush_s2;
  logic                           flush_valid_s3;
  logic          [    PORT_W-1:0] flush_port_s3;
  tenant_acc_t                    tenant_acc_s1;
  port_acc_t                      port_acc_s1;
  port_acc_t                      port_acc_s2;
  tenant_entry_t                  tenant_sum_s2;
  port_entry_t                    port_sum_s3;
  logic          [EntryWidth-1:0] ram_read_data  [PORTS];
  tenant_entry_t                  tenant_read_s1;
  port_entry_t                    port_read_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_s1 <= '0;
      flush_s2 <= '0;
      flush_valid_s3 <= 1'b0;
      flush_port_s3 <= '0;
    end else begin
      flush_s1 <= '{
          valid: flush_now,
          port: seq_wheel_port,
          tenant: flush_tenant_q[seq_wheel_port]
      };
      flush_s2 <= flush_s1;
      flush_valid_s3 <= flush_s2.valid;
      flush_port_s3 <= flush_s2.port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_acc_s1 <= '0;
      port_acc_s1   <= '0;
      port_acc_s2   <= '0;
    end else begin
      tenant_acc_s1 <= flush_now ? flush_tenant_acc : '0;
      port_acc_s1   <= flush_now ? flush_port_acc : '0;
      port_acc_s2   <= port_acc_s1;
    end
  end

  assign tenant_read_s1 = ram_read_data[flush_s1.port];
  assign port_read_s2   = ram_read_data[flush_s2.port];

  // Counters wrap, and each field of the port entry wraps on its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_sum_s2 <= '0;
    end else if (flush_s1.valid) begin
      tenant_sum_s2.granted_words  <= tenant_read_s1.granted_words +
          DataWidth'(tenant_acc_s1.granted);
      tenant_sum_s2.surplus_words  <= tenant_read_s1.surplus_words +
          DataWidth'(tenant_acc_s1.surplus);
      tenant_sum_s2.unmet_words <= tenant_read_s1.unmet_words + tenant_acc_s1.unmet;
      tenant_sum_s2.starved_frames <= tenant_read_s1.starved_frames +
          DataWidth'(tenant_acc_s1.starved);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_sum_s3 <= '0;
    end else if (flush_s2.valid) begin
      port_sum_s3.frames <= port_read_s2.frames + 32'(port_acc_s2.frames);
      port_sum_s3.overruns <= port_read_s2.overruns + 16'(port_acc_s2.overruns);
      port_sum_s3.late_hints <= port_read_s2.late_hints + 16'(port_acc_s2.late_hints);
      port_sum_s3.dropped <= port_read_s2.dropped + 16'(port_acc_s2.dropped);
      port_sum_s3.stale <= port_read_s2.stale + 16'(port_acc_s2.stale);
      port_sum_s3.commits_accepted <= port_read_s2.commits_accepted +
          8'(port_acc_s2.commits_accepted);
      port_sum_s3.commits_rejected <= port_read_s2.commits_rejected +
          8'(port_acc_s2.commits_rejected);
      port_sum_s3.quiet_deferred <= port_read_s2.quiet_deferred + 8'(port_acc_s2.quiet_deferred);
      port_sum_s3.quiet_placed <= port_read_s2.quiet_placed + 8'(port_acc_s2.quiet_placed);
    end
  end

  // ---------------------------------------------------------------------------
  // Host read and snapshot copy
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    logic                  snapshot;
    logic [PORT_W-1:0]     port;
    logic [StatIndexW-1:0] index;
  } host_read_t;

  host_read_t              host_q;
  logic                    host_s4;
  logic       [PORT_W-1:0] host_port_s5;
  logic                    host_s5;
  logic       [ PORTS-1:0] snapshot_active_q;
  logic       [EntryW-1:0] snapshot_entry_q  [PORTS];
  logic                    copy_s5;
  logic                    copy_s6;
  logic       [PORT_W-1:0] copy_port_s6;
  logic       [EntryW-1:0] copy_entry_s5;
  logic       [EntryW-1:0] copy_entry_s6;
  logic       [PORT_W-1:0] wheel_s4;
  logic       [PORT_W-1:0] wheel_s5;

  // Offsets are counted from the wheel cycle: port (wheel - 4) is in offset 4
  assign wheel_s4 = seq_wheel_port - PORT_W'(4);
  assign wheel_s5 = seq_wheel_port - PORT_W'(5);
  assign host_s4 = host_q.valid && (host_q.port == wheel_s4) && !sweep_active_q;
  assign copy_s5 = snapshot_active_q[wheel_s5] && !sweep_active_q;
  assign copy_entry_s5 = snapshot_entry_q[wheel_s5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q <= '0;
    end else if (reg_sts_read_valid) begin
      host_q <= '{
          valid: 1'b1,
          snapshot: reg_sts_read_snapshot,
          port: reg_sts_read_port,
          index: reg_sts_read_index
      };
    end else if (host_s4) begin
      host_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_s5      <= 1'b0;
      host_port_s5 <= '0;
    end else begin
      host_s5 <= host_s4;
      if (host_s4) begin
        host_port_s5 <= host_q.port;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_reg_read_done <= 1'b0;
      sts_reg_read_data <= '0;
    end else begin
      sts_reg_read_done <= host_s5;
      if (host_s5) begin
        sts_reg_read_data <= ram_read_data[host_port_s5];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_snapshot
    logic start;
    logic step;

    assign start = accepted_q[port];
    assign step  = copy_s5 && (wheel_s5 == PORT_W'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapshot_active_q[port] <= 1'b0;
        snapshot_entry_q[port]  <= '0;
      end else if (start) begin
        snapshot_active_q[port] <= 1'b1;
        snapshot_entry_q[port]  <= '0;
      end else if (step) begin
        snapshot_active_q[port] <= (snapshot_entry_q[port] != PortEntry);
        snapshot_entry_q[port]  <= snapshot_entry_q[port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_s6       <= 1'b0;
      copy_port_s6  <= '0;
      copy_entry_s6 <= '0;
    end else begin
      copy_s6 <= copy_s5;
      if (copy_s5) begin
        copy_port_s6  <= wheel_s5;
        copy_entry_s6 <= copy_entry_s5;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter RAMs
  // ---------------------------------------------------------------------------

  // The port entry of a snapshot is read after the accepting sync has
  // counted its build and the commit itself, so both are taken off the copy.
  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic                         ram_enable;
    logic                         ram_write;
    logic        [    EntryW-1:0] ram_address;
    logic        [EntryWidth-1:0] ram_write_data;
    port_entry_t                  live_port;
    port_entry_t                  snapshot_port;
    logic        [EntryWidth-1:0] snapshot_data;

    assign live_port = ram_read_data[port];

    always_comb begin
      snapshot_port                  = live_port;
      snapshot_port.frames           = live_port.frames - 1'b1;
      snapshot_port.commits_accepted = live_port.commits_accepted - 1'b1;
    end

    assign snapshot_data = (copy_entry_s6 == PortEntry) ? snapshot_port : ram_read_data[port];

    always_comb begin
      ram_enable     = 1'b0;
      ram_write      = 1'b0;
      ram_address    = '0;
      ram_write_data = '0;
      if (sweep_active_q) begin
        ram_enable  = 1'b1;
        ram_write   = 1'b1;
        ram_address = sweep_index_q;
      end else if (flush_port_q[port]) begin
        ram_enable  = 1'b1;
        ram_address = EntryW'(flush_tenant_q[port]);
      end else if (flush_s1.valid && flush_s1.port == PORT_W'(port)) begin
        ram_enable  = 1'b1;
        ram_address = PortEntry;
      end else if (flush_s2.valid && flush_s2.port == PORT_W'(port)) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = EntryW'(flush_s2.tenant);
        ram_write_data = tenant_sum_s2;
      end else if (flush_valid_s3 && flush_port_s3 == PORT_W'(port)) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = PortEntry;
        ram_write_data = port_sum_s3;
      end else if (host_s4 && host_q.port == PORT_W'(port)) begin
        ram_enable = 1'b1;
        ram_address = host_q.snapshot ? SnapshotBase + EntryW'(host_q.index) :
            EntryW'(host_q.index);
      end else if (copy_s5 && wheel_s5 == PORT_W'(port)) begin
        ram_enable  = 1'b1;
        ram_address = copy_entry_s5;
      end else if (copy_s6 && copy_port_s6 == PORT_W'(port)) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = SnapshotBase + copy_entry_s6;
        ram_write_data = snapshot_data;
      end
    end

    ccd_ram_sp #(
        .DEPTH(Entries),
        .WIDTH(EntryWidth)
    ) u_counter_ram (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .client_ram_enable_s0    (ram_enable),
        .client_ram_write_s0     (ram_write),
        .client_ram_address_s0   (ram_address),
        .client_ram_write_data_s0(ram_write_data),
        .ram_client_read_data_s1 (ram_read_data[port])
    );
  end

endmodule
