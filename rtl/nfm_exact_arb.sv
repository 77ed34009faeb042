// =============================================================================
// nfm_exact_arb.sv : lookup arbiter for packets and table operations
// =============================================================================

module nfm_exact_arb
  import nfm_pkg::*;
  import nfm_exact_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic stage_advance,
    input logic table_ready,

    input  logic    parse_exact_valid,
    output logic    parse_exact_ready,
    input  parsed_t parse_exact_parsed,

    input  logic      cmd_exact_op_valid,
    output logic      cmd_exact_op_ready,
    input  table_op_t cmd_exact_op,

    output logic         arb_item_valid_s0,
    output lookup_item_t arb_item_s0
);

  localparam int unsigned WAIT_W = $clog2(TABLE_OP_AGE_LIMIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(TABLE_OP_AGE_LIMIT);

  logic         [WAIT_W-1:0] op_wait_q;
  logic                      op_eligible_s0;
  logic                      op_due_s0;
  logic                      op_grant_s0;
  logic                      op_kind_legal_s0;
  logic                      packet_take_s0;
  table_write_t              op_write_s0;
  flow_key_t                 op_key_s0;

  // ===========================================================================
  // Grant: packets first, an op in an idle slot or once it is due
  // ===========================================================================

  assign op_eligible_s0     = cmd_exact_op_valid & table_ready;
  assign op_due_s0          = op_wait_q == WAIT_LIMIT;
  assign op_grant_s0        = stage_advance & op_eligible_s0 & (op_due_s0 | ~parse_exact_valid);
  assign cmd_exact_op_ready = op_grant_s0;
  assign parse_exact_ready  = stage_advance & ~(op_eligible_s0 & op_due_s0);
  assign packet_take_s0     = parse_exact_valid & parse_exact_ready;
  assign op_kind_legal_s0   = cmd_exact_op.kind <= TOP_FENCE;

  // Slots lost to packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wait_q <= '0;
    end else if (op_grant_s0) begin
      op_wait_q <= '0;
    end else if (stage_advance && op_eligible_s0 && !op_due_s0) begin
      op_wait_q <= op_wait_q + WAIT_W'(1);
    end
  end

  // ===========================================================================
  // Item build
  // ===========================================================================

  // Ops with an unknown kind are taken and dropped
  assign arb_item_valid_s0 = packet_take_s0 | (op_grant_s0 & op_kind_legal_s0);

  always_comb begin
    op_write_s0.way         = cmd_exact_op.way;
    op_write_s0.index       = cmd_exact_op.index;
    op_write_s0.stash_index = cmd_exact_op.stash_index;
    op_write_s0.wild_index  = cmd_exact_op.wild_index;
    if (cmd_exact_op.kind == TOP_WRITE_WILD) begin
      op_key_s0          = cmd_exact_op.rule.value;
      op_write_s0.valid  = cmd_exact_op.rule.valid;
      op_write_s0.mask   = cmd_exact_op.rule.mask;
      op_write_s0.action = cmd_exact_op.rule.action;
    end else begin
      op_key_s0          = cmd_exact_op.entry.key;
      op_write_s0.valid  = cmd_exact_op.entry.valid;
      op_write_s0.mask   = '0;
      op_write_s0.action = cmd_exact_op.entry.action;
    end
  end

  always_comb begin
    if (op_grant_s0) begin
      arb_item_s0.kind     = item_kind_e'(cmd_exact_op.kind);
      arb_item_s0.cmd_slot = cmd_exact_op.cmd_slot;
      arb_item_s0.walk     = cmd_exact_op.walk;
      arb_item_s0.packet   = packet_info_t'(PACKET_INFO_W'(op_write_s0));
      arb_item_s0.key      = op_key_s0;
    end else if (parse_exact_parsed.rule_mark) begin
      arb_item_s0.kind     = ITEM_RULE_MARK;
      arb_item_s0.cmd_slot = '0;
      arb_item_s0.walk     = '0;
      arb_item_s0.packet   = packet_info_t'(PACKET_INFO_W'(parse_exact_parsed.mark_sequence));
      arb_item_s0.key      = parse_exact_parsed.key;
    end else begin
      arb_item_s0.kind             = parse_exact_parsed.marker ? ITEM_MARKER : ITEM_PACKET;
      arb_item_s0.cmd_slot         = '0;
      arb_item_s0.walk             = '0;
      arb_item_s0.packet.rx_port   = parse_exact_parsed.rx_port;
      arb_item_s0.packet.timestamp = parse_exact_parsed.timestamp;
      arb_item_s0.packet.frame_len = parse_exact_parsed.frame_len;
      arb_item_s0.packet.handle    = parse_exact_parsed.handle;
      arb_item_s0.packet.header    = parse_exact_parsed.header;
      arb_item_s0.key              = parse_exact_parsed.key;
    end
  end

endmodule
