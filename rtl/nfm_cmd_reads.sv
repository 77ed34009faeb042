// =============================================================================
// nfm_cmd_reads.sv : table operation register, read tags and results
// =============================================================================

module nfm_cmd_reads
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    localparam int unsigned SLOTS = CMD_OVERLAP
) (
    input logic clk,
    input logic rst_n,

    // Slots that want a read
    input  logic      [     SLOTS-1:0]                   slot_need_read,
    input  logic      [     SLOTS-1:0]                   slot_blocked,
    input  logic      [     SLOTS-1:0]                   slot_move,
    input  flow_key_t [     SLOTS-1:0]                   slot_keys,
    input  logic                                         slot_wait,
    output logic      [     SLOTS-1:0]                   slot_read_want,
    input  logic      [CMD_SLOT_W-1:0]                   read_slot,
    output logic                                         read_load,
    output logic                                         read_candidate,
    output logic      [    WALK_W-1:0]                   read_walk,
    output logic                                         fast_load,
    input  logic      [     SLOTS-1:0][CUCKOO_WALKS-1:0] path_read_need,
    input  flow_key_t [     SLOTS-1:0][CUCKOO_WALKS-1:0] path_victim_key,
    input  logic      [     SLOTS-1:0]                   path_result_next,
    input  flow_key_t [     SLOTS-1:0]                   path_result_key,
    input  logic      [     SLOTS-1:0]                   path_done,

    // Writes and fence markers of the commit stage
    input  logic                  commit_op_pending,
    input  table_op_t             commit_op,
    input  logic      [SLOTS-1:0] slot_mark_passed,
    output logic                  commit_op_taken,
    output logic                  write_pending,

    // Stash move dropped from its slot
    input logic                  move_drop,
    input logic [CMD_SLOT_W-1:0] move_drop_slot,

    // Rule table
    output logic          cmd_exact_op_valid,
    input  logic          cmd_exact_op_ready,
    output table_op_t     cmd_exact_op,
    input  logic          exact_cmd_result_valid,
    input  table_result_t exact_cmd_result,

    // Registered result and its read
    output logic                           result_valid,
    output table_result_t                  result,
    output logic          [CMD_SLOT_W-1:0] result_slot,
    output logic          [    WALK_W-1:0] result_walk,
    output logic                           result_store,
    output logic                           result_step
);

  logic                                           op_valid_q;
  table_op_t                                      op_q;
  logic                                           result_valid_q;
  table_result_t                                  result_q;

  // Read tags, one per table read in flight
  logic          [ READ_TAGS-1:0]                 tag_busy_q;
  logic          [ READ_TAGS-1:0][CMD_SLOT_W-1:0] tag_slot_q;
  logic          [ READ_TAGS-1:0][    WALK_W-1:0] tag_walk_q;
  logic          [ READ_TAGS-1:0]                 tag_candidate_q;
  logic          [ READ_TAGS-1:0]                 tag_drop_q;

  // ===========================================================================
  // Table operation output
  // ===========================================================================

  logic                                           op_load;
  logic                                           commit_op_open;
  logic                                           read_request;
  logic                                           tag_free;
  logic          [CMD_SLOT_W-1:0]                 tag_next;
  table_op_t                                      read_op;
  table_op_t                                      fast_op;
  logic          [     SLOTS-1:0]                 slot_walk_want;
  logic          [     SLOTS-1:0]                 slot_candidate_want;
  logic          [     SLOTS-1:0]                 slot_command_walk;
  logic          [     SLOTS-1:0]                 slot_move_want;
  logic          [     SLOTS-1:0][    WALK_W-1:0] slot_read_walk;
  logic                                           move_read_open;
  int unsigned                                    move_tags;

  // Lowest walk of each slot that needs a read
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_walk_want[s] = path_read_need[s] != '0;
      slot_read_walk[s] = '0;
      for (int n = CUCKOO_WALKS - 1; n >= 0; n--) begin
        if (path_read_need[s][n]) begin
          slot_read_walk[s] = WALK_W'(n);
        end
      end
    end
  end

  // A stash move reads after every command read and keeps one read tag free,
  // so that a command finds a tag at once instead of waiting for a round trip
  localparam int unsigned MOVE_TAGS = READ_TAGS - 1;

  always_comb begin
    move_tags = 0;
    for (int t = 0; t < READ_TAGS; t++) begin
      if (tag_busy_q[t] && slot_move[tag_slot_q[t]]) begin
        move_tags++;
      end
    end
  end

  // No move read goes out while a command waits for a slot, so that a move
  // dropped in that cycle has no read to lose
  assign move_read_open = !slot_wait && move_tags < MOVE_TAGS;

  // Oldest slot first among those waiting to read. A slot has either its
  // candidate read or walk reads to make, never both. Candidate reads go
  // ahead of walk reads, so a short command is not held behind a long search.
  // A command reads only once every older command on its rule has committed.
  assign slot_candidate_want = slot_need_read & ~slot_blocked & ~slot_move;
  assign slot_command_walk = slot_walk_want & ~slot_move;
  assign slot_move_want = ((slot_need_read & ~slot_blocked) | slot_walk_want) & slot_move
      & {SLOTS{move_read_open}};
  assign slot_read_want      = (slot_candidate_want != '0) ? slot_candidate_want
      : (slot_command_walk != '0) ? slot_command_walk : slot_move_want;
  assign read_request = slot_read_want != '0;


  assign read_candidate = slot_need_read[read_slot];
  assign read_walk = slot_read_walk[read_slot];

  // Lowest free read tag
  always_comb begin
    tag_free = 1'b0;
    tag_next = '0;
    for (int t = READ_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        tag_free = 1'b1;
        tag_next = CMD_SLOT_W'(t);
      end
    end
  end

  always_comb begin
    read_op = '0;
    read_op.kind = TOP_READ;
    read_op.cmd_slot = tag_next;
    read_op.entry.key = read_candidate ? slot_keys[read_slot]
        : path_victim_key[read_slot][read_walk];
  end

  // A table write or fence marker waits until the marker of its command's
  // fetch has passed the lookup read point, and reads go out meanwhile
  assign commit_op_open  = slot_mark_passed[commit_op.cmd_slot] || commit_op.kind == TOP_READ;
  assign op_load         = !op_valid_q || cmd_exact_op_ready;
  assign commit_op_taken = op_load && commit_op_pending && commit_op_open;
  assign read_load       = op_load && !commit_op_taken && !fast_load && read_request && tag_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (op_load) begin
      op_valid_q <= commit_op_taken || fast_load || read_load;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_op_taken) begin
      op_q <= commit_op;
    end else if (fast_load) begin
      op_q <= fast_op;
    end else if (read_load) begin
      op_q <= read_op;
    end
  end

  assign cmd_exact_op_valid = op_valid_q;
  assign cmd_exact_op       = op_q;

  // ===========================================================================
  // Read results
  // ===========================================================================

  logic [CMD_SLOT_W-1:0] result_tag;
  logic                  result_read_valid;
  logic                  result_dropped;

  // The result is registered on entry, because the victim choice and the
  // node write behind it do not fit in the cycle after the port's budget.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= exact_cmd_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (exact_cmd_result_valid) begin
      result_q <= exact_cmd_result;
    end
  end

  assign result_valid = result_valid_q;
  assign result = result_q;

  assign result_tag = result.cmd_slot;
  assign result_slot = tag_slot_q[result_tag];
  assign result_walk = tag_walk_q[result_tag];
  assign result_read_valid = result_valid && !result.fence && tag_busy_q[result_tag];
  assign result_dropped = tag_drop_q[result_tag] || (move_drop && result_slot == move_drop_slot);
  assign result_store = result_read_valid && tag_candidate_q[result_tag] && !result_dropped;
  assign result_step = result_read_valid && !tag_candidate_q[result_tag] && !result_dropped;

  // A command's walk step that goes on sends its next read at once under its
  // own tag, when no commit write and no candidate read wants the output
  // register. A stash move gives its tag back at every step instead, so that
  // its walks never keep the tags a command's four walks need.
  assign fast_load = op_load && !commit_op_taken && slot_candidate_want == '0 && result_step
      && path_result_next[result_slot] && !slot_move[result_slot];

  always_comb begin
    fast_op           = '0;
    fast_op.kind      = TOP_READ;
    fast_op.cmd_slot  = result_tag;
    fast_op.entry.key = path_result_key[result_slot];
  end

  // A walk read still in flight when its search ends is dropped on return,
  // and so is every read of a dropped stash move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
      tag_drop_q <= '0;
    end else begin
      for (int t = 0; t < READ_TAGS; t++) begin
        if ((read_load && tag_next == CMD_SLOT_W'(t)) || (fast_load && result_tag == CMD_SLOT_W'(t))) begin
          tag_busy_q[t] <= 1'b1;
          tag_drop_q[t] <= 1'b0;
        end else if (result_read_valid && result_tag == CMD_SLOT_W'(t)) begin
          tag_busy_q[t] <= 1'b0;
          tag_drop_q[t] <= 1'b0;
        end else if (tag_busy_q[t] && ((move_drop && tag_slot_q[t] == move_drop_slot)
                                       || (!tag_candidate_q[t] && path_done[tag_slot_q[t]]))) begin
          tag_drop_q[t] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < READ_TAGS; t++) begin
      if (read_load && tag_next == CMD_SLOT_W'(t)) begin
        tag_slot_q[t]      <= read_slot;
        tag_walk_q[t]      <= read_walk;
        tag_candidate_q[t] <= read_candidate;
      end
    end
  end

  // A completion waits while a table write is still in the output register
  assign write_pending = op_valid_q && (op_q.kind != TOP_READ);

endmodule
