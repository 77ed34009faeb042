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
    input  logic      [     SLOTS-1:0]                   slot_mark_passed,
    output logic      [     SLOTS-1:0]                   slot_read_want,
    input  logic      [CMD_SLOT_W-1:0]                   read_slot,
    output logic                                         read_load,
    output logic                                         read_candidate,
    output logic      [    WALK_W-1:0]                   read_walk,
    output logic                                         fast_load,
    input  logic      [     SLOTS-1:0][CUCKOO_WALKS-1:0] path_read_need,
    input  flow_key_t [     SLOTS-1:0][CUCKOO_WALKS-1:0] path_victim_key,
    input  logic      [     SLOTS-1:0]                   path_result_next,
    input  logic      [     SLOTS-1:0]                   path_result_end,
    input  flow_key_t [     SLOTS-1:0]                   path_result_key,
    input  logic      [     SLOTS-1:0]                   path_done,

    // Writes and fence markers of the commit stage
    input  logic      commit_op_pending,
    input  table_op_t commit_op,
    output logic      commit_op_taken,
    output logic      write_pending,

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

  // ===========================================================================
  // Sizes and state
  // ===========================================================================

  localparam int unsigned WALKS = CUCKOO_WALKS;
  localparam int unsigned AGE_W = 10;

  // Stash moves keep at most three reads in flight between them. A dropped
  // move therefore leaves its slot a free tag for the next candidate read.
  localparam int unsigned MOVE_READS = 3;

  typedef logic [READ_TAG_W-1:0] read_tag_t;
  typedef logic [AGE_W-1:0] age_t;

  logic                                      op_valid_q;
  table_op_t                                 op_q;
  logic                                      result_valid_q;
  table_result_t                             result_q;

  // Read tags, one per slot and walk
  logic          [SLOTS-1:0][     WALKS-1:0] tag_busy_q;
  logic          [SLOTS-1:0][     WALKS-1:0] tag_drop_q;
  logic          [SLOTS-1:0][     WALKS-1:0] tag_candidate_q;
  logic          [SLOTS-1:0][     WALKS-1:0] tag_move_q;

  // Walk read order
  age_t          [SLOTS-1:0]                 age_q;
  logic          [SLOTS-1:0][     SLOTS-1:0] ahead_q;
  logic          [SLOTS-1:0]                 outranked_q;
  logic          [      1:0]                 pick_valid_q;
  logic          [      1:0][CMD_SLOT_W-1:0] pick_slot_q;
  logic          [      1:0][    WALK_W-1:0] pick_walk_q;

  function automatic read_tag_t tag_of(input logic [CMD_SLOT_W-1:0] slot,
                                       input logic [WALK_W-1:0] walk);
    return {slot, walk};
  endfunction

  // ===========================================================================
  // Tags free for a read
  // ===========================================================================

  logic        [SLOTS-1:0][ WALKS-1:0] walk_want;
  logic        [SLOTS-1:0]             slot_walk_any;
  logic        [SLOTS-1:0]             slot_tag_free;
  logic        [SLOTS-1:0][WALK_W-1:0] slot_free_tag;
  logic                                command_walk_any;
  logic                                move_read_open;
  int unsigned                         move_reads;

  // A walk tag is busy only while a read of an ended search is still out
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      walk_want[s]     = path_read_need[s] & ~tag_busy_q[s];
      slot_walk_any[s] = walk_want[s] != '0;
      slot_tag_free[s] = tag_busy_q[s] != '1;
      slot_free_tag[s] = '0;
      for (int n = WALKS - 1; n >= 0; n--) begin
        if (!tag_busy_q[s][n]) begin
          slot_free_tag[s] = WALK_W'(n);
        end
      end
    end
  end

  assign command_walk_any = (slot_walk_any & ~slot_move) != '0;

  always_comb begin
    move_reads = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int n = 0; n < WALKS; n++) begin
        if (tag_busy_q[s][n] && tag_move_q[s][n]) begin
          move_reads++;
        end
      end
    end
  end

  // No move read goes out while a command waits for a slot, so that a move
  // dropped in that cycle has no read to lose. Nor does one go out while a
  // command's walk read waits or is in flight, because a move that clears its
  // stash entry under a running search makes that search start again.
  logic command_walk_busy;

  assign command_walk_busy = (tag_busy_q & ~tag_move_q & ~tag_candidate_q) != '0;
  assign move_read_open = !slot_wait && move_reads < MOVE_READS && !command_walk_any
      && !command_walk_busy;

  // ===========================================================================
  // Walk read order
  // ===========================================================================

  // Walk reads go oldest command first. A search that has run long risks a
  // freed place late in its life, which ends it with no move and a bound of
  // 64 cycles already spent, while a young search still has the slack of the
  // moves it will count. Age is counted from the cycle the command's marker
  // passed and held at its maximum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_mark_passed[s]) begin
          age_q[s] <= '0;
        end else if (age_q[s] != '1) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
    end
  end

  // Commands go before stash moves, then the older, then the lower slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (i == j) begin
            ahead_q[i][j] <= 1'b0;
          end else if (slot_move[i] != slot_move[j]) begin
            ahead_q[i][j] <= !slot_move[i];
          end else if (age_q[i] != age_q[j]) begin
            ahead_q[i][j] <= age_q[i] > age_q[j];
          end else begin
            ahead_q[i][j] <= i < j;
          end
        end
      end
    end
  end

  // The two first walk reads in that order are registered, and the second
  // goes out when the first has gone or ended. The choice takes a cycle, so
  // that no walk's need reaches another walk's need through it.
  logic [SLOTS-1:0]                 first_slot;
  logic [SLOTS-1:0]                 second_slot;
  logic [SLOTS-1:0][    WALK_W-1:0] lowest_walk;
  logic [SLOTS-1:0][    WALK_W-1:0] next_walk;
  logic [SLOTS-1:0]                 two_walks;
  logic [      1:0]                 pick_valid;
  logic [      1:0][CMD_SLOT_W-1:0] pick_slot;
  logic [      1:0][    WALK_W-1:0] pick_walk;
  logic [SLOTS-1:0]                 outranked;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      int unsigned ahead;
      ahead = 0;
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_walk_any[i] && ahead_q[i][s]) begin
          ahead++;
        end
      end
      outranked[s]   = ahead != 0;
      first_slot[s]  = slot_walk_any[s] && ahead == 0;
      second_slot[s] = slot_walk_any[s] && ahead == 1;
      lowest_walk[s] = '0;
      next_walk[s]   = '0;
      two_walks[s]   = 1'b0;
      for (int n = WALKS - 1; n >= 0; n--) begin
        if (walk_want[s][n]) begin
          two_walks[s]   = walk_want[s] > (WALKS'(1) << n);
          next_walk[s]   = lowest_walk[s];
          lowest_walk[s] = WALK_W'(n);
        end
      end
    end
  end

  always_comb begin
    pick_valid = '0;
    pick_slot  = '0;
    pick_walk  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (first_slot[s]) begin
        pick_valid[0] = 1'b1;
        pick_slot[0]  = CMD_SLOT_W'(s);
        pick_walk[0]  = lowest_walk[s];
        if (two_walks[s]) begin
          pick_valid[1] = 1'b1;
          pick_slot[1]  = CMD_SLOT_W'(s);
          pick_walk[1]  = next_walk[s];
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (second_slot[s] && !pick_valid[1]) begin
        pick_valid[1] = 1'b1;
        pick_slot[1]  = CMD_SLOT_W'(s);
        pick_walk[1]  = lowest_walk[s];
      end
    end
  end

  // A command whose candidate read finds all four slots taken may start its
  // walks in the next cycle, so its first two walks are picked at once. The
  // pick is checked against the walks' needs like any other.
  logic search_start;

  always_comb begin
    search_start = result_store && !slot_move[result_slot];
    for (int w = 0; w < EXACT_WAYS; w++) begin
      search_start = search_start && result.way_entry[w].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= '0;
      outranked_q  <= '0;
    end else begin
      pick_valid_q <= search_start ? 2'b11 : pick_valid;
      outranked_q  <= outranked;
    end
  end

  always_ff @(posedge clk) begin
    if (search_start) begin
      pick_slot_q <= {2{result_slot}};
      pick_walk_q <= {WALK_W'(1), WALK_W'(0)};
    end else begin
      pick_slot_q <= pick_slot;
      pick_walk_q <= pick_walk;
    end
  end

  // ===========================================================================
  // Read choice
  // ===========================================================================

  logic [           1:0] pick_open;
  logic                  walk_open;
  logic [CMD_SLOT_W-1:0] walk_slot;
  logic [    WALK_W-1:0] walk_walk;
  logic [     SLOTS-1:0] slot_candidate_want;
  logic [     SLOTS-1:0] slot_move_want;

  for (genvar k = 0; k < 2; k++) begin : g_pick
    assign pick_open[k] = pick_valid_q[k] && walk_want[pick_slot_q[k]][pick_walk_q[k]]
        && (!slot_move[pick_slot_q[k]] || move_read_open);
  end

  assign walk_open = pick_open != '0;
  assign walk_slot = pick_open[0] ? pick_slot_q[0] : pick_slot_q[1];
  assign walk_walk = pick_open[0] ? pick_walk_q[0] : pick_walk_q[1];

  // Candidate reads go first, oldest slot first, so a short command is not
  // held behind a long search. A command reads only once every older command
  // on its rule has committed. Stash move candidates go last.
  assign slot_candidate_want = slot_need_read & ~slot_blocked & ~slot_move & slot_tag_free;
  assign slot_move_want = slot_need_read & ~slot_blocked & slot_move & slot_tag_free
      & {SLOTS{move_read_open}};
  assign slot_read_want = (slot_candidate_want != '0) ? slot_candidate_want
      : walk_open ? SLOTS'(1) << walk_slot : slot_move_want;

  assign read_candidate = slot_need_read[read_slot];
  assign read_walk = walk_walk;

  // ===========================================================================
  // Table operation output
  // ===========================================================================

  logic      op_load;
  logic      commit_op_open;
  read_tag_t read_tag;
  table_op_t read_op;
  table_op_t fast_op;

  assign read_tag = tag_of(read_slot, read_candidate ? slot_free_tag[read_slot] : walk_walk);

  always_comb begin
    read_op = '0;
    read_op.kind = TOP_READ;
    read_op.cmd_slot = read_tag[READ_TAG_W-1:WALK_W];
    read_op.walk = read_tag[WALK_W-1:0];
    read_op.entry.key = read_candidate ? slot_keys[read_slot]
        : path_victim_key[read_slot][walk_walk];
  end

  // A table write or fence marker waits until the marker of its command's
  // fetch has passed the lookup read point, and reads go out meanwhile
  assign commit_op_open  = slot_mark_passed[commit_op.cmd_slot] || commit_op.kind == TOP_READ;
  assign op_load         = !op_valid_q || cmd_exact_op_ready;
  assign commit_op_taken = op_load && commit_op_pending && commit_op_open;
  assign read_load       = op_load && !commit_op_taken && !fast_load && slot_read_want != '0;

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

  read_tag_t result_tag;
  logic      result_read_valid;
  logic      result_dropped;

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

  assign result_slot = result.cmd_slot;
  assign result_walk = result.walk;
  assign result_tag = tag_of(result_slot, result_walk);
  assign result_read_valid = result_valid && !result.fence && tag_busy_q[result_slot][result_walk];
  assign result_dropped = tag_drop_q[result_slot][result_walk]
      || (move_drop && result_slot == move_drop_slot);
  assign result_store = result_read_valid && tag_candidate_q[result_slot][result_walk]
      && !result_dropped;
  assign result_step = result_read_valid && !tag_candidate_q[result_slot][result_walk]
      && !result_dropped;

  // A command's walk step that may go on sends its next read at once under
  // its own tag, when no commit write and no candidate read wants the output
  // register and no slot ahead of it in the walk order waited for a read in
  // the cycle before. A stash move reads behind every command read instead.
  // Only stash move reads are dropped with their slot, so the slot drop is
  // left out of the step here to keep the dispatch logic off the load.
  logic result_walk_step;

  assign result_walk_step = result_read_valid && !tag_candidate_q[result_slot][result_walk]
      && !tag_drop_q[result_slot][result_walk];
  assign fast_load = op_load && !commit_op_taken && slot_candidate_want == '0 && result_walk_step
      && path_result_next[result_slot] && !slot_move[result_slot] && !outranked_q[result_slot];

  always_comb begin
    fast_op           = '0;
    fast_op.kind      = TOP_READ;
    fast_op.cmd_slot  = result_slot;
    fast_op.walk      = result_walk;
    fast_op.entry.key = path_result_key[result_slot];
  end

  // ===========================================================================
  // Tag state
  // ===========================================================================

  // A walk read still in flight when its search ends is dropped on return,
  // and so is every read of a dropped stash move. A read sent at once for a
  // walk step that ends after all is dropped from the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
      tag_drop_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int n = 0; n < WALKS; n++) begin
          if ((read_load && read_tag == tag_of(
                  CMD_SLOT_W'(s), WALK_W'(n)
              )) || (fast_load && result_tag == tag_of(
                  CMD_SLOT_W'(s), WALK_W'(n)
              ))) begin
            tag_busy_q[s][n] <= 1'b1;
            tag_drop_q[s][n] <= fast_load && path_result_end[s];
          end else if (result_read_valid && result_tag == tag_of(CMD_SLOT_W'(s), WALK_W'(n))) begin
            tag_busy_q[s][n] <= 1'b0;
            tag_drop_q[s][n] <= 1'b0;
          end else if (tag_busy_q[s][n] && ((move_drop && move_drop_slot == CMD_SLOT_W'(s))
                                            || (!tag_candidate_q[s][n] && path_done[s]))) begin
            tag_drop_q[s][n] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int n = 0; n < WALKS; n++) begin
        if (read_load && read_tag == tag_of(CMD_SLOT_W'(s), WALK_W'(n))) begin
          tag_candidate_q[s][n] <= read_candidate;
          tag_move_q[s][n]      <= slot_move[s];
        end
      end
    end
  end

  // A completion waits while a table write is still in the output register
  assign write_pending = op_valid_q && (op_q.kind != TOP_READ);

endmodule
