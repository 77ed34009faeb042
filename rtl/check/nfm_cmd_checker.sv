// =============================================================================
// nfm_cmd_checker.sv : command engine assertions
// =============================================================================

// The checker samples rst_n for disable iff while the design uses it as an
// asynchronous reset, which is intended.
/* verilator lint_off SYNCASYNCNET */
module nfm_cmd_checker
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned RECORD_COUNT = RECORDS,
    localparam int unsigned COUNT_W      = $clog2(RECORD_COUNT) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 m_host_arvalid,
    input logic                 m_host_arready,
    input logic [   ADDR_W-1:0] m_host_araddr,
    input logic [          7:0] m_host_arlen,
    input logic                 m_host_rvalid,
    input logic                 m_host_rready,
    input logic [HOST_ID_W-1:0] m_host_rid,

    input logic                       cmd_exact_op_valid,
    input logic                       cmd_exact_op_ready,
    input table_op_t                  cmd_exact_op,
    input logic                       exact_cmd_result_valid,
    input logic                       exact_cmd_result_fence,
    input logic      [READ_TAG_W-1:0] exact_cmd_result_tag,

    input logic                        cmd_rcache_op_valid,
    input logic                        cmd_rcache_op_ready,
    input record_op_t                  cmd_rcache_op,
    input logic                        rcache_cmd_done_valid,
    input logic       [CMD_SLOT_W-1:0] rcache_cmd_done_slot,
    input logic                        cmd_rcache_flush_request,

    input logic        cmd_out_completion_valid,
    input logic        cmd_out_completion_ready,
    input completion_t cmd_out_completion,

    input logic         [CMD_OVERLAP-1:0]                   slot_search,
    input logic         [CMD_OVERLAP-1:0][CUCKOO_WALKS-1:0] walk_need,
    input logic         [CMD_OVERLAP-1:0][CUCKOO_WALKS-1:0] walk_pending,
    input logic         [  READ_TAGS-1:0]                   tag_busy,
    input logic         [  READ_TAGS-1:0]                   tag_drop,
    input logic         [  READ_TAGS-1:0]                   tag_move,
    input logic         [  READ_TAGS-1:0]                   tag_candidate,
    input logic                                             read_load,
    input logic         [ READ_TAG_W-1:0]                   read_tag,
    input logic                                             read_move,
    input logic                                             read_move_walk,
    input logic                                             command_walk_want,
    input logic         [CMD_OVERLAP-1:0]                   slot_valid,
    input logic         [CMD_OVERLAP-1:0]                   slot_issued,
    // Only the kinds are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_decoded_t [CMD_OVERLAP-1:0]                   slot_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [CMD_OVERLAP-1:0][ CMD_OVERLAP-1:0] slot_older,
    input logic         [CMD_OVERLAP-1:0][ CMD_OVERLAP-1:0] slot_conflict,
    input logic                                             commit_issued,
    input logic         [ CMD_SLOT_W-1:0]                   commit_pointer,
    input logic                                             side_finish,
    input logic         [ CMD_SLOT_W-1:0]                   side_finish_slot,
    input logic                                             retire_load,
    input logic         [ CMD_SLOT_W-1:0]                   retire_slot,
    input logic         [   CMD_SLOT_W:0]                   finished_count,
    input logic         [CMD_OVERLAP-1:0]                   slot_read_pending,
    input logic         [CMD_OVERLAP-1:0]                   slot_need_read,
    input logic         [CMD_OVERLAP-1:0]                   slot_have_result,
    input logic                                             record_push,
    input logic                                             record_full,
    input logic                                             record_flush_wait,
    input logic         [CMD_OVERLAP-1:0]                   record_entry_valid,
    input logic         [CMD_OVERLAP-1:0][     COUNT_W-1:0] record_remaining,
    input logic         [   CMD_FIFO_W:0]                   fifo_credits,
    input logic                                             decode_valid,
    input logic         [   CMD_FIFO_W:0]                   fifo_outstanding,
    input logic         [   CMD_FIFO_W:0]                   fifo_stored,
    input logic                                             fifo_push_pending,
    input logic                                             fifo_read_pending,
    input logic                                             fifo_out_valid,

    input logic                             cmd_rx_mark_request,
    input mark_sequence_t                   cmd_rx_mark_sequence,
    input mark_sequence_t                   exact_cmd_mark_sequence,
    input logic           [CMD_OVERLAP-1:0] slot_mark_passed,
    input logic                             commit_op_taken,
    input table_op_t                        commit_op,

    input logic                  move_drop,
    input logic [CMD_SLOT_W-1:0] move_drop_slot,
    input logic                  commit_idle,

    input logic                  plan_cycle,
    input logic                  touch_newest_pending,
    input logic                  touch_store_pending,
    input logic [CMD_SLOT_W-1:0] touch_store_slot,

    input logic        [CMD_OVERLAP-1:0] slot_abandon,
    input logic        [CMD_OVERLAP-1:0] slot_abandoned,
    input logic                          commit_finish,
    input cmd_status_e                   commit_status
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes hold until taken
  // ===========================================================================

  a_ar_stable :
  assert property (m_host_arvalid && !m_host_arready |=> m_host_arvalid && $stable(
      m_host_araddr
  ) && $stable(
      m_host_arlen
  ));

  a_op_stable :
  assert property (cmd_exact_op_valid && !cmd_exact_op_ready |=> cmd_exact_op_valid && $stable(
      cmd_exact_op
  ));

  a_record_stable :
  assert property (cmd_rcache_op_valid && !cmd_rcache_op_ready |=> cmd_rcache_op_valid && $stable(
      cmd_rcache_op
  ));

  a_completion_stable :
  assert property (cmd_out_completion_valid && !cmd_out_completion_ready
                   |=> cmd_out_completion_valid && $stable(
      cmd_out_completion
  ));

  // ===========================================================================
  // Read bursts
  // ===========================================================================

  a_burst_length :
  assert property (m_host_arvalid |-> m_host_arlen < 8'(CMD_OVERLAP));

  a_burst_in_page :
  assert property (m_host_arvalid |-> 13'(m_host_araddr[11:0]) + 13'({m_host_arlen, 6'b0}) < 13'd4096);

  a_read_id :
  assert property (m_host_rvalid |-> m_host_rid == HOST_ID_CMD_READ);

  a_read_taken :
  assert property (m_host_rvalid |-> m_host_rready);

  // Every command slot is a fetch credit, or holds a command that is
  // requested, being written, stored, being read, in the FIFO output, in
  // decode or in the slot itself. Stash moves hold no credit.
  logic [CMD_OVERLAP-1:0] command_slots;

  always_comb begin
    for (int s = 0; s < CMD_OVERLAP; s++) begin
      command_slots[s] = slot_valid[s] && slot_cmd[s].kind != KIND_STASH_MOVE;
    end
  end

  a_credit_places :
  assert property (32'(fifo_credits) + 32'(fifo_outstanding) + 32'(fifo_push_pending)
                   + 32'(fifo_stored) + 32'(fifo_read_pending) + 32'(fifo_out_valid)
                   + 32'(decode_valid) + $countones(
      command_slots
  ) == CMD_OVERLAP);

  // ===========================================================================
  // Slots
  // ===========================================================================

  a_result_expected :
  assert property (exact_cmd_result_valid && !exact_cmd_result_fence
                   |-> tag_busy[exact_cmd_result_tag]);

  // Every busy tag belongs to exactly one outstanding or dropped read
  a_tags_match_reads :
  assert property ($countones(
      tag_busy
  ) == $countones(
      slot_read_pending
  ) + $countones(
      walk_pending
  ) + $countones(
      tag_drop
  ));

  a_drop_busy :
  assert property ((tag_drop & ~tag_busy) == '0);

  // A read never takes a busy tag, and stash moves keep at most three reads out
  a_tag_free :
  assert property (read_load |-> !tag_busy[read_tag]);

  a_move_reads :
  assert property ($countones(tag_busy & tag_move) <= 3);

  a_move_walk_last :
  assert property (read_load && read_move_walk |-> !command_walk_want);

  a_move_read_alone :
  assert property (read_load && read_move |-> (tag_busy & ~tag_move & ~tag_candidate) == '0);

  a_done_expected :
  assert property (rcache_cmd_done_valid |-> record_entry_valid[rcache_cmd_done_slot]
                   && record_remaining[rcache_cmd_done_slot] != '0);

  a_one_read :
  assert property ((slot_read_pending & (slot_need_read | slot_have_result)) == '0);

  a_reads_in_valid_slots :
  assert property (((slot_read_pending | slot_need_read | slot_have_result | slot_search)
                    & ~slot_valid) == '0);

  // A walk has at most one read, and only while its slot searches
  for (genvar s = 0; s < CMD_OVERLAP; s++) begin : g_slot
    a_walk_one_read :
    assert property ((walk_need[s] & walk_pending[s]) == '0);

    a_walk_in_search :
    assert property (!slot_search[s] |-> (walk_need[s] | walk_pending[s]) == '0);

    a_search_after_candidate :
    assert property (slot_search[s] |-> !slot_read_pending[s] && !slot_need_read[s]);
  end

  a_search_has_no_plan :
  assert property ((slot_search & slot_have_result) == '0);

  a_op_kind :
  assert property (cmd_exact_op_valid |-> cmd_exact_op.kind <= TOP_FENCE);

  a_record_kind :
  assert property (cmd_rcache_op_valid |-> cmd_rcache_op.kind inside {ROP_EXPORT, ROP_EXPORT_RESET,
                                                                       ROP_INVALIDATE});

  a_flush_pulse :
  assert property (cmd_rcache_flush_request |=> !cmd_rcache_flush_request);

  a_completion_status :
  assert property (cmd_out_completion_valid |-> cmd_out_completion.status <= STATUS_UNSUPPORTED);

  a_record_slot :
  assert property (cmd_rcache_op_valid |-> record_entry_valid[cmd_rcache_op.cmd_slot]);

  // ===========================================================================
  // Command order
  // ===========================================================================

  logic [CMD_OVERLAP-1:0] issue_passes;
  logic [CMD_OVERLAP-1:0] side_passes;
  logic [CMD_OVERLAP-1:0] record_passes;
  logic                   age_broken;

  always_comb begin
    age_broken = 1'b0;
    for (int i = 0; i < CMD_OVERLAP; i++) begin
      issue_passes[i] = slot_valid[i] && !slot_issued[i] && slot_older[i][commit_pointer]
          && (slot_conflict[i][commit_pointer] || slot_cmd[i].kind == KIND_FENCE);
      side_passes[i] = slot_valid[i] && !slot_issued[i] && slot_older[i][side_finish_slot]
          && (slot_conflict[i][side_finish_slot] || slot_cmd[i].kind == KIND_FENCE);
      record_passes[i] = slot_valid[i] && !slot_issued[i] && slot_older[i][commit_pointer]
          && slot_cmd[i].kind inside {KIND_RECORD, KIND_FLUSH}
          && slot_cmd[commit_pointer].kind inside {KIND_RECORD, KIND_FLUSH};
      for (int j = 0; j < CMD_OVERLAP; j++) begin
        if (i != j && slot_valid[i] && slot_valid[j] && slot_older[i][j] == slot_older[j][i]) begin
          age_broken = 1'b1;
        end
      end
    end
  end

  // No command is issued past an older one on the same rule, or past a fence
  a_rule_order :
  assert property (commit_issued |-> issue_passes == '0);

  a_record_order :
  assert property (commit_issued |-> record_passes == '0);

  // A command beside a path finishes alone, past no older command on its rule
  a_side_order :
  assert property (side_finish |-> side_passes == '0);

  a_side_alone :
  assert property (side_finish |-> !commit_issued && side_finish_slot != commit_pointer
                   && slot_valid[side_finish_slot] && !slot_issued[side_finish_slot]);

  a_fence_alone :
  assert property (retire_load && slot_cmd[retire_slot].kind == KIND_FENCE
                   |-> slot_valid == CMD_OVERLAP'(1) << retire_slot && record_entry_valid == '0);

  a_record_queue_room :
  assert property (record_push |-> !record_full);

  // Record operations and flushes go out one command at a time
  a_record_one_issue :
  assert property (!(cmd_rcache_op_valid && record_flush_wait));

  a_age_total :
  assert property (!age_broken);

  a_finished_bound :
  assert property (32'(finished_count) <= CMD_OVERLAP);

  a_retire_valid :
  assert property (retire_load |-> slot_valid[retire_slot]);

  // ===========================================================================
  // Stash moves
  // ===========================================================================

  logic [CMD_OVERLAP-1:0] move_slots;

  always_comb begin
    for (int s = 0; s < CMD_OVERLAP; s++) begin
      move_slots[s] = slot_valid[s] && slot_cmd[s].kind == KIND_STASH_MOVE;
    end
  end

  a_two_moves :
  assert property ($countones(move_slots) <= 2);

  // A move gives up its slot only before its first write, and every read it
  // has in flight is dropped on return
  a_drop_before_write :
  assert property (move_drop |-> move_slots[move_drop_slot]
                   && (commit_pointer != move_drop_slot || commit_idle));

  for (genvar t = 0; t < READ_TAGS; t++) begin : g_drop_reads
    a_drop_reads :
    assert property (move_drop && tag_busy[t] && CMD_SLOT_W'(t / CUCKOO_WALKS) == move_drop_slot
                     |=> tag_drop[t] || !tag_busy[t]);
  end

  a_move_silent :
  assert property (retire_load |-> slot_cmd[retire_slot].kind != KIND_STASH_MOVE);

  a_move_no_conflict :
  assert property ((slot_conflict & {CMD_OVERLAP{move_slots}}) == '0);

  // ===========================================================================
  // Searches given up for a freed place
  // ===========================================================================

  // The search ends with its walk reads dropped, and the plan that follows
  // either takes a place or reads again
  for (genvar s = 0; s < CMD_OVERLAP; s++) begin : g_abandon
    a_abandon_searching :
    assert property (slot_abandon[s] |-> slot_search[s]);

    a_abandon_ends :
    assert property (slot_abandon[s] && !(move_drop && move_drop_slot == CMD_SLOT_W'(s))
                     |=> !slot_search[s] && slot_have_result[s] && walk_pending[s] == '0);
  end

  for (genvar t = 0; t < READ_TAGS; t++) begin : g_abandon_reads
    a_abandon_reads :
    assert property (slot_abandon[t / CUCKOO_WALKS] && tag_busy[t] && !tag_candidate[t]
                     |=> tag_drop[t] || !tag_busy[t]);
  end

  a_abandoned_no_fail :
  assert property (commit_finish && commit_status == STATUS_INSERT_FAIL
                   |-> !slot_abandoned[commit_pointer]);

  // ===========================================================================
  // Plan flags
  // ===========================================================================

  // The write and set compares land a cycle after the write or the read
  // result, so the plan cycle must follow a cycle with neither for its slot
  a_plan_write_compared :
  assert property (plan_cycle |-> !touch_newest_pending);

  a_plan_set_compared :
  assert property (plan_cycle |-> !(touch_store_pending && touch_store_slot == commit_pointer));

  // ===========================================================================
  // Rule-change barrier
  // ===========================================================================

  mark_sequence_t marks_pending;

  assign marks_pending = cmd_rx_mark_sequence - exact_cmd_mark_sequence;

  a_marks_outstanding :
  assert property (marks_pending <= mark_sequence_t'(127));

  a_mark_step :
  assert property (cmd_rx_mark_request |-> cmd_rx_mark_sequence == $past(
      cmd_rx_mark_sequence
  ) + 1'b1);

  a_mark_held :
  assert property (!cmd_rx_mark_request |-> $stable(cmd_rx_mark_sequence));

  // A table write or fence enters the output register only once its
  // command's marker has passed. A stash move can leave its slot before its
  // last write is taken by the table, so the check is made on entry.
  a_write_behind_mark :
  assert property (commit_op_taken && commit_op.kind != TOP_READ
                   |-> slot_mark_passed[commit_op.cmd_slot]);

endmodule

bind nfm_cmd nfm_cmd_checker #(
    .RECORD_COUNT(RECORD_COUNT)
) u_nfm_cmd_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .m_host_arvalid          (m_host_arvalid),
    .m_host_arready          (m_host_arready),
    .m_host_araddr           (m_host_araddr),
    .m_host_arlen            (m_host_arlen),
    .m_host_rvalid           (m_host_rvalid),
    .m_host_rready           (m_host_rready),
    .m_host_rid              (m_host_rid),
    .cmd_exact_op_valid      (cmd_exact_op_valid),
    .cmd_exact_op_ready      (cmd_exact_op_ready),
    .cmd_exact_op            (cmd_exact_op),
    .exact_cmd_result_valid  (exact_cmd_result_valid),
    .exact_cmd_result_fence  (exact_cmd_result.fence),
    .exact_cmd_result_tag    ({exact_cmd_result.cmd_slot, exact_cmd_result.walk}),
    .cmd_rcache_op_valid     (cmd_rcache_op_valid),
    .cmd_rcache_op_ready     (cmd_rcache_op_ready),
    .cmd_rcache_op           (cmd_rcache_op),
    .rcache_cmd_done_valid   (rcache_cmd_done_valid),
    .rcache_cmd_done_slot    (rcache_cmd_done_slot),
    .cmd_rcache_flush_request(cmd_rcache_flush_request),
    .cmd_out_completion_valid(cmd_out_completion_valid),
    .cmd_out_completion_ready(cmd_out_completion_ready),
    .cmd_out_completion      (cmd_out_completion),
    .slot_search             (u_engine.path_searching),
    .walk_need               (u_engine.path_read_need),
    .walk_pending            (u_engine.path_read_pending),
    .tag_busy                (u_engine.u_reads.tag_busy_q),
    .tag_drop                (u_engine.u_reads.tag_drop_q),
    .tag_move                (u_engine.u_reads.tag_move_q),
    .tag_candidate           (u_engine.u_reads.tag_candidate_q),
    .read_load               (u_engine.read_load),
    .read_tag                (u_engine.u_reads.read_tag),
    .read_move               (u_engine.slot_move[u_engine.read_slot]),
    .read_move_walk          (!u_engine.read_candidate && u_engine.slot_move[u_engine.read_slot]),
    .command_walk_want       (u_engine.u_reads.command_walk_any),
    .slot_valid              (u_engine.slot_valid_q),
    .slot_issued             (u_engine.slot_issued_q),
    .slot_cmd                (u_engine.slot_cmd_q),
    .slot_older              (u_engine.u_order.older_q),
    .slot_conflict           (u_engine.u_order.conflict_q),
    .commit_issued           (u_engine.commit_issued),
    .commit_pointer          (u_engine.commit_pointer),
    .side_finish             (u_engine.side_finish),
    .side_finish_slot        (u_engine.side_finish_slot),
    .retire_load             (u_engine.retire_load),
    .retire_slot             (u_engine.retire_slot),
    .finished_count          (u_engine.u_order.finished_count_q),
    .slot_read_pending       (u_engine.slot_read_pending_q),
    .slot_need_read          (u_engine.slot_need_read_q),
    .slot_have_result        (u_engine.slot_have_result_q),
    .record_push             (u_engine.u_records.push),
    .record_full             (u_engine.u_records.records_full),
    .record_flush_wait       (u_engine.u_records.flush_wait_q),
    .record_entry_valid      (u_engine.u_records.entry_valid_q),
    .record_remaining        (u_engine.u_records.entry_remaining_q),
    .fifo_credits            (u_fetch.credits),
    .decode_valid            (u_decode.out_valid_q),
    .fifo_outstanding        (u_fetch.outstanding_q),
    .fifo_stored             (u_fetch.stored_q),
    .fifo_push_pending       (u_fetch.push_valid_q),
    .fifo_read_pending       (u_fetch.read_pending_q),
    .fifo_out_valid          (u_fetch.out_valid_q),
    .cmd_rx_mark_request     (cmd_rx_mark_request),
    .cmd_rx_mark_sequence    (cmd_rx_mark_sequence),
    .exact_cmd_mark_sequence (exact_cmd_mark_sequence),
    .slot_mark_passed        (u_engine.slot_mark_passed_q),
    .commit_op_taken         (u_engine.commit_op_taken),
    .commit_op               (u_engine.commit_op),
    .move_drop               (u_engine.move_drop),
    .move_drop_slot          (u_engine.move_drop_slot),
    .commit_idle             (u_engine.commit_idle),
    .plan_cycle              (u_engine.u_commit.plan_cycle),
    .touch_newest_pending    (u_engine.u_track.touch_newest_pending),
    .touch_store_pending     (u_engine.u_track.touch_store_pending),
    .touch_store_slot        (u_engine.u_track.touch_store_slot),
    .slot_abandon            (u_engine.abandon),
    .slot_abandoned          (u_engine.u_track.slot_abandoned_q),
    .commit_finish           (u_engine.commit_finish),
    .commit_status           (u_engine.commit_status)
);
