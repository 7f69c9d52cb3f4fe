// =============================================================================
// ccd_stats.sv
// Live and snapshot counters per port
// =============================================================================

// Tenant counters add into small accumulators, which are folded into the
// counter RAM of their port one tenant per wheel turn. The port counters are
// registers. Each sync captures the port counters as they stood at the sync,
// and an accepted commit writes that capture into the snapshot. The tenant
// rows of a snapshot are written by the first fold of each row after the
// boundary phase, or after the flip when the sync was an overrun, because no
// tenant count of the new build can arrive before the pass has ended.
//
// Slot plan of bank p, in cycles after the wheel cycle of port p:
//
//   offset  counter RAM
//   0       read tenant entry
//   2       write tenant entry
//   3       write tenant snapshot entry
//   4       host read
//   5       write port snapshot entry
module ccd_stats
  import ccd_pkg::*;
#(
    localparam int DataWidth  = 32,
    localparam int IndWords   = 4,
    localparam int StatIndexW = 5,
    localparam int UnmetWidth = STAT_W,
    localparam int BeatWidth  = PORT_W + TENANT_W + 2 * STAT_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic   [PORT_W-1:0] seq_wheel_port,
    input logic   [ PORTS-1:0] frame_sync,
    input phase_e [ PORTS-1:0] seq_all_phase,
    input logic   [ PORTS-1:0] cfg_all_flip,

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

  // Live tenant rows, then the snapshot rows of the tenants and the port
  localparam int Entries = TENANTS + TENANTS + 1;
  localparam int EntryW = $clog2(Entries);
  localparam int EntryWidth = IndWords * DataWidth;
  localparam logic [StatIndexW-1:0] PortRow = StatIndexW'(TENANTS);
  localparam logic [EntryW-1:0] SnapshotBase = EntryW'(TENANTS);
  localparam logic [EntryW-1:0] SnapshotPort = EntryW'(TENANTS + TENANTS);

  // Accumulators cover one flush interval plus the initialization sweep
  localparam int GrantAccW = 24;
  localparam int SurplusAccW = SURPLUS_W + 1;
  localparam int StarvedAccW = 2;

  // A report is dropped two cycles after its transfer and a hint three, so
  // report drops take one more stage to line up with the hints. Capturing the
  // port counters five cycles after the sync then takes exactly the records
  // transferred up to the sync cycle. Build and overrun events come two to
  // nine cycles after their sync, and three more stages keep them out of the
  // capture.
  localparam int CaptureDelay = 5;
  localparam int SyncEventDelay = 3;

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

  grant_in_t                                  grant_q;
  tenant_in_t                                 tenant_q;
  logic       [         PORTS-1:0]            build_q;
  logic       [         PORTS-1:0]            overrun_q;
  logic       [         PORTS-1:0]            late_q;
  logic       [         PORTS-1:0]            ing_dropped_q;
  logic       [         PORTS-1:0]            ing_dropped_aligned_q;
  logic       [         PORTS-1:0]            plc_dropped_q;
  logic       [         PORTS-1:0]            stale_q;
  logic       [         PORTS-1:0]            accepted_q;
  logic       [         PORTS-1:0]            rejected_q;
  logic       [         PORTS-1:0]            deferred_q;
  logic       [         PORTS-1:0]            placed_q;
  logic       [  CaptureDelay-1:0][PORTS-1:0] sync_delay_q;
  logic       [SyncEventDelay-1:0][PORTS-1:0] build_delay_q;
  logic       [SyncEventDelay-1:0][PORTS-1:0] overrun_delay_q;

  function automatic logic [PORTS-1:0] port_bit(logic valid, logic [PORT_W-1:0] port);
    return valid ? (PORTS'(1) << port) : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_q               <= '0;
      overrun_q             <= '0;
      late_q                <= '0;
      ing_dropped_q         <= '0;
      ing_dropped_aligned_q <= '0;
      plc_dropped_q         <= '0;
      stale_q               <= '0;
      accepted_q            <= '0;
      rejected_q            <= '0;
      deferred_q            <= '0;
      placed_q              <= '0;
    end else begin
      build_q               <= port_bit(seq_evt_build, seq_evt_build_port);
      overrun_q             <= port_bit(seq_evt_overrun, seq_evt_overrun_port);
      late_q                <= port_bit(plc_evt_late, plc_evt_late_port);
      ing_dropped_q         <= port_bit(ing_evt_dropped, ing_evt_dropped_port);
      ing_dropped_aligned_q <= ing_dropped_q;
      plc_dropped_q         <= port_bit(plc_evt_dropped, plc_evt_dropped_port);
      stale_q               <= port_bit(ing_evt_stale, ing_evt_stale_port);
      accepted_q            <= cfg_all_flip;
      rejected_q            <= port_bit(cfg_evt_commit_rejected, cfg_evt_commit_rejected_port);
      deferred_q            <= port_bit(plc_evt_quiet_deferred, plc_evt_quiet_deferred_port);
      placed_q              <= port_bit(plc_evt_quiet_placed, plc_evt_quiet_placed_port);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_delay_q    <= '0;
      build_delay_q   <= '0;
      overrun_delay_q <= '0;
    end else begin
      sync_delay_q    <= {sync_delay_q[CaptureDelay-2:0], frame_sync};
      build_delay_q   <= {build_delay_q[SyncEventDelay-2:0], build_q};
      overrun_delay_q <= {overrun_delay_q[SyncEventDelay-2:0], overrun_q};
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
  // Port counters and the capture at each sync
  // ---------------------------------------------------------------------------

  port_entry_t [PORTS-1:0] live_port_q;
  port_entry_t [PORTS-1:0] capture_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic build;
    logic overrun;
    logic counted;

    assign build = build_delay_q[SyncEventDelay-1][port];
    assign overrun = overrun_delay_q[SyncEventDelay-1][port];
    assign counted = build || overrun || late_q[port] || ing_dropped_aligned_q[port] ||
        plc_dropped_q[port] || stale_q[port] || accepted_q[port] || rejected_q[port] ||
        deferred_q[port] || placed_q[port];

    // Counters wrap, and each field wraps on its own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_port_q[port] <= '0;
      end else if (counted) begin
        live_port_q[port].frames <= live_port_q[port].frames + 32'(build);
        live_port_q[port].overruns <= live_port_q[port].overruns + 16'(overrun);
        live_port_q[port].late_hints <= live_port_q[port].late_hints + 16'(late_q[port]);
        live_port_q[port].dropped <= live_port_q[port].dropped +
            16'(ing_dropped_aligned_q[port]) + 16'(plc_dropped_q[port]);
        live_port_q[port].stale <= live_port_q[port].stale + 16'(stale_q[port]);
        live_port_q[port].commits_accepted <= live_port_q[port].commits_accepted +
            8'(accepted_q[port]);
        live_port_q[port].commits_rejected <= live_port_q[port].commits_rejected +
            8'(rejected_q[port]);
        live_port_q[port].quiet_deferred <= live_port_q[port].quiet_deferred + 8'(deferred_q[port]);
        live_port_q[port].quiet_placed <= live_port_q[port].quiet_placed + 8'(placed_q[port]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_q[port] <= '0;
      end else if (sync_delay_q[CaptureDelay-1][port]) begin
        capture_q[port] <= live_port_q[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tenant accumulators
  // ---------------------------------------------------------------------------

  logic        [TENANT_W-1:0] flush_tenant_q   [PORTS];
  tenant_acc_t                tenant_acc_q     [PORTS] [TENANTS];
  tenant_acc_t                flush_tenant_acc;
  logic                       flush_now;

  // A port is flushed in its wheel cycle; the accumulator restarts from the
  // increments of that same cycle, so no event is lost.
  assign flush_now = !sweep_active_q;
  assign flush_tenant_acc = tenant_acc_q[seq_wheel_port][flush_tenant_q[seq_wheel_port]];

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
  end

  // ---------------------------------------------------------------------------
  // Snapshot copies
  // ---------------------------------------------------------------------------

  // The tenant copy of an accepted commit waits for the end of the boundary
  // phase, when the counts of the earlier builds have all reached the
  // accumulators. Each tenant row is then copied by its next fold.
  //
  // After an overrun sync the copy starts at once instead. An overrun that
  // cuts a surplus phase makes the tenant scheduler close that phase and send
  // its tenant beats before its own boundary work, which holds the boundary
  // phase past the copy limit. Those beats may then meet the copy, and which
  // of them the snapshot holds is left open by the specification.
  logic [PORTS-1:0]              tenant_copy_armed_q;
  logic [PORTS-1:0][TENANTS-1:0] tenant_copy_pending_q;
  logic [PORTS-1:0]              port_copy_pending_q;
  logic [PORTS-1:0]              port_copy_write;
  logic [PORTS-1:0]              sync_overrun_q;
  logic                          flush_copy;

  assign flush_copy = tenant_copy_pending_q[seq_wheel_port][flush_tenant_q[seq_wheel_port]];

  // Overrun events come two to nine cycles after their sync
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_overrun_q <= '0;
    end else begin
      sync_overrun_q <= (sync_overrun_q & ~frame_sync) | overrun_q;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_copy
    logic copy_start;

    assign copy_start = tenant_copy_armed_q[port] &&
        ((seq_all_phase[port] != PHASE_BOUNDARY) || sync_overrun_q[port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tenant_copy_armed_q[port] <= 1'b0;
      end else if (accepted_q[port]) begin
        tenant_copy_armed_q[port] <= 1'b1;
      end else if (copy_start) begin
        tenant_copy_armed_q[port] <= 1'b0;
      end
    end

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic copied;

      assign copied = flush_now && (seq_wheel_port == PORT_W'(port)) &&
          (flush_tenant_q[port] == TENANT_W'(tenant));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tenant_copy_pending_q[port][tenant] <= 1'b0;
        end else if (copy_start) begin
          tenant_copy_pending_q[port][tenant] <= 1'b1;
        end else if (copied) begin
          tenant_copy_pending_q[port][tenant] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_copy_pending_q[port] <= 1'b0;
      end else if (accepted_q[port]) begin
        port_copy_pending_q[port] <= 1'b1;
      end else if (port_copy_write[port]) begin
        port_copy_pending_q[port] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fold pipeline
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                valid;
    logic                copy;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
  } flush_t;

  flush_t                         flush_s1;
  flush_t                         flush_s2;
  logic                           copy_s3;
  logic          [    PORT_W-1:0] copy_port_s3;
  logic          [  TENANT_W-1:0] copy_tenant_s3;
  tenant_acc_t                    tenant_acc_s1;
  tenant_entry_t                  tenant_sum_s2;
  tenant_entry_t                  tenant_sum_s3;
  logic          [EntryWidth-1:0] ram_read_data  [PORTS];
  tenant_entry_t                  tenant_read_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_s1 <= '0;
      flush_s2 <= '0;
    end else begin
      flush_s1 <= '{
          valid: flush_now,
          copy: flush_now && flush_copy,
          port: seq_wheel_port,
          tenant: flush_tenant_q[seq_wheel_port]
      };
      flush_s2 <= flush_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_s3        <= 1'b0;
      copy_port_s3   <= '0;
      copy_tenant_s3 <= '0;
    end else begin
      copy_s3 <= flush_s2.copy;
      if (flush_s2.copy) begin
        copy_port_s3   <= flush_s2.port;
        copy_tenant_s3 <= flush_s2.tenant;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_acc_s1 <= '0;
    end else begin
      tenant_acc_s1 <= flush_now ? flush_tenant_acc : '0;
    end
  end

  assign tenant_read_s1 = ram_read_data[flush_s1.port];

  // Counters wrap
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
      tenant_sum_s3 <= '0;
    end else if (flush_s2.copy) begin
      tenant_sum_s3 <= tenant_sum_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Host read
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
  logic                    host_live_port_s5;
  logic                    host_s5;
  logic       [PORT_W-1:0] wheel_s4;
  logic       [PORT_W-1:0] wheel_s5;
  logic       [EntryW-1:0] host_address;

  // Offsets are counted from the wheel cycle: port (wheel - 4) is in offset 4
  assign wheel_s4 = seq_wheel_port - PORT_W'(4);
  assign wheel_s5 = seq_wheel_port - PORT_W'(5);
  assign host_s4 = host_q.valid && (host_q.port == wheel_s4) && !sweep_active_q;
  assign host_address = host_q.snapshot ? SnapshotBase + EntryW'(host_q.index) :
      EntryW'(host_q.index);

  for (genvar port = 0; port < PORTS; port++) begin : g_port_copy
    assign port_copy_write[port] = port_copy_pending_q[port] && !sweep_active_q &&
        (wheel_s5 == PORT_W'(port));
  end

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
      host_s5           <= 1'b0;
      host_port_s5      <= '0;
      host_live_port_s5 <= 1'b0;
    end else begin
      host_s5 <= host_s4;
      if (host_s4) begin
        host_port_s5      <= host_q.port;
        host_live_port_s5 <= !host_q.snapshot && (host_q.index == PortRow);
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
        sts_reg_read_data <= host_live_port_s5 ? live_port_q[host_port_s5] :
            ram_read_data[host_port_s5];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter RAMs
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_bank
    logic                  ram_enable;
    logic                  ram_write;
    logic [    EntryW-1:0] ram_address;
    logic [EntryWidth-1:0] ram_write_data;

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
      end else if (flush_s2.valid && flush_s2.port == PORT_W'(port)) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = EntryW'(flush_s2.tenant);
        ram_write_data = tenant_sum_s2;
      end else if (copy_s3 && copy_port_s3 == PORT_W'(port)) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = SnapshotBase + EntryW'(copy_tenant_s3);
        ram_write_data = tenant_sum_s3;
      end else if (host_s4 && host_q.port == PORT_W'(port)) begin
        ram_enable  = 1'b1;
        ram_address = host_address;
      end else if (port_copy_write[port]) begin
        ram_enable     = 1'b1;
        ram_write      = 1'b1;
        ram_address    = SnapshotPort;
        ram_write_data = capture_q[port];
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
