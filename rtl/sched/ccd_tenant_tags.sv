// ============================================================================
// ccd_tenant_tags.sv  Tenant start tags, virtual time and tag increments
// ============================================================================

module ccd_tenant_tags
  import ccd_pkg::*;
  import ccd_sched_pkg::*;
  import ccd_tenant_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tenant_cfg_t [PORTS-1:0][TENANTS-1:0] cfg_all_tenant,
    input  logic        [PORTS-1:0][TENANTS-1:0] tcs_tns_backlogged,
    input  logic        [PORTS-1:0]              tns_tags_boundary_first,
    input  logic        [PORTS-1:0][TENANTS-1:0] tns_tags_low_tokens,
    input  logic                                 tns_tags_valid_s4,
    input  turn_t                                tns_tags_turn_s4,
    input  logic                                 tns_tags_valid_s5,
    input  charge_t                              tns_tags_charge_s5,
    output tag_t        [PORTS-1:0][TENANTS-1:0] tags_tns_start,
    output tag_t        [PORTS-1:0][TENANTS-1:0] tags_tns_grain_inc,
    output tag_t        [PORTS-1:0]              tags_tns_vtime,
    output logic        [PORTS-1:0]              tags_tns_boundary_done_s7,
    output logic        [PORTS-1:0][TENANTS-1:0] tags_tns_start_write_s7,
    output tag_t                                 tags_tns_start_read_s7
);

  // ==========================================================================
  // Tag increments: INC(q, w[t]) and INC(q, WC), or the boundary products
  // ==========================================================================

  turn_t                    turn_s4;
  charge_t                  charge_s5;
  logic                     inc_valid_s4;
  logic    [    WSUM_W-1:0] tenant_weight_s4;
  logic    [    WSUM_W-1:0] total_weight_s4;
  logic    [INC_WORD_W-1:0] tenant_words_s5;
  logic    [INC_WORD_W-1:0] total_words_s5;
  logic                     tenant_inc_valid_s7;
  logic                     total_inc_valid_s7;
  tag_t                     tenant_inc_s7;
  tag_t                     total_inc_s7;

  assign turn_s4 = tns_tags_turn_s4;
  assign charge_s5 = tns_tags_charge_s5;
  assign inc_valid_s4 = tns_tags_valid_s4 &&
                        (turn_s4.turn == TURN_DISPATCH || turn_s4.turn == TURN_BOUNDARY);
  assign tenant_weight_s4 = WSUM_W'(turn_s4.weight);
  assign total_weight_s4 = (turn_s4.turn == TURN_BOUNDARY) ? WSUM_W'(turn_s4.weight) :
                           WSUM_W'(turn_s4.weight_total);
  assign tenant_words_s5 = INC_WORD_W'(charge_s5.tenant_words);
  assign total_words_s5 = INC_WORD_W'(charge_s5.total_words);

  ccd_tag_inc u_tenant_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (inc_valid_s4),
      .caller_inc_weight_s0(tenant_weight_s4),
      .caller_inc_words_s1 (tenant_words_s5),
      .inc_caller_valid_s3 (tenant_inc_valid_s7),
      .inc_caller_value_s3 (tenant_inc_s7)
  );

  ccd_tag_inc u_total_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (inc_valid_s4),
      .caller_inc_weight_s0(total_weight_s4),
      .caller_inc_words_s1 (total_words_s5),
      .inc_caller_valid_s3 (total_inc_valid_s7),
      .inc_caller_value_s3 (total_inc_s7)
  );

  // ==========================================================================
  // Stages 6 and 7
  // ==========================================================================

  // The start tag is read at stage 5 rather than stage 7. Nothing writes the
  // tags of a port between its turn at stage 3 and its own stage-7 write,
  // because boundary clamps happen only in the port's stage-3 slot and the
  // previous turn of the port wrote eight cycles earlier.
  typedef struct packed {
    turn_e               turn;
    logic [PORT_W-1:0]   port;
    logic [TENANT_W-1:0] tenant;
    logic                dispatch;
    logic                write_vtime;
    logic                from_min;
    tag_t                vtime_step;
    tag_t                clamp;
    tag_t                start;
  } tag_stage_t;

  // Stage 7 keeps only the operands of the final adds
  typedef struct packed {
    logic dispatch;
    logic from_min;
    tag_t vtime_step;
    tag_t clamp;
    tag_t start;
    tag_t clamp_gap;
  } tag_write_t;

  tag_t       [PORTS-1:0][TENANTS-1:0] max_alloc_inc;
  tag_stage_t                          tag_s6;
  tag_write_t                          tag_s7;
  logic                                valid_s6;
  logic       [PORTS-1:0][TENANTS-1:0] start_write_s7;
  logic       [PORTS-1:0][TENANTS-1:0] inc_write_s7;
  logic       [PORTS-1:0]              vtime_write_s7;
  logic       [PORTS-1:0]              boundary_done_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= tns_tags_valid_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s6 <= '0;
    end else if (tns_tags_valid_s5) begin
      tag_s6 <= '{
          turn: charge_s5.turn,
          port: charge_s5.port,
          tenant: charge_s5.tenant,
          dispatch: charge_s5.dispatch,
          write_vtime: charge_s5.write_vtime,
          from_min: charge_s5.from_min,
          vtime_step: charge_s5.vtime_step,
          clamp: charge_s5.vtime_step + max_alloc_inc[charge_s5.port][charge_s5.tenant],
          start: tags_tns_start[charge_s5.port][charge_s5.tenant]
      };
    end
  end

  // Clamp distance, so stage 7 compares with one add beside the charge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s7 <= '0;
    end else if (valid_s6) begin
      tag_s7 <= '{
          dispatch: tag_s6.dispatch,
          from_min: tag_s6.from_min,
          vtime_step: tag_s6.vtime_step,
          clamp: tag_s6.clamp,
          start: tag_s6.start,
          clamp_gap: tag_s6.clamp - tag_s6.start
      };
    end
  end

  // Write enables decoded a cycle early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_write_s7   <= '0;
      inc_write_s7     <= '0;
      vtime_write_s7   <= '0;
      boundary_done_s7 <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic own_s6;
        own_s6 = valid_s6 && tag_s6.port == PORT_W'(port);
        vtime_write_s7[port] <= own_s6 && tag_s6.write_vtime;
        boundary_done_s7[port] <= own_s6 && tag_s6.turn == TURN_BOUNDARY &&
                                  tag_s6.tenant == TENANT_W'(TENANTS - 1);
        for (int tenant = 0; tenant < TENANTS; tenant++) begin
          start_write_s7[port][tenant] <= own_s6 && tag_s6.tenant == TENANT_W'(tenant) &&
                                          tag_s6.dispatch;
          inc_write_s7[port][tenant] <= own_s6 && tag_s6.tenant == TENANT_W'(tenant) &&
                                        tag_s6.turn == TURN_BOUNDARY;
        end
      end
    end
  end

  // Charge and clamp side by side. The clamp wins when the charged tag lies
  // after it, that is when clamp - (start + inc) is negative.
  tag_t start_charged_s7;
  tag_t clamp_over_s7;
  tag_t start_new_s7;
  tag_t vtime_new_s7;

  assign start_charged_s7 = tag_s7.start + tenant_inc_s7;
  assign clamp_over_s7 = tag_s7.clamp_gap - tenant_inc_s7;
  assign start_new_s7 = (tag_s7.from_min && clamp_over_s7[TAG_W-1]) ? tag_s7.clamp :
                        start_charged_s7;
  assign vtime_new_s7 = tag_s7.vtime_step + (tag_s7.dispatch ? total_inc_s7 : '0);

  // ==========================================================================
  // Tag registers
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [TENANTS-1:0] enabled_before;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tags_tns_vtime[port] <= '0;
      end else if (vtime_write_s7[port]) begin
        tags_tns_vtime[port] <= vtime_new_s7;
      end
    end

    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      logic boundary_first;
      logic config_enable;

      assign boundary_first = tns_tags_boundary_first[port];
      assign config_enable  = cfg_all_tenant[port][tenant].enable;

      // Start tag: boundary clamps and dispatch charges
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_tns_start[port][tenant] <= '0;
        end else if (boundary_first) begin
          if (config_enable && !enabled_before[tenant]) begin
            tags_tns_start[port][tenant] <= tags_tns_vtime[port];
          end else if (!tcs_tns_backlogged[port][tenant] || tns_tags_low_tokens[port][tenant]) begin
            tags_tns_start[port][tenant] <=
                tag_max(tags_tns_start[port][tenant], tags_tns_vtime[port]);
          end
        end else if (start_write_s7[port][tenant]) begin
          tags_tns_start[port][tenant] <= start_new_s7;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enabled_before[tenant] <= 1'b0;
        end else if (boundary_first) begin
          enabled_before[tenant] <= config_enable;
        end
      end

      // Boundary products INC(grain, w) and INC(max_alloc, w)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_tns_grain_inc[port][tenant] <= '0;
          max_alloc_inc[port][tenant]      <= '0;
        end else if (inc_write_s7[port][tenant]) begin
          tags_tns_grain_inc[port][tenant] <= tenant_inc_s7;
          max_alloc_inc[port][tenant]      <= total_inc_s7;
        end
      end
    end
  end

  assign tags_tns_boundary_done_s7 = boundary_done_s7;
  assign tags_tns_start_write_s7 = start_write_s7;
  assign tags_tns_start_read_s7 = tag_s7.start;

  logic unused_valid;
  assign unused_valid = ^{tenant_inc_valid_s7, total_inc_valid_s7};

  logic unused_fields;
  assign unused_fields = ^{turn_s4, charge_s5};

endmodule
