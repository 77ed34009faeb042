// =============================================================================
// nfm_cmd_visibility_checker.sv : rule visibility in the table write stream
// =============================================================================

// The checker keeps a shadow of every slot and stash entry written since
// reset and applies each table write at its place in the stream, as the
// lookup read point does. A slot never written reads as empty, so a table
// loaded some other way is only checked where the stream has written it.
/* verilator lint_off SYNCASYNCNET */
module nfm_cmd_visibility_checker
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic decode_engine_valid,
    input logic decode_engine_ready,

    // Only the kind, tag, key, position and entry fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_decoded_t decode_engine_cmd,
    input logic         cmd_exact_op_valid,
    input logic         cmd_exact_op_ready,
    input table_op_t    cmd_exact_op,

    // Command of the operation loaded into the output register
    input logic         commit_op_taken,
    input cmd_decoded_t commit_cmd,
    input logic         commit_finish,
    input logic         commit_op_side,

    input logic        cmd_out_completion_valid,
    input logic        cmd_out_completion_ready,
    input completion_t cmd_out_completion,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stash move in flight, or a write still in the engine's output register
    input logic move_active
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef logic [KEY_W-1:0] key_bits_t;

  typedef struct {
    logic [EXACT_WAYS-1:0]    ways;
    action_t                  way_action[EXACT_WAYS];
    logic [STASH_ENTRIES-1:0] stash;
    action_t                  stash_action[STASH_ENTRIES];
  } holding_t;

  // ===========================================================================
  // Commands in flight and the writer
  // ===========================================================================

  longint unsigned dispatched_q;
  longint unsigned completed_q;
  cmd_kind_e       writer_kind_q;
  key_bits_t       writer_key_q;
  logic            writer_last_q;
  logic            writer_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatched_q <= 0;
      completed_q  <= 0;
    end else begin
      if (decode_engine_valid && decode_engine_ready) begin
        dispatched_q <= dispatched_q + 1;
      end
      if (cmd_out_completion_valid && cmd_out_completion_ready) begin
        completed_q <= completed_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_op_taken) begin
      writer_kind_q <= commit_cmd.kind;
      writer_key_q  <= commit_cmd.key;
      writer_last_q <= commit_finish;
      writer_side_q <= commit_op_side;
    end
  end

  // ===========================================================================
  // Open commands in dispatch order
  // ===========================================================================

  typedef struct {
    logic [31:0] tag;
    logic        exact;
    key_bits_t   key;
  } open_t;

  open_t open_q              [$];
  logic  completion_fire;
  logic  completion_found;
  int    completion_position;
  logic  older_same_key;
  logic  dispatch_exact;

  assign completion_fire = cmd_out_completion_valid && cmd_out_completion_ready;
  assign dispatch_exact  = decode_engine_cmd.kind inside {KIND_EXACT_ADD, KIND_EXACT_DELETE,
                                                          KIND_EXACT_MODIFY};

  // Oldest open command with the completed tag, and any older one on its key
  always_comb begin
    completion_found    = 1'b0;
    completion_position = 0;
    older_same_key      = 1'b0;
    for (int k = 0; k < open_q.size(); k++) begin
      if (!completion_found && open_q[k].tag == cmd_out_completion.tag) begin
        completion_found    = 1'b1;
        completion_position = k;
      end
    end
    for (int k = 0; k < completion_position; k++) begin
      if (completion_found && open_q[completion_position].exact && open_q[k].exact
          && open_q[k].key == open_q[completion_position].key) begin
        older_same_key = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q.delete();
    end else begin
      if (completion_fire && completion_found) begin
        open_q.delete(completion_position);
      end
      if (decode_engine_valid && decode_engine_ready) begin
        open_q.push_back('{tag: decode_engine_cmd.tag, exact: dispatch_exact,
                         key: decode_engine_cmd.key});
      end
    end
  end

  // ===========================================================================
  // Shadow table
  // ===========================================================================

  exact_entry_t slot_shadow  [int unsigned];
  exact_entry_t stash_shadow [STASH_ENTRIES];
  holding_t     holding      [   key_bits_t];

  logic         op_fire;
  logic         slot_write;
  logic         stash_write;
  logic         table_write;
  int unsigned  slot_address;
  exact_entry_t old_entry;
  exact_entry_t new_entry;

  assign op_fire      = cmd_exact_op_valid && cmd_exact_op_ready;
  assign slot_write   = op_fire && cmd_exact_op.kind == TOP_WRITE_SLOT;
  assign stash_write  = op_fire && cmd_exact_op.kind == TOP_WRITE_STASH;
  assign table_write  = slot_write || stash_write;
  assign slot_address = {cmd_exact_op.way, cmd_exact_op.index};
  assign new_entry    = cmd_exact_op.entry;

  always_comb begin
    old_entry = '0;
    if (slot_write && slot_shadow.exists(slot_address)) begin
      old_entry = slot_shadow[slot_address];
    end
    if (stash_write) begin
      old_entry = stash_shadow[cmd_exact_op.stash_index];
    end
  end

  function automatic holding_t holding_of(input key_bits_t key);
    holding_t none;
    none.ways  = '0;
    none.stash = '0;
    for (int w = 0; w < EXACT_WAYS; w++) begin
      none.way_action[w] = '0;
    end
    for (int e = 0; e < STASH_ENTRIES; e++) begin
      none.stash_action[e] = '0;
    end
    return holding.exists(key) ? holding[key] : none;
  endfunction

  function automatic int copies(input holding_t held);
    return $countones(held.ways) + $countones(held.stash);
  endfunction

  // Action a lookup returns, way 0 first and stash last
  function automatic action_t seen_action(input holding_t held);
    for (int w = 0; w < EXACT_WAYS; w++) begin
      if (held.ways[w]) begin
        return held.way_action[w];
      end
    end
    for (int e = 0; e < STASH_ENTRIES; e++) begin
      if (held.stash[e]) begin
        return held.stash_action[e];
      end
    end
    return '0;
  endfunction

  function automatic logic agree(input holding_t held, input action_t action);
    for (int w = 0; w < EXACT_WAYS; w++) begin
      if (held.ways[w] && held.way_action[w] != action) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < STASH_ENTRIES; e++) begin
      if (held.stash[e] && held.stash_action[e] != action) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Holdings of the overwritten and the written key, before and after
  holding_t old_before;
  holding_t old_after;
  holding_t new_before;
  holding_t new_after;

  always_comb begin
    old_before = holding_of(old_entry.key);
    new_before = holding_of(new_entry.key);
    old_after  = old_before;
    if (old_entry.valid) begin
      if (slot_write) begin
        old_after.ways[cmd_exact_op.way] = 1'b0;
      end else begin
        old_after.stash[cmd_exact_op.stash_index] = 1'b0;
      end
    end
    new_after = (new_entry.key == old_entry.key) ? old_after : new_before;
    if (new_entry.valid) begin
      if (slot_write) begin
        new_after.ways[cmd_exact_op.way]       = 1'b1;
        new_after.way_action[cmd_exact_op.way] = new_entry.action;
      end else begin
        new_after.stash[cmd_exact_op.stash_index]        = 1'b1;
        new_after.stash_action[cmd_exact_op.stash_index] = new_entry.action;
      end
    end
    if (new_entry.key == old_entry.key) begin
      old_after = new_after;
    end
  end

  // ===========================================================================
  // Duplicates
  // ===========================================================================

  int        duplicates_q;
  logic      dup_q;
  key_bits_t dup_key_q;
  int        duplicates_next;
  holding_t  dup_after;

  always_comb begin
    duplicates_next = duplicates_q;
    if (old_entry.valid && copies(old_before) >= 2 && copies(old_after) < 2) begin
      duplicates_next--;
    end
    if (new_entry.valid && new_entry.key != old_entry.key && copies(
            new_before
        ) < 2 && copies(
            new_after
        ) >= 2) begin
      duplicates_next++;
    end
    if (new_entry.valid && new_entry.key == old_entry.key && !old_entry.valid && copies(
            new_before
        ) < 2 && copies(
            new_after
        ) >= 2) begin
      duplicates_next++;
    end
    dup_after = holding_of(dup_key_q);
    if (dup_key_q == old_entry.key) begin
      dup_after = old_after;
    end
    if (dup_key_q == new_entry.key) begin
      dup_after = new_after;
    end
  end

  // The shadow is dynamic, so it is updated with blocking assignments. The
  // properties read only the combinational views above, which still hold
  // the values of the cycle being checked.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_shadow.delete();
      holding.delete();
      for (int e = 0; e < STASH_ENTRIES; e++) begin
        stash_shadow[e] = '0;
      end
    end else if (table_write) begin
      if (slot_write) begin
        slot_shadow[slot_address] = new_entry;
      end else begin
        stash_shadow[cmd_exact_op.stash_index] = new_entry;
      end
      if (old_entry.valid) begin
        holding[old_entry.key] = old_after;
      end
      if (new_entry.valid) begin
        holding[new_entry.key] = new_after;
      end
    end
  end

  // A write of a command beside a path can go between two writes of the
  // path, so the second copy left by the path waits for the path's next write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duplicates_q <= 0;
      dup_q        <= 1'b0;
    end else if (table_write) begin
      duplicates_q <= duplicates_next;
      if (!writer_side_q) begin
        dup_q     <= new_entry.valid && copies(new_after) == 2;
        dup_key_q <= new_entry.key;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic idle;
  logic old_removed;
  logic old_kept_action;
  logic new_kept_action;
  logic writer_deletes_old;
  logic writer_modifies_old;
  logic writer_modifies_new;

  assign idle = dispatched_q == completed_q && !cmd_out_completion_valid && !move_active;
  assign old_removed = old_entry.valid && copies(old_after) == 0;
  assign writer_deletes_old = writer_kind_q == KIND_EXACT_DELETE && writer_key_q == old_entry.key;
  assign writer_modifies_old = writer_kind_q == KIND_EXACT_MODIFY && writer_key_q == old_entry.key;
  assign writer_modifies_new = writer_kind_q == KIND_EXACT_MODIFY && writer_key_q == new_entry.key;
  assign old_kept_action = seen_action(old_after) == seen_action(old_before);
  assign new_kept_action = seen_action(new_after) == seen_action(new_before);

  a_visible :
  assert property (table_write && old_removed |-> writer_deletes_old)
  else $error("table write removed the last copy of a rule that is not being deleted");

  a_action_kept_old :
  assert property (table_write && old_entry.valid && !old_removed && !writer_modifies_old
                   |-> old_kept_action)
  else $error("table write changed the action seen for a moved rule");

  a_action_kept_new :
  assert property (table_write && new_entry.valid && copies(
      new_before
  ) != 0 && !writer_modifies_new |-> new_kept_action)
  else $error("copy of a rule written with another action");

  a_copies_agree :
  assert property (table_write && new_entry.valid && !writer_modifies_new |-> agree(
      new_after, new_entry.action
  ))
  else $error("copies of a rule disagree on the action");

  a_copies_bound :
  assert property (table_write && new_entry.valid |-> copies(new_after) <= 2)
  else $error("rule held more than twice");

  a_old_copy_next :
  assert property (table_write && dup_q && !writer_side_q |-> copies(dup_after) == 1)
  else $error("second copy of a moved rule outlived the next table write");

  a_side_apart :
  assert property (table_write && dup_q && writer_side_q |-> copies(dup_after) == 2)
  else $error("write beside a path touched a rule the path is moving");

  a_no_dup_after_write :
  assert property (table_write && writer_last_q |-> duplicates_next == 0)
  else $error("rule held twice after the last table write of a command");

  a_key_order :
  assert property (completion_fire |-> completion_found && !older_same_key)
  else $error("completion ahead of an older command on the same key, or of no command");

  a_no_dup_idle :
  assert property (idle |-> duplicates_q == 0)
  else $error("rule held twice with no command or stash move in flight");

endmodule

bind nfm_cmd nfm_cmd_visibility_checker u_nfm_cmd_visibility_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .decode_engine_valid     (decode_engine_valid),
    .decode_engine_ready     (decode_engine_ready),
    .decode_engine_cmd       (decode_engine_cmd),
    .cmd_exact_op_valid      (cmd_exact_op_valid),
    .cmd_exact_op_ready      (cmd_exact_op_ready),
    .cmd_exact_op            (cmd_exact_op),
    .commit_op_taken         (u_engine.commit_op_taken),
    .commit_cmd              (u_engine.slot_cmd_q[u_engine.commit_op.cmd_slot]),
    .commit_finish           (u_engine.commit_finish),
    .commit_op_side          (u_engine.u_commit.op_side_q),
    .cmd_out_completion_valid(cmd_out_completion_valid),
    .cmd_out_completion_ready(cmd_out_completion_ready),
    .cmd_out_completion      (cmd_out_completion),
    .move_active             (u_engine.move_active)
);
