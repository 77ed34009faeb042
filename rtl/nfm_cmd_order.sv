// =============================================================================
// nfm_cmd_order.sv : slot age, commit choice and completion order
// =============================================================================

module nfm_cmd_order
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    localparam int unsigned SLOTS = CMD_OVERLAP
) (
    input logic clk,
    input logic rst_n,

    // Slot state
    input  logic         [SLOTS-1:0] order_valid,
    input  logic         [SLOTS-1:0] order_issued,
    input  logic         [SLOTS-1:0] order_have_result,
    // Only the kind, key and wildcard index are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_decoded_t [SLOTS-1:0] order_cmd,
    input  cmd_decoded_t             order_new_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     order_records_full,
    input  logic                     order_records_empty,
    input  logic                     order_command_searching,
    output logic                     order_command_ready,
    output logic                     order_new_conflict,

    // Dispatch into the lowest free slot
    input  logic                  order_dispatch,
    output logic                  order_alloc_valid,
    output logic [CMD_SLOT_W-1:0] order_alloc_slot,

    // Oldest slot that wants a table read
    input  logic [     SLOTS-1:0] order_read_want,
    output logic [CMD_SLOT_W-1:0] order_read_slot,

    // Commit choice
    input  logic [CMD_SLOT_W-1:0] order_commit_pointer,
    output logic [     SLOTS-1:0] order_commit_ready,
    output logic [     SLOTS-1:0] order_blocked,
    output logic                  order_commit_next_valid,
    output logic [CMD_SLOT_W-1:0] order_commit_next_slot,

    // Command that can commit beside a path
    input  logic [     SLOTS-1:0] order_side_fit,
    output logic                  order_side_valid,
    output logic [CMD_SLOT_W-1:0] order_side_slot,

    // Completion order
    input  logic                  order_finish,
    input  logic [CMD_SLOT_W-1:0] order_finish_slot,
    input  logic                  order_retire,
    output logic                  order_retire_ready,
    output logic [CMD_SLOT_W-1:0] order_retire_slot
);

  // ===========================================================================
  // Age and conflicts
  // ===========================================================================

  // older_q[i][j] is set when slot i entered before slot j. conflict_q[i][j]
  // is set when the two commands name the same exact key or wildcard index.
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [SLOTS-1:0][SLOTS-1:0] conflict_q;
  logic [SLOTS-1:0]            same_rule;

  function automatic logic is_exact(input cmd_kind_e kind);
    return kind inside {KIND_EXACT_ADD, KIND_EXACT_DELETE, KIND_EXACT_MODIFY, KIND_STASH_MOVE};
  endfunction

  function automatic logic is_wild(input cmd_kind_e kind);
    return kind inside {KIND_WILD_ADD, KIND_WILD_DELETE, KIND_WILD_MODIFY};
  endfunction

  function automatic logic [SLOTS-1:0] oldest(input logic [SLOTS-1:0] request,
                                              input logic [SLOTS-1:0][SLOTS-1:0] older);
    logic [SLOTS-1:0] pick;
    for (int s = 0; s < SLOTS; s++) begin
      pick[s] = request[s];
      for (int i = 0; i < SLOTS; i++) begin
        if (request[i] && older[i][s]) begin
          pick[s] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic logic [CMD_SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    logic [CMD_SLOT_W-1:0] slot;
    slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (onehot[s]) begin
        slot = CMD_SLOT_W'(s);
      end
    end
    return slot;
  endfunction

  // A stash move holds back no command. It is started only when no command
  // in flight names its key, and a later command on that key makes the move
  // plan again through the re-plan check.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      same_rule[j] = order_valid[j] && order_cmd[j].kind != KIND_STASH_MOVE &&
          ((is_exact(order_new_cmd.kind) && is_exact(order_cmd[j].kind) && order_new_cmd.key ==
            order_cmd[j].key) || (is_wild(order_new_cmd.kind) && is_wild(order_cmd[j].kind) &&
                                  order_new_cmd.wild_index == order_cmd[j].wild_index));
    end
  end

  assign order_new_conflict = same_rule != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q    <= '0;
      conflict_q <= '0;
    end else if (order_dispatch) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (order_alloc_slot == CMD_SLOT_W'(j)) begin
          older_q[j]    <= '0;
          conflict_q[j] <= same_rule;
          for (int i = 0; i < SLOTS; i++) begin
            older_q[i][j]    <= order_valid[i];
            conflict_q[i][j] <= same_rule[i];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Dispatch and reads
  // ===========================================================================

  always_comb begin
    order_alloc_valid = 1'b0;
    order_alloc_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!order_valid[s]) begin
        order_alloc_valid = 1'b1;
        order_alloc_slot  = CMD_SLOT_W'(s);
      end
    end
  end

  assign order_read_slot = encode(oldest(order_read_want, older_q));

  // ===========================================================================
  // Commit choice
  // ===========================================================================

  // A command can commit when nothing older that is not yet issued names the
  // same rule. Record ranges and flushes keep ring order among themselves and
  // wait for a free entry of the record queue. A fence waits for everything
  // older.
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] record_kind;
  logic [SLOTS-1:0] ready;
  logic [SLOTS-1:0] command_ready;
  logic [SLOTS-1:0] move_kind;
  logic [SLOTS-1:0] blocked_by;
  logic [SLOTS-1:0] others;
  logic [SLOTS-1:0] next_pick;
  logic [SLOTS-1:0] eligible;
  logic [SLOTS-1:0] side_kind;
  logic [SLOTS-1:0] side_pick;

  assign pending = order_valid & ~order_issued;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      record_kind[s] = order_cmd[s].kind inside {KIND_RECORD, KIND_FLUSH};
      move_kind[s] = order_cmd[s].kind == KIND_STASH_MOVE;
      side_kind[s]   = order_cmd[s].kind inside {KIND_EXACT_ADD, KIND_EXACT_DELETE,
                                                 KIND_EXACT_MODIFY};
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic blocked;
      logic record_ahead;
      logic any_ahead;
      blocked      = 1'b0;
      record_ahead = 1'b0;
      any_ahead    = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        if (pending[i] && older_q[i][s]) begin
          any_ahead = 1'b1;
          if (conflict_q[i][s]) begin
            blocked = 1'b1;
          end
          if (record_kind[i]) begin
            record_ahead = 1'b1;
          end
        end
      end
      unique case (order_cmd[s].kind)
        KIND_EXACT_ADD, KIND_EXACT_DELETE, KIND_EXACT_MODIFY: begin
          ready[s] = order_have_result[s] && !blocked;
        end
        // A move that cleared its entry under a search would place the
        // searching add in the stash with no move after most of its bound
        KIND_STASH_MOVE: begin
          ready[s] = order_have_result[s] && !order_command_searching;
        end
        KIND_WILD_ADD, KIND_WILD_DELETE, KIND_WILD_MODIFY: begin
          ready[s] = !blocked;
        end
        KIND_RECORD, KIND_FLUSH: begin
          ready[s] = !order_records_full && !record_ahead;
        end
        KIND_FENCE: begin
          ready[s] = !any_ahead;
        end
        default: begin
          ready[s] = 1'b1;
        end
      endcase
      ready[s]      = ready[s] && pending[s];
      blocked_by[s] = blocked;
    end
  end

  // A stash move commits only while no command is ready to, so a command
  // waits for at most the writes of one move that has started. A fence waits
  // for an older move, so it does not hold the move back.
  assign command_ready       = ready & ~move_kind;
  assign eligible            = (command_ready != '0) ? command_ready : ready;
  assign order_command_ready = command_ready != '0;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      others[s] = order_commit_pointer != CMD_SLOT_W'(s);
    end
  end

  assign next_pick               = oldest(eligible & others, older_q);
  assign order_commit_ready      = eligible;
  assign order_blocked           = blocked_by;
  assign order_commit_next_valid = next_pick != '0;
  assign order_commit_next_slot  = encode(next_pick);

  // Oldest command that can commit between the writes of the path at the pointer
  assign side_pick               = oldest(ready & side_kind & order_side_fit & others, older_q);
  assign order_side_valid        = side_pick != '0;
  assign order_side_slot         = encode(side_pick);

  // ===========================================================================
  // Completion order
  // ===========================================================================

  // Commands finished by the commit stage complete in the order they finished,
  // which is the order their table writes entered the lookup stream. A
  // command beside a path finishes when its write is taken, ahead of the
  // path's add. A fence also waits for the record queue to drain.
  logic [     SLOTS-1:0][CMD_SLOT_W-1:0] finished_q;
  logic [  CMD_SLOT_W:0]                 finished_count_q;
  logic                                  head_valid;
  logic [CMD_SLOT_W-1:0]                 head_slot;
  logic                                  head_ready;
  logic                                  pop;

  assign head_valid = finished_count_q != '0;
  assign head_slot = finished_q[0];
  assign head_ready = head_valid && (order_cmd[head_slot].kind != KIND_FENCE
      || ((order_valid & ~(SLOTS'(1) << head_slot)) == '0 && order_records_empty));

  assign pop = order_retire && head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_count_q <= '0;
    end else if (order_finish || pop) begin
      finished_count_q <= finished_count_q + (CMD_SLOT_W + 1)'(order_finish)
          - (CMD_SLOT_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (order_finish && (CMD_SLOT_W + 1)'(k) == finished_count_q - (CMD_SLOT_W + 1)'(pop)) begin
        finished_q[k] <= order_finish_slot;
      end else if (pop && k < SLOTS - 1) begin
        finished_q[k] <= finished_q[k+1];
      end
    end
  end

  assign order_retire_ready = head_ready;
  assign order_retire_slot  = head_slot;

endmodule
