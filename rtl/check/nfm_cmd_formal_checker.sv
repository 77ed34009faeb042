// =============================================================================
// nfm_cmd_formal_checker.sv : rule visibility through cuckoo moves
// =============================================================================

// The checker watches one rule key at a time, the key of the first rule
// written while none is watched, and follows its copies through the table
// write stream. Its slot in each way is learned from the writes of the key.
// The checker samples rst_n for disable iff while the design uses it as an
// asynchronous reset, which is intended.
/* verilator lint_off SYNCASYNCNET */
module nfm_cmd_formal_checker
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the kind, key and entry fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          decode_engine_valid,
    input logic                          decode_engine_ready,
    input cmd_decoded_t                  decode_engine_cmd,
    input logic         [CMD_SLOT_W-1:0] dispatch_slot,

    input logic      cmd_exact_op_valid,
    input logic      cmd_exact_op_ready,
    input table_op_t cmd_exact_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit operation loaded into the output register, and its slot
    input logic                  commit_op_taken,
    input logic [CMD_SLOT_W-1:0] commit_op_slot,
    input logic                  commit_op_side,

    // Slot moved into the completion register
    input logic                  retire_load,
    input logic [CMD_SLOT_W-1:0] retire_slot,

    input logic cmd_out_completion_valid,
    input logic cmd_out_completion_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned ORDINAL_W = 16;
  localparam int unsigned COPIES_W = $clog2(EXACT_WAYS + STASH_ENTRIES + 1);
  localparam int unsigned PATH_SLOTS = CUCKOO_DEPTH_MAX + 1;

  typedef struct packed {
    logic [EXACT_WAY_W-1:0]   way;
    logic [EXACT_INDEX_W-1:0] index;
  } slot_address_t;

  // ===========================================================================
  // Command shadow
  // ===========================================================================

  logic                                       dispatch_fire;
  logic                                       completion_fire;

  logic      [  ORDINAL_W-1:0]                dispatch_ordinal_q;
  logic      [  ORDINAL_W-1:0]                completion_ordinal_q;
  logic      [  ORDINAL_W-1:0]                completed_q;
  cmd_kind_e [CMD_OVERLAP-1:0]                shadow_kind_q;
  flow_key_t [CMD_OVERLAP-1:0]                shadow_key_q;
  logic      [CMD_OVERLAP-1:0][ORDINAL_W-1:0] shadow_ordinal_q;

  assign dispatch_fire   = decode_engine_valid && decode_engine_ready;
  assign completion_fire = cmd_out_completion_valid && cmd_out_completion_ready;

  // Commands can complete out of ring order, so the ordinal of the command in
  // the completion register is taken from its slot as it retires.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_ordinal_q <= '0;
      completed_q        <= '0;
    end else begin
      if (dispatch_fire) begin
        dispatch_ordinal_q <= dispatch_ordinal_q + 1'b1;
      end
      if (completion_fire) begin
        completed_q <= completed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_fire) begin
      shadow_kind_q[dispatch_slot]    <= decode_engine_cmd.kind;
      shadow_key_q[dispatch_slot]     <= decode_engine_cmd.key;
      shadow_ordinal_q[dispatch_slot] <= dispatch_ordinal_q;
    end
    if (retire_load) begin
      completion_ordinal_q <= shadow_ordinal_q[retire_slot];
    end
  end

  // A table write can still wait in the output register after its command
  // has retired and its slot has been given to a newer command, so the writer
  // is taken when the operation is loaded.
  cmd_kind_e                 writer_kind_q;
  flow_key_t                 writer_key_q;
  logic      [ORDINAL_W-1:0] writer_ordinal_q;
  logic                      writer_side_q;

  always_ff @(posedge clk) begin
    if (commit_op_taken) begin
      writer_kind_q    <= shadow_kind_q[commit_op_slot];
      writer_key_q     <= shadow_key_q[commit_op_slot];
      writer_ordinal_q <= shadow_ordinal_q[commit_op_slot];
      writer_side_q    <= commit_op_side;
    end
  end

  // ===========================================================================
  // Watched rule
  // ===========================================================================

  logic                                             op_fire;
  logic                                             op_write;
  logic                                             op_slot_write;
  logic                                             op_stash_write;
  logic                                             watch_q;
  flow_key_t                                        watch_key_q;
  logic      [   EXACT_WAYS-1:0]                    watch_way_q;
  logic      [   EXACT_WAYS-1:0]                    watch_index_known_q;
  logic      [   EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] watch_index_q;
  action_t   [   EXACT_WAYS-1:0]                    watch_action_q;
  logic      [STASH_ENTRIES-1:0]                    watch_stash_q;
  logic      [   EXACT_WAYS-1:0]                    watch_way_next;
  logic      [STASH_ENTRIES-1:0]                    watch_stash_next;
  logic                                             op_watched;
  logic                                             op_at_watched_slot;
  logic      [     COPIES_W-1:0]                    copies;
  logic      [     COPIES_W-1:0]                    copies_next;
  logic                                             writer_deletes;
  logic                                             writer_modifies;
  logic                                             action_kept;

  assign op_fire = cmd_exact_op_valid && cmd_exact_op_ready;
  assign op_slot_write = op_fire && cmd_exact_op.kind == TOP_WRITE_SLOT;
  assign op_stash_write = op_fire && cmd_exact_op.kind == TOP_WRITE_STASH;
  assign op_write = op_slot_write || op_stash_write;
  assign op_watched     = cmd_exact_op.entry.valid
      && (watch_q ? cmd_exact_op.entry.key == watch_key_q : 1'b1);
  assign op_at_watched_slot = watch_way_q[cmd_exact_op.way]
      && cmd_exact_op.index == watch_index_q[cmd_exact_op.way];

  assign writer_deletes = writer_kind_q == KIND_EXACT_DELETE && writer_key_q == watch_key_q;
  assign writer_modifies = writer_kind_q == KIND_EXACT_MODIFY && writer_key_q == watch_key_q;

  always_comb begin
    watch_way_next   = watch_way_q;
    watch_stash_next = watch_stash_q;
    if (op_slot_write && (op_watched || op_at_watched_slot)) begin
      watch_way_next[cmd_exact_op.way] = op_watched;
    end
    if (op_stash_write) begin
      watch_stash_next[cmd_exact_op.stash_index] = op_watched;
    end
  end

  assign copies      = COPIES_W'($countones({watch_way_q, watch_stash_q}));
  assign copies_next = COPIES_W'($countones({watch_way_next, watch_stash_next}));

  always_comb begin
    action_kept = 1'b1;
    for (int w = 0; w < EXACT_WAYS; w++) begin
      if (watch_way_q[w] && cmd_exact_op.entry.action != watch_action_q[w]) begin
        action_kept = 1'b0;
      end
    end
  end

  // A key is watched from its first write until its last copy is gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q             <= 1'b0;
      watch_way_q         <= '0;
      watch_stash_q       <= '0;
      watch_index_known_q <= '0;
    end else if (op_write) begin
      watch_q       <= copies_next != '0;
      watch_way_q   <= watch_way_next;
      watch_stash_q <= watch_stash_next;
      if (copies_next == '0) begin
        watch_index_known_q <= '0;
      end else if (op_slot_write && op_watched) begin
        watch_index_known_q[cmd_exact_op.way] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_write && op_watched) begin
      watch_key_q <= cmd_exact_op.entry.key;
    end
    if (op_slot_write && op_watched) begin
      watch_index_q[cmd_exact_op.way]  <= cmd_exact_op.index;
      watch_action_q[cmd_exact_op.way] <= cmd_exact_op.entry.action;
    end
  end

  // ===========================================================================
  // Duplicate and path tracking
  // ===========================================================================

  logic                           dup_active_q;
  logic          [ ORDINAL_W-1:0] dup_ordinal_q;
  logic                           path_open_q;
  logic          [ ORDINAL_W-1:0] path_ordinal_q;
  logic          [PATH_SLOTS-1:0] path_valid_q;
  slot_address_t [PATH_SLOTS-1:0] path_address_q;
  logic                           path_same_command;
  logic                           path_revisit;

  // A write of a command beside a path can go between two writes of the
  // path, and is left out of the path's tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_active_q <= 1'b0;
    end else if (op_write && !writer_side_q) begin
      dup_active_q <= watch_q && copies_next == COPIES_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (op_write && !writer_side_q && copies_next == COPIES_W'(2)) begin
      dup_ordinal_q <= writer_ordinal_q;
    end
  end

  // Writes of one command are contiguous in the stream, apart from those of
  // commands beside a path
  assign path_same_command = path_open_q && path_ordinal_q == writer_ordinal_q;

  always_comb begin
    path_revisit = 1'b0;
    for (int k = 0; k < PATH_SLOTS; k++) begin
      if (path_same_command && path_valid_q[k] && path_address_q[k].way == cmd_exact_op.way
          && path_address_q[k].index == cmd_exact_op.index) begin
        path_revisit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_open_q  <= 1'b0;
      path_valid_q <= '0;
    end else if (op_slot_write && !writer_side_q) begin
      path_open_q  <= 1'b1;
      path_valid_q <= path_same_command ? {path_valid_q[PATH_SLOTS-2:0], 1'b1} : PATH_SLOTS'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (op_slot_write && !writer_side_q) begin
      path_ordinal_q    <= writer_ordinal_q;
      path_address_q[0] <= '{way: cmd_exact_op.way, index: cmd_exact_op.index};
      for (int k = 1; k < PATH_SLOTS; k++) begin
        path_address_q[k] <= path_address_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_own_slot :
  assert property (op_slot_write && watch_q && op_watched && watch_index_known_q[cmd_exact_op.way]
                   |-> cmd_exact_op.index == watch_index_q[cmd_exact_op.way]);

  a_visible :
  assert property (op_write && copies != '0 && copies_next == '0 |-> writer_deletes);

  a_copies_bound :
  assert property (op_write |-> copies_next <= COPIES_W'(2));

  // A second copy is made only by a slot write, from a slot, or from the
  // stash by a stash move
  a_copy_by_move :
  assert property (op_write && copies_next == COPIES_W'(2)
                   |-> op_slot_write && (watch_stash_q == '0 || writer_kind_q == KIND_STASH_MOVE));

  a_old_slot_next :
  assert property (op_write && dup_active_q && !writer_side_q
                   |-> copies_next == COPIES_W'(1) && writer_ordinal_q == dup_ordinal_q);

  a_side_apart :
  assert property (op_write && dup_active_q && writer_side_q |-> copies_next == COPIES_W'(2));

  a_no_dup_at_end :
  assert property (completion_fire && dup_active_q |-> completion_ordinal_q != dup_ordinal_q);

  a_action_kept :
  assert property (op_write && watch_q && op_watched && copies != '0 && !writer_modifies
                   |-> action_kept);

  a_no_revisit :
  assert property (op_slot_write |-> !path_revisit);

  // A command completes only after its last table write has been taken
  a_write_before_completion :
  assert property (completion_fire && cmd_exact_op_valid
                   && cmd_exact_op.kind inside {TOP_WRITE_SLOT, TOP_WRITE_STASH, TOP_WRITE_WILD}
                   |-> writer_ordinal_q != completion_ordinal_q);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_rule_copied :
  cover property (op_write && copies_next == COPIES_W'(2));

  c_old_slot_overwritten :
  cover property (op_write && dup_active_q && copies_next == COPIES_W'(1));

  c_rule_deleted :
  cover property (op_write && copies != '0 && copies_next == '0);

  c_move_with_overlap :
  cover property (op_write && copies_next == COPIES_W'(2)
                                    && dispatch_ordinal_q - completed_q >= ORDINAL_W'(2));

  c_own_slot_known :
  cover property (op_slot_write && watch_q && op_watched && watch_index_known_q[cmd_exact_op.way]);

  c_long_path :
  cover property (op_slot_write && path_same_command && path_valid_q[1]);

endmodule

bind nfm_cmd nfm_cmd_formal_checker u_nfm_cmd_formal_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .decode_engine_valid     (u_engine.dispatch_fire),
    .decode_engine_ready     (1'b1),
    .decode_engine_cmd       (u_engine.dispatch_cmd),
    .dispatch_slot           (u_engine.alloc_slot),
    .cmd_exact_op_valid      (cmd_exact_op_valid),
    .cmd_exact_op_ready      (cmd_exact_op_ready),
    .cmd_exact_op            (cmd_exact_op),
    .commit_op_taken         (u_engine.commit_op_taken),
    .commit_op_slot          (u_engine.commit_op.cmd_slot),
    .commit_op_side          (u_engine.u_commit.op_side_q),
    .retire_load             (u_engine.retire_load),
    .retire_slot             (u_engine.retire_slot),
    .cmd_out_completion_valid(cmd_out_completion_valid),
    .cmd_out_completion_ready(cmd_out_completion_ready)
);
