// =============================================================================
// nfm_wild.sv : 64 prioritized ternary rules
// =============================================================================

module nfm_wild
  import nfm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      exact_wild_advance,
    input flow_key_t exact_wild_key_s3,

    input logic                    exact_wild_write_valid,
    input logic       [WILD_W-1:0] exact_wild_write_index,
    input wild_rule_t              exact_wild_write_rule,

    output logic    wild_exact_hit_s6,
    output action_t wild_exact_action_s6
);

  localparam int unsigned GROUP_RULES = 8;
  localparam int unsigned GROUPS = WILD_RULES / GROUP_RULES;

  logic      [WILD_RULES-1:0] rule_valid_q;
  flow_key_t [WILD_RULES-1:0] rule_value_q;
  flow_key_t [WILD_RULES-1:0] rule_mask_q;
  action_t   [WILD_RULES-1:0] rule_action_q;

  logic      [WILD_RULES-1:0] match_s3;
  logic      [WILD_RULES-1:0] match_s4_q;

  logic      [    GROUPS-1:0] group_hit_s4;
  action_t   [    GROUPS-1:0] group_action_s4;
  logic      [    GROUPS-1:0] group_hit_s5_q;
  action_t   [    GROUPS-1:0] group_action_s5_q;

  logic                       hit_s5;
  action_t                    action_s5;

  // ===========================================================================
  // Rule storage
  // ===========================================================================

  for (genvar rule = 0; rule < WILD_RULES; rule++) begin : g_rule
    logic rule_write_s3;

    assign rule_write_s3 = exact_wild_write_valid && exact_wild_write_index == WILD_W'(rule);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rule_valid_q[rule] <= 1'b0;
      end else if (rule_write_s3) begin
        rule_valid_q[rule] <= exact_wild_write_rule.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (rule_write_s3) begin
        rule_value_q[rule]  <= exact_wild_write_rule.value;
        rule_mask_q[rule]   <= exact_wild_write_rule.mask;
        rule_action_q[rule] <= exact_wild_write_rule.action;
      end
    end

    // Ternary match at the read point
    assign match_s3[rule] = rule_valid_q[rule] &&
        ((exact_wild_key_s3 ^ rule_value_q[rule]) & rule_mask_q[rule]) == '0;
  end

  always_ff @(posedge clk) begin
    if (exact_wild_advance) begin
      match_s4_q <= match_s3;
    end
  end

  // ===========================================================================
  // Stage 4: first match within each group of eight
  // ===========================================================================

  // Actions are read one stage after the read point. A rule write issued in
  // the same cycle lands at the clock edge, after this read.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_RULES-1:0] lower_hit;
      logic [GROUP_RULES-1:0] first_hit;

      for (int member = 0; member < GROUP_RULES; member++) begin
        lower_hit[member] = |(match_s4_q[group*GROUP_RULES+:GROUP_RULES] &
            GROUP_RULES'((1 << member) - 1));
      end
      first_hit              = match_s4_q[group*GROUP_RULES+:GROUP_RULES] & ~lower_hit;

      group_hit_s4[group]    = |first_hit;
      group_action_s4[group] = '0;
      for (int member = 0; member < GROUP_RULES; member++) begin
        group_action_s4[group] |= first_hit[member] ? rule_action_q[group*GROUP_RULES+member] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exact_wild_advance) begin
      group_hit_s5_q    <= group_hit_s4;
      group_action_s5_q <= group_action_s4;
    end
  end

  // ===========================================================================
  // Stage 5: first group with a match
  // ===========================================================================

  always_comb begin
    logic [GROUPS-1:0] lower_group;
    logic [GROUPS-1:0] first_group;

    for (int group = 0; group < GROUPS; group++) begin
      lower_group[group] = |(group_hit_s5_q & GROUPS'((1 << group) - 1));
    end
    first_group = group_hit_s5_q & ~lower_group;

    hit_s5      = |first_group;
    action_s5   = '0;
    for (int group = 0; group < GROUPS; group++) begin
      action_s5 |= first_group[group] ? group_action_s5_q[group] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (exact_wild_advance) begin
      wild_exact_hit_s6    <= hit_s5;
      wild_exact_action_s6 <= action_s5;
    end
  end

endmodule
