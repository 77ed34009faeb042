// =============================================================================
// nfm_cmd_stash.sv : stash copy and background stash moves
// =============================================================================

module nfm_cmd_stash
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES,
    localparam int unsigned STASH_INDEX_W     = $clog2(EXACT_STASH_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Table writes as the engine's output register takes them
    input logic      stash_write_valid,
    // Only the kind, stash index and entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input table_op_t stash_write_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Moves of stash rules into the ways, up to two at a time. A move ends
    // after its writes or with no place found, and is dropped when it gives
    // up its command slot before any write.
    output logic                             stash_move_request,
    output cmd_decoded_t                     stash_move_cmd,
    output logic         [STASH_INDEX_W-1:0] stash_move_index,
    input  logic                             stash_move_start,
    input  logic                             stash_move_end,
    input  logic         [STASH_INDEX_W-1:0] stash_move_end_index,
    input  logic                             stash_move_drop,
    input  logic         [STASH_INDEX_W-1:0] stash_move_drop_index,
    output logic                             stash_move_busy,

    // Action held in a stash entry, for the move's slot write
    input  logic    [STASH_INDEX_W-1:0] stash_action_index,
    output action_t                     stash_action
);

  // ===========================================================================
  // Copy of the stash
  // ===========================================================================

  logic         [EXACT_STASH_DEPTH-1:0] valid_q;
  exact_entry_t [EXACT_STASH_DEPTH-1:0] entry_q;
  logic         [EXACT_STASH_DEPTH-1:0] tried_q;
  logic                                 stash_write;
  logic                                 clearing_write;
  logic         [    STASH_INDEX_W-1:0] write_index;

  assign stash_write = stash_write_valid && stash_write_op.kind == TOP_WRITE_STASH;
  assign clearing_write = stash_write_valid && !stash_write_op.entry.valid
      && stash_write_op.kind inside {TOP_WRITE_SLOT, TOP_WRITE_STASH};
  assign write_index = STASH_INDEX_W'(stash_write_op.stash_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (stash_write) begin
      valid_q[write_index] <= stash_write_op.entry.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_write) begin
      entry_q[write_index] <= stash_write_op.entry;
    end
  end

  assign stash_action = entry_q[stash_action_index].action;

  // ===========================================================================
  // Choice of the entry to move
  // ===========================================================================

  // An entry whose move found no place is tried again only after a write has
  // cleared a slot or a stash entry, because only that can open a new path.
  localparam int unsigned MOVES_MAX = 2;

  logic      [EXACT_STASH_DEPTH-1:0] moving_q;
  logic                              pick_valid;
  logic      [    STASH_INDEX_W-1:0] pick_index;
  logic                              candidate_valid_q;
  logic      [    STASH_INDEX_W-1:0] candidate_index_q;
  flow_key_t                         candidate_key_q;

  always_comb begin
    pick_valid = 1'b0;
    pick_index = '0;
    for (int e = EXACT_STASH_DEPTH - 1; e >= 0; e--) begin
      if (valid_q[e] && !tried_q[e] && !moving_q[e]) begin
        pick_valid = 1'b1;
        pick_index = STASH_INDEX_W'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tried_q <= '0;
    end else if (clearing_write) begin
      tried_q <= '0;
    end else begin
      if (stash_move_end) begin
        tried_q[stash_move_end_index] <= 1'b1;
      end
      if (stash_write) begin
        tried_q[write_index] <= 1'b0;
      end
    end
  end

  // The choice is registered to keep the entry mux off the dispatch path. A
  // choice one cycle old can name a rule that has just left the stash, and
  // such a move then finds no stash hit and ends without a write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= pick_valid && !stash_write && !stash_move_start && !stash_move_end
          && !stash_move_drop;
    end
  end

  always_ff @(posedge clk) begin
    candidate_index_q <= pick_index;
    candidate_key_q   <= entry_q[pick_index].key;
  end

  // Entries with a move in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_q <= '0;
    end else begin
      for (int e = 0; e < EXACT_STASH_DEPTH; e++) begin
        if (stash_move_start && candidate_index_q == STASH_INDEX_W'(e)) begin
          moving_q[e] <= 1'b1;
        end else if ((stash_move_end && stash_move_end_index == STASH_INDEX_W'(e))
                     || (stash_move_drop && stash_move_drop_index == STASH_INDEX_W'(e))) begin
          moving_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    stash_move_cmd        = '0;
    stash_move_cmd.kind   = KIND_STASH_MOVE;
    stash_move_cmd.status = STATUS_DONE;
    stash_move_cmd.key    = candidate_key_q;
  end

  int unsigned moves;

  always_comb begin
    moves = 0;
    for (int e = 0; e < EXACT_STASH_DEPTH; e++) begin
      if (moving_q[e]) begin
        moves++;
      end
    end
  end

  assign stash_move_request = candidate_valid_q && (moves < MOVES_MAX);
  assign stash_move_index   = candidate_index_q;
  assign stash_move_busy    = moving_q != '0;

endmodule
