// =============================================================================
// nfm_exact_checker.sv : nfm_exact stream and pipeline assertions
// =============================================================================

module nfm_exact_checker
  import nfm_pkg::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH   = EXACT_WAY_ENTRIES,
    parameter int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic                    parse_exact_valid,
    input logic                    parse_exact_ready,
    input parsed_t                 parse_exact_parsed,
    input logic                    cmd_exact_op_valid,
    input logic                    cmd_exact_op_ready,
    input table_op_t               cmd_exact_op,
    input logic                    exact_cmd_result_valid,
    input logic                    exact_rcache_op_valid,
    input logic                    exact_rcache_op_ready,
    input record_op_t              exact_rcache_op,
    input logic                    exact_out_delivery_valid,
    input logic                    exact_out_delivery_ready,
    input delivery_t               exact_out_delivery,
    input logic                    exact_pbuf_free_valid,
    input logic                    exact_pbuf_free_ready,
    input logic       [CELL_W-1:0] exact_pbuf_free_handle,

    input logic                                               stage_advance,
    input logic                                               running,
    input logic                                               clear_active,
    input logic           [EXACT_WAYS-1:0]                    way_enable_s3,
    input logic           [EXACT_WAYS-1:0]                    way_write_enable_s3,
    input logic                                               read_s3,
    input logic           [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] hash_index_s3,
    input logic                                               op_due,
    input logic           [           5:0]                    op_wait,
    input logic                                               rcache_push,
    input logic                                               rcache_full,
    input logic                                               out_push,
    input logic                                               out_full,
    input logic                                               free_push,
    input logic                                               free_full,
    input logic                                               rule_mark_s3,
    input logic                                               item_valid_s4_q,
    input mark_sequence_t                                     exact_cmd_mark_sequence
);

  localparam logic [EXACT_INDEX_W-1:0] INDEX_END = EXACT_INDEX_W'(EXACT_WAY_DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Input streams
  // ===========================================================================

  a_parse_hold :
  assert property (parse_exact_valid && !parse_exact_ready |=> parse_exact_valid && $stable(
      parse_exact_parsed
  ));

  a_rule_mark_is_marker :
  assert property (parse_exact_valid && parse_exact_parsed.rule_mark |-> parse_exact_parsed.marker);

  a_op_kind_legal :
  assert property (cmd_exact_op_valid |-> cmd_exact_op.kind <= TOP_FENCE);

  a_op_slot_in_range :
  assert property (cmd_exact_op_valid && cmd_exact_op.kind == TOP_WRITE_SLOT |->
                   cmd_exact_op.index < INDEX_END);

  a_op_stash_in_range :
  assert property (cmd_exact_op_valid && cmd_exact_op.kind == TOP_WRITE_STASH |->
                   32'(cmd_exact_op.stash_index) < EXACT_STASH_DEPTH);

  a_op_hold :
  assert property (cmd_exact_op_valid && !cmd_exact_op_ready |=> cmd_exact_op_valid && $stable(
      cmd_exact_op
  ));

  a_one_item_per_slot :
  assert property (!(parse_exact_valid && parse_exact_ready && cmd_exact_op_valid &&
                     cmd_exact_op_ready));

  a_ready_when_running :
  assert property (!running |-> !parse_exact_ready && !cmd_exact_op_ready);

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  a_no_op_while_clearing :
  assert property (clear_active |-> !cmd_exact_op_ready);

  a_op_wait_limit :
  assert property (op_wait <= 6'(TABLE_OP_AGE_LIMIT));

  a_due_op_granted :
  assert property (stage_advance && cmd_exact_op_valid && !clear_active && op_due |->
                   cmd_exact_op_ready);

  // ===========================================================================
  // Read point
  // ===========================================================================

  a_hash_in_range :
  assert property (read_s3 |-> hash_index_s3[0] < INDEX_END && hash_index_s3[1] < INDEX_END &&
                   hash_index_s3[2] < INDEX_END && hash_index_s3[3] < INDEX_END);

  a_ways_idle_in_stall :
  assert property (!stage_advance && !clear_active |-> way_enable_s3 == '0);

  a_one_way_written :
  assert property (!clear_active |-> $onehot0(way_write_enable_s3));

  a_write_enabled :
  assert property ((way_write_enable_s3 & ~way_enable_s3) == '0);

  a_result_on_advance :
  assert property (exact_cmd_result_valid |-> stage_advance);

  // ===========================================================================
  // Dispatch FIFOs and output streams
  // ===========================================================================

  a_rcache_no_overflow :
  assert property (!(rcache_push && rcache_full));
  a_out_no_overflow :
  assert property (!(out_push && out_full));
  a_free_no_overflow :
  assert property (!(free_push && free_full));

  a_rcache_hold :
  assert property (exact_rcache_op_valid && !exact_rcache_op_ready |=>
                   exact_rcache_op_valid && $stable(
      exact_rcache_op
  ));

  a_out_hold :
  assert property (exact_out_delivery_valid && !exact_out_delivery_ready |=>
                   exact_out_delivery_valid && $stable(
      exact_out_delivery
  ));

  a_free_hold :
  assert property (exact_pbuf_free_valid && !exact_pbuf_free_ready |=>
                   exact_pbuf_free_valid && $stable(
      exact_pbuf_free_handle
  ));

  a_delivery_kind :
  assert property (exact_out_delivery_valid |->
                   exact_out_delivery.kind inside {ACT_WHOLE, ACT_TRIM, ACT_HEADER});

  a_rcache_kind :
  assert property (exact_rcache_op_valid |-> exact_rcache_op.kind inside {ROP_UPDATE, ROP_FENCE});

  // ===========================================================================
  // Rule marks
  // ===========================================================================

  a_mark_sequence_source :
  assert property (!$stable(exact_cmd_mark_sequence) |-> $past(stage_advance && rule_mark_s3));

  a_mark_sequence_rising :
  assert property (!$stable(
      exact_cmd_mark_sequence
  ) |-> $signed(
      exact_cmd_mark_sequence - $past(exact_cmd_mark_sequence)
  ) > 0);

  a_mark_not_dispatched :
  assert property (stage_advance && rule_mark_s3 |=> !item_valid_s4_q);

endmodule

bind nfm_exact nfm_exact_checker #(
    .EXACT_WAY_DEPTH  (EXACT_WAY_DEPTH),
    .EXACT_STASH_DEPTH(EXACT_STASH_DEPTH)
) u_nfm_exact_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .parse_exact_valid       (parse_exact_valid),
    .parse_exact_ready       (parse_exact_ready),
    .parse_exact_parsed      (parse_exact_parsed),
    .cmd_exact_op_valid      (cmd_exact_op_valid),
    .cmd_exact_op_ready      (cmd_exact_op_ready),
    .cmd_exact_op            (cmd_exact_op),
    .exact_cmd_result_valid  (exact_cmd_result_valid),
    .exact_rcache_op_valid   (exact_rcache_op_valid),
    .exact_rcache_op_ready   (exact_rcache_op_ready),
    .exact_rcache_op         (exact_rcache_op),
    .exact_out_delivery_valid(exact_out_delivery_valid),
    .exact_out_delivery_ready(exact_out_delivery_ready),
    .exact_out_delivery      (exact_out_delivery),
    .exact_pbuf_free_valid   (exact_pbuf_free_valid),
    .exact_pbuf_free_ready   (exact_pbuf_free_ready),
    .exact_pbuf_free_handle  (exact_pbuf_free_handle),
    .stage_advance           (stage_advance),
    .running                 (u_dispatch.running_q),
    .clear_active            (clear_active),
    .way_enable_s3           (way_enable_s3),
    .way_write_enable_s3     (way_write_enable_s3),
    .read_s3                 (read_s3),
    .hash_index_s3           (hash_index_s3),
    .op_due                  (u_arb.op_due_s0),
    .op_wait                 (u_arb.op_wait_q),
    .rcache_push             (u_dispatch.u_rcache_fifo.push_valid),
    .rcache_full             (u_dispatch.rcache_full),
    .out_push                (u_dispatch.u_out_fifo.push_valid),
    .out_full                (u_dispatch.out_full),
    .free_push               (u_dispatch.u_free_fifo.push_valid),
    .free_full               (u_dispatch.free_full),
    .rule_mark_s3            (rule_mark_s3),
    .item_valid_s4_q         (item_valid_s4_q),
    .exact_cmd_mark_sequence (exact_cmd_mark_sequence)
);
