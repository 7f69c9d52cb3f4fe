// ============================================================================
// ccd_tenant_select.sv  Dispatch winner over sixteen tenants
// ============================================================================

module ccd_tenant_select
  import ccd_pkg::*;
#(
    parameter int unsigned WEIGHT_TOTAL_W = 11
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        tns_select_valid_s0,
    input  logic [       TENANTS-1:0]                   tns_select_candidate_s0,
    input  logic [       TENANTS-1:0]                   tns_select_eligible_s0,
    input  logic [       TENANTS-1:0]                   tns_select_min_rate_s0,
    input  tag_t [       TENANTS-1:0]                   tns_select_start_s0,
    input  tag_t [       TENANTS-1:0]                   tns_select_increment_s0,
    input  tag_t                                        tns_select_vtime_s0,
    input  logic [       TENANTS-1:0][WEIGHT_VAL_W-1:0] tns_select_weight_s0,
    output logic                                        select_tns_valid_s3,
    output logic                                        select_tns_winner_valid_s3,
    output logic [      TENANT_W-1:0]                   select_tns_winner_index_s3,
    output logic                                        select_tns_from_min_s3,
    output tag_t                                        select_tns_vtime_step_s3,
    output logic [WEIGHT_TOTAL_W-1:0]                   select_tns_weight_total_s3
);

  // ==========================================================================
  // Tree nodes
  // ==========================================================================

  localparam int unsigned LeafCount = TENANTS;

  typedef struct packed {
    logic                valid;
    logic [TENANT_W-1:0] index;
    tag_t                start;
    tag_t                finish;
  } node_t;

  function automatic logic tag_lt(tag_t a, tag_t b);
    return !tag_le(b, a);
  endfunction

  // Smallest start tag, then smallest finish tag, then lower index
  function automatic node_t pick_start(node_t left, node_t right);
    if (!right.valid) return left;
    if (!left.valid) return right;
    if (tag_lt(right.start, left.start)) return right;
    if (right.start == left.start && tag_lt(right.finish, left.finish)) return right;
    return left;
  endfunction

  function automatic logic pick_start_right(logic left_valid, tag_t left_start,
                                            tag_t left_increment, logic right_valid,
                                            tag_t right_start, tag_t right_increment);
    if (!right_valid) return 1'b0;
    if (!left_valid) return 1'b1;
    if (tag_lt(right_start, left_start)) return 1'b1;
    return right_start == left_start && tag_lt(right_increment, left_increment);
  endfunction

  // Right-hand pick of a pair on one tag, ties to the lower index (the left
  // input)
  function automatic logic tag_right(logic left_valid, tag_t left_tag, logic right_valid,
                                     tag_t right_tag);
    if (!right_valid) return 1'b0;
    if (!left_valid) return 1'b1;
    return tag_lt(right_tag, left_tag);
  endfunction

  // Four-way picks with exactly the result of two levels of pair picks. Every
  // pair that the second level may meet is compared beside the first level, so
  // only one tag compare lies in series. cross_right[{h, l}] decides node 2 + h
  // against node l.
  function automatic node_t pick_of_four(node_t [3:0] nodes, logic low_right, logic high_right,
                                         logic [3:0] cross_right);
    logic        high_wins;
    logic  [3:0] winner;
    node_t       picked;
    high_wins = (cross_right[0] && !high_right && !low_right) ||
                (cross_right[1] && !high_right && low_right) ||
                (cross_right[2] && high_right && !low_right) ||
                (cross_right[3] && high_right && low_right);
    winner[0] = !high_wins && !low_right;
    winner[1] = !high_wins && low_right;
    winner[2] = high_wins && !high_right;
    winner[3] = high_wins && high_right;
    picked = '0;
    for (int index = 0; index < 4; index++) begin
      picked = picked | (nodes[index] & {$bits(node_t) {winner[index]}});
    end
    return picked;
  endfunction

  function automatic node_t pick_finish_four(node_t [3:0] nodes);
    logic [3:0] cross_right;
    logic       low_right;
    logic       high_right;
    for (int index = 0; index < 4; index++) begin
      cross_right[index] = tag_right(
          nodes[index%2].valid,
          nodes[index%2].finish,
          nodes[2+index/2].valid,
          nodes[2+index/2].finish
      );
    end
    low_right  = tag_right(nodes[0].valid, nodes[0].finish, nodes[1].valid, nodes[1].finish);
    high_right = tag_right(nodes[2].valid, nodes[2].finish, nodes[3].valid, nodes[3].finish);
    return pick_of_four(nodes, low_right, high_right, cross_right);
  endfunction

  function automatic node_t pick_start_four(node_t [3:0] nodes);
    logic [3:0] cross_right;
    logic       low_right;
    logic       high_right;
    for (int index = 0; index < 4; index++) begin
      cross_right[index] = pick_start_right(
          nodes[index%2].valid,
          nodes[index%2].start,
          nodes[index%2].finish,
          nodes[2+index/2].valid,
          nodes[2+index/2].start,
          nodes[2+index/2].finish
      );
    end
    low_right = pick_start_right(
        nodes[0].valid,
        nodes[0].start,
        nodes[0].finish,
        nodes[1].valid,
        nodes[1].start,
        nodes[1].finish
    );
    high_right = pick_start_right(
        nodes[2].valid,
        nodes[2].start,
        nodes[2].finish,
        nodes[3].valid,
        nodes[3].start,
        nodes[3].finish
    );
    return pick_of_four(nodes, low_right, high_right, cross_right);
  endfunction

  function automatic node_t pick_start_value_four(node_t [3:0] nodes);
    logic [3:0] cross_right;
    logic       low_right;
    logic       high_right;
    for (int index = 0; index < 4; index++) begin
      cross_right[index] = tag_right(nodes[index%2].valid, nodes[index%2].start,
                                     nodes[2+index/2].valid, nodes[2+index/2].start);
    end
    low_right  = tag_right(nodes[0].valid, nodes[0].start, nodes[1].valid, nodes[1].start);
    high_right = tag_right(nodes[2].valid, nodes[2].start, nodes[3].valid, nodes[3].start);
    return pick_of_four(nodes, low_right, high_right, cross_right);
  endfunction

  localparam int unsigned PairCount = LeafCount / 2;

  node_t [LeafCount-1:0] leaf_s0;
  logic  [PairCount-1:0] pair_right_s0;

  always_comb begin
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      leaf_s0[tenant] = '{
          valid: tns_select_candidate_s0[tenant],
          index: TENANT_W'(tenant),
          start: tns_select_start_s0[tenant],
          finish: tns_select_start_s0[tenant] + tns_select_increment_s0[tenant]
      };
    end
  end

  // First level of the start tree, decided on the leaves. With equal starts
  // the finish order is the order of the increments, so the sum is not waited for.
  always_comb begin
    for (int pair = 0; pair < PairCount; pair++) begin
      pair_right_s0[pair] = pick_start_right(
        tns_select_candidate_s0[2*pair],
        tns_select_start_s0[2*pair],
        tns_select_increment_s0[2*pair],
        tns_select_candidate_s0[2*pair+1],
        tns_select_start_s0[2*pair+1],
        tns_select_increment_s0[2*pair+1]
      );
    end
  end


  logic                                    valid_s1;
  tag_t                                    vtime_s1;
  node_t [LeafCount-1:0]                   leaf_s1;
  logic  [PairCount-1:0]                   pair_right_s1;
  logic  [  TENANTS-1:0]                   eligible_s1;
  logic  [  TENANTS-1:0]                   min_rate_s1;
  logic  [  TENANTS-1:0][WEIGHT_VAL_W-1:0] weight_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= tns_select_valid_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_s1      <= '0;
      leaf_s1       <= '0;
      pair_right_s1 <= '0;
      eligible_s1   <= '0;
      min_rate_s1   <= '0;
      weight_s1     <= '0;
    end else if (tns_select_valid_s0) begin
      vtime_s1      <= tns_select_vtime_s0;
      leaf_s1       <= leaf_s0;
      pair_right_s1 <= pair_right_s0;
      eligible_s1   <= tns_select_eligible_s0 & tns_select_candidate_s0;
      min_rate_s1   <= tns_select_min_rate_s0 & tns_select_candidate_s0;
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        weight_s1[tenant] <= tns_select_candidate_s0[tenant] ? tns_select_weight_s0[tenant] : '0;
      end
    end
  end

  // ==========================================================================
  // Stage 1: three comparator trees, sixteen to four
  // ==========================================================================

  localparam int unsigned QuarterCount = 4;

  node_t [QuarterCount-1:0] min_rate_quarter_s1;
  node_t [QuarterCount-1:0] eligible_quarter_s1;
  node_t [QuarterCount-1:0] start_quarter_s1;

  always_comb begin
    node_t min_rate_leaf[LeafCount];
    node_t eligible_leaf[LeafCount];
    node_t half_a;
    node_t half_b;
    for (int leaf = 0; leaf < LeafCount; leaf++) begin
      min_rate_leaf[leaf] = leaf_s1[leaf];
      min_rate_leaf[leaf].valid = min_rate_s1[leaf];
      eligible_leaf[leaf] = leaf_s1[leaf];
      eligible_leaf[leaf].valid = eligible_s1[leaf];
    end
    for (int quarter = 0; quarter < QuarterCount; quarter++) begin
      min_rate_quarter_s1[quarter] = pick_finish_four(
        {
          min_rate_leaf[4*quarter+3],
          min_rate_leaf[4*quarter+2],
          min_rate_leaf[4*quarter+1],
          min_rate_leaf[4*quarter]
        }
      );
      eligible_quarter_s1[quarter] = pick_finish_four(
        {
          eligible_leaf[4*quarter+3],
          eligible_leaf[4*quarter+2],
          eligible_leaf[4*quarter+1],
          eligible_leaf[4*quarter]
        }
      );
      half_a = pair_right_s1[2*quarter] ? leaf_s1[4*quarter+1] : leaf_s1[4*quarter];
      half_b = pair_right_s1[2*quarter+1] ? leaf_s1[4*quarter+3] : leaf_s1[4*quarter+2];
      start_quarter_s1[quarter] = pick_start(half_a, half_b);
    end
  end

  // Candidate weight total, an adder tree
  logic [WEIGHT_TOTAL_W-1:0] weight_total_s1;

  always_comb begin
    logic [WEIGHT_TOTAL_W-1:0] level[2*TENANTS];
    for (int tenant = 0; tenant < TENANTS; tenant++) begin
      level[TENANTS+tenant] = WEIGHT_TOTAL_W'(weight_s1[tenant]);
    end
    for (int node = TENANTS - 1; node > 0; node--) begin
      level[node] = level[2*node] + level[2*node+1];
    end
    level[0] = '0;
    weight_total_s1 = level[1];
  end

  logic                       valid_s2;
  tag_t                       vtime_s2;
  node_t [  QuarterCount-1:0] min_rate_quarter_s2;
  node_t [  QuarterCount-1:0] eligible_quarter_s2;
  node_t [  QuarterCount-1:0] start_quarter_s2;
  logic  [WEIGHT_TOTAL_W-1:0] weight_total_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vtime_s2            <= '0;
      min_rate_quarter_s2 <= '0;
      eligible_quarter_s2 <= '0;
      start_quarter_s2    <= '0;
      weight_total_s2     <= '0;
    end else if (valid_s1) begin
      vtime_s2            <= vtime_s1;
      min_rate_quarter_s2 <= min_rate_quarter_s1;
      eligible_quarter_s2 <= eligible_quarter_s1;
      start_quarter_s2    <= start_quarter_s1;
      weight_total_s2     <= weight_total_s1;
    end
  end

  // ==========================================================================
  // Stage 2: four to one and the winner
  // ==========================================================================

  node_t min_rate_best_s2;
  node_t eligible_best_s2;
  node_t start_best_s2;
  logic winner_valid_s2;
  logic [TENANT_W-1:0] winner_index_s2;
  tag_t vtime_step_s2;
  node_t start_min_s2;
  logic eligible_any_s2;

  always_comb begin
    min_rate_best_s2 = pick_finish_four(min_rate_quarter_s2);
    eligible_best_s2 = pick_finish_four(eligible_quarter_s2);
    start_best_s2 = pick_start_four(start_quarter_s2);

    // A candidate at or before V keeps V, otherwise V moves to the smallest
    // start. Ties do not change the start value, so V uses a tree without them.
    start_min_s2 = pick_start_value_four(start_quarter_s2);
    eligible_any_s2 = eligible_quarter_s2[0].valid || eligible_quarter_s2[1].valid ||
                      eligible_quarter_s2[2].valid || eligible_quarter_s2[3].valid;
    vtime_step_s2 = eligible_any_s2 ? vtime_s2 : start_min_s2.start;
    winner_valid_s2 = start_quarter_s2[0].valid || start_quarter_s2[1].valid ||
                      start_quarter_s2[2].valid || start_quarter_s2[3].valid;
    if (min_rate_best_s2.valid) begin
      winner_index_s2 = min_rate_best_s2.index;
    end else if (eligible_best_s2.valid) begin
      winner_index_s2 = eligible_best_s2.index;
    end else begin
      winner_index_s2 = start_best_s2.index;
    end
  end

  // ==========================================================================
  // Stage 3 registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_tns_valid_s3 <= 1'b0;
    end else begin
      select_tns_valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_tns_winner_valid_s3 <= 1'b0;
      select_tns_winner_index_s3 <= '0;
      select_tns_from_min_s3     <= 1'b0;
      select_tns_vtime_step_s3   <= '0;
      select_tns_weight_total_s3 <= '0;
    end else if (valid_s2) begin
      select_tns_winner_valid_s3 <= winner_valid_s2;
      select_tns_winner_index_s3 <= winner_index_s2;
      select_tns_from_min_s3     <= min_rate_best_s2.valid;
      select_tns_vtime_step_s3   <= vtime_step_s2;
      select_tns_weight_total_s3 <= weight_total_s2;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_tags;
  assign unused_tags = ^{min_rate_best_s2.start, min_rate_best_s2.finish, eligible_best_s2.start,
                         eligible_best_s2.finish, start_best_s2.finish, start_best_s2.start, start_best_s2.valid,
                         start_min_s2.index, start_min_s2.finish, start_min_s2.valid,
                         eligible_best_s2.valid};

endmodule
