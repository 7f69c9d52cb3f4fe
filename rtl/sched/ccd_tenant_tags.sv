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
  // Tag increments: INC(q, WC), or the boundary products
  // ==========================================================================

  turn_t                    turn_s4;
  charge_t                  charge_s5;
  logic                     inc_valid_s4;
  logic                     grain_valid_s4;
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
  assign grain_valid_s4 = tns_tags_valid_s4 && turn_s4.turn == TURN_BOUNDARY;
  assign tenant_weight_s4 = WSUM_W'(turn_s4.weight);
  assign total_weight_s4 = (turn_s4.turn == TURN_BOUNDARY) ? WSUM_W'(turn_s4.weight) :
                           WSUM_W'(turn_s4.weight_total);
  assign tenant_words_s5 = INC_WORD_W'(charge_s5.tenant_words);
  assign total_words_s5 = INC_WORD_W'(charge_s5.total_words);

  ccd_tag_inc u_tenant_inc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .caller_inc_valid_s0 (grain_valid_s4),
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

  // ==========================================================================
  // Exact tenant charge: floor(n / w[t]) and n mod w[t]
  // ==========================================================================

  localparam int unsigned RemainderW = WEIGHT_W;
  localparam int unsigned ChargeWordW = 13;
  localparam int unsigned MultiplierW = 26;
  localparam int unsigned MultiplierLowW = 13;
  localparam int unsigned MultiplierHighW = MultiplierW - MultiplierLowW;
  localparam int unsigned DividendW = 25;
  localparam int unsigned ShiftW = 3;
  localparam int unsigned ProductW = DividendW + MultiplierW + 1;
  localparam int unsigned QuotientW = DividendW;

  typedef logic [2**WEIGHT_VAL_W-1:0][MultiplierW-1:0] multiplier_table_t;
  typedef logic [2**WEIGHT_VAL_W-1:0][ShiftW-1:0] shift_table_t;

  // M[w] = ceil(2^(25 + e) / w) with e = ceil(log2(w)), for w from 1 to 64
  function automatic multiplier_table_t build_multiplier_table();
    multiplier_table_t table_value;
    table_value = '0;
    for (longint unsigned weight = 1; weight <= (2 ** WEIGHT_W); weight++) begin
      longint unsigned scale;
      scale = longint'(1) << (DividendW + $clog2(weight));
      table_value[weight] = MultiplierW'((scale + weight - 1) / weight);
    end
    return table_value;
  endfunction

  function automatic shift_table_t build_shift_table();
    shift_table_t table_value;
    table_value = '0;
    for (int unsigned weight = 1; weight <= (2 ** WEIGHT_W); weight++) begin
      table_value[weight] = ShiftW'($clog2(weight));
    end
    return table_value;
  endfunction

  localparam multiplier_table_t MultiplierTable = build_multiplier_table();
  localparam shift_table_t ShiftTable = build_shift_table();

  typedef struct packed {
    logic [MultiplierW-1:0]  multiplier;
    logic [ShiftW-1:0]       shift;
    logic [RemainderW-1:0]   remainder;
    logic [WEIGHT_VAL_W-1:0] weight;
  } divide_operands_t;

  typedef struct packed {
    logic [ChargeWordW+MultiplierLowW-1:0]  product_low;
    logic [ChargeWordW+MultiplierHighW-1:0] product_high;
    logic [RemainderW+MultiplierW-1:0]      product_remainder;
    logic [ShiftW-1:0]                      shift;
    logic [RemainderW-1:0]                  remainder;
    logic [WEIGHT_VAL_W-1:0]                weight;
  } divide_products_t;

  typedef struct packed {
    logic [QuotientW-1:0]    quotient;
    logic [RemainderW-1:0]  remainder;
    logic [WEIGHT_VAL_W-1:0] weight;
  } divide_result_t;

  logic             [      PORTS-1:0][TENANTS-1:0][RemainderW-1:0] remainder_stored;
  logic             [      PORTS-1:0][TENANTS-1:0][RemainderW-1:0] remainder_read;
  logic             [      PORTS-1:0][TENANTS-1:0][  WEIGHT_W-1:0] weight_before;
  logic                                                            divide_valid_s4;
  divide_operands_t                                                divide_s5;
  logic             [ChargeWordW-1:0]                              charge_words_s5;
  divide_products_t                                                divide_s6;
  logic             [   ProductW-1:0]                              product_s6;
  logic             [  QuotientW-1:0]                              quotient_s6;
  divide_result_t                                                  divide_s7;

  // A weight changed by a flip that the boundary has not yet seen reads as
  // a zero remainder. This keeps r[t] below w[t] for any dispatch that a
  // surplus phase cut by an overrun might still make in that window.
  for (genvar port = 0; port < PORTS; port++) begin : g_remainder_read
    for (genvar tenant = 0; tenant < TENANTS; tenant++) begin : g_tenant
      assign remainder_read[port][tenant] =
          (weight_before[port][tenant] == cfg_all_tenant[port][tenant].weight) ?
          remainder_stored[port][tenant] : '0;
    end
  end

  // Stage 4: table lookup and remainder read
  assign divide_valid_s4 = tns_tags_valid_s4 && turn_s4.turn == TURN_DISPATCH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_s5 <= '0;
    end else if (divide_valid_s4) begin
      divide_s5 <= '{
          multiplier: MultiplierTable[turn_s4.weight],
          shift: ShiftTable[turn_s4.weight],
          remainder: remainder_read[turn_s4.port][turn_s4.tenant],
          weight: turn_s4.weight
      };
    end
  end

  // Stage 5: partial products of n * M[w], with n = 4,096 * q + r[t]
  assign charge_words_s5 = ChargeWordW'(charge_s5.tenant_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_s6 <= '0;
    end else if (tns_tags_valid_s5) begin
      divide_s6 <= '{
          product_low: charge_words_s5 * divide_s5.multiplier[MultiplierLowW-1:0],
          product_high: charge_words_s5 * divide_s5.multiplier[MultiplierW-1:MultiplierLowW],
          product_remainder: divide_s5.remainder * divide_s5.multiplier,
          shift: divide_s5.shift,
          remainder: divide_s5.remainder,
          weight: divide_s5.weight
      };
    end
  end

  // Stage 6: sum and shift by 25 + e
  assign product_s6 = (ProductW'(divide_s6.product_low) << TAG_FRAC) +
                      (ProductW'(divide_s6.product_high) << (TAG_FRAC + MultiplierLowW)) +
                      ProductW'(divide_s6.product_remainder);
  assign quotient_s6 = QuotientW'(product_s6 >> (DividendW + 32'(divide_s6.shift)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_s7 <= '0;
    end else if (valid_s6) begin
      divide_s7 <= '{
          quotient: quotient_s6,
          remainder: divide_s6.remainder,
          weight: divide_s6.weight
      };
    end
  end

  // Stage 7: the low six bits of n are r[t], because 4,096 * q has none
  tag_t                  charge_s7;
  logic [RemainderW-1:0] remainder_charged_s7;

  assign charge_s7 = TAG_W'(divide_s7.quotient);
  assign remainder_charged_s7 = divide_s7.remainder -
                                RemainderW'(divide_s7.quotient[RemainderW-1:0] *
                                             divide_s7.weight[RemainderW-1:0]);

  // Charge and clamp side by side. The clamp wins when the charged tag lies
  // after it, that is when clamp - (start + charge) is negative, and equal
  // tags keep the charge.
  tag_t                  start_charged_s7;
  tag_t                  clamp_over_s7;
  logic                  clamp_wins_s7;
  tag_t                  start_new_s7;
  logic [RemainderW-1:0] remainder_new_s7;
  tag_t                  vtime_new_s7;

  assign start_charged_s7 = tag_s7.start + charge_s7;
  assign clamp_over_s7 = tag_s7.clamp_gap - charge_s7;
  assign clamp_wins_s7 = tag_s7.from_min && clamp_over_s7[TAG_W-1];
  assign start_new_s7 = clamp_wins_s7 ? tag_s7.clamp : start_charged_s7;
  assign remainder_new_s7 = clamp_wins_s7 ? '0 : remainder_charged_s7;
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
      logic newly_enabled;
      logic held_back;
      logic start_behind;
      logic weight_changed;

      assign boundary_first = tns_tags_boundary_first[port];
      assign config_enable = cfg_all_tenant[port][tenant].enable;
      assign newly_enabled = config_enable && !enabled_before[tenant];
      assign held_back = !tcs_tns_backlogged[port][tenant] || tns_tags_low_tokens[port][tenant];
      assign start_behind = tag_le(
          tags_tns_start[port][tenant], tags_tns_vtime[port]
      ) && tags_tns_start[port][tenant] != tags_tns_vtime[port];
      assign weight_changed = weight_before[port][tenant] != cfg_all_tenant[port][tenant].weight;

      // Start tag: boundary clamps and dispatch charges
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_tns_start[port][tenant] <= '0;
        end else if (boundary_first) begin
          if (newly_enabled || (held_back && start_behind)) begin
            tags_tns_start[port][tenant] <= tags_tns_vtime[port];
          end
        end else if (start_write_s7[port][tenant]) begin
          tags_tns_start[port][tenant] <= start_new_s7;
        end
      end

      // Charge remainder, cleared with every move of the start tag to V and
      // on a weight change
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          remainder_stored[port][tenant] <= '0;
        end else if (boundary_first) begin
          if (newly_enabled || (held_back && start_behind) || weight_changed) begin
            remainder_stored[port][tenant] <= '0;
          end
        end else if (start_write_s7[port][tenant]) begin
          remainder_stored[port][tenant] <= remainder_new_s7;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enabled_before[tenant]      <= 1'b0;
          weight_before[port][tenant] <= '0;
        end else if (boundary_first) begin
          enabled_before[tenant]      <= config_enable;
          weight_before[port][tenant] <= cfg_all_tenant[port][tenant].weight;
        end
      end

      // Boundary products INC(l, w) and INC(max_alloc, w)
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
  assign unused_valid = ^{tenant_inc_valid_s7, total_inc_valid_s7, divide_s7.weight[WEIGHT_VAL_W-1],
                          product_s6};

  logic unused_fields;
  assign unused_fields = ^{turn_s4, charge_s5};

endmodule
