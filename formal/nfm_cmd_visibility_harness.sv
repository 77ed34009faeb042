// =============================================================================
// nfm_cmd_visibility_harness.sv : rule visibility through table writes
// =============================================================================

// The whole command engine runs against an abstract rule table of four ways
// of DEPTH slots and a stash of two entries. The table starts from any legal
// contents. Apart from its stash copy the engine keeps nothing about the
// table between commands, so an engine leaving reset meets every table that
// earlier commands could have built. The stash copy starts empty unless
// STASH_SEEDED is set, and then no start stash rule is moved in the
// background. Keys, actions and the hash are narrow symbols.
// COMMAND_LIMIT caps the number of commands (zero for no cap). FULL_ADDS
// makes every command an add whose candidate slots are all taken.
// STASH_FULL starts with both stash entries taken, so such an add searches
// for a path. CUCKOO_DEPTH fixes the depth limit (zero leaves it free from
// one to two). STASH_SEEDED starts the engine's stash copy from the table's
// stash, so a background stash move can start in the first cycles.
// EARLY_COMMANDS offers the commands from the first cycle after reset on.
// PROMPT_TABLE makes the table take every operation, and PROMPT_RESULTS
// makes it answer every read after the least latency.
module nfm_cmd_visibility_harness
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned COMMAND_LIMIT  = 0,
    parameter  bit          FULL_ADDS      = 1'b0,
    parameter  bit          STASH_FULL     = 1'b0,
    parameter  bit          STASH_SEEDED   = 1'b0,
    parameter  int unsigned CUCKOO_DEPTH   = 0,
    parameter  bit          EARLY_COMMANDS = 1'b0,
    parameter  bit          PROMPT_TABLE   = 1'b0,
    parameter  bit          PROMPT_RESULTS = 1'b0,
    parameter  int unsigned DEPTH          = 4,
    parameter  int unsigned KEY_BITS       = 4,
    localparam int unsigned WAYS           = EXACT_WAYS,
    localparam int unsigned STASH_DEPTH    = 2,
    localparam int unsigned ACTION_BITS    = 2,
    localparam int unsigned ENTRY_W        = 1 + KEY_BITS + ACTION_BITS,
    localparam int unsigned KEYS           = 1 << KEY_BITS,
    localparam int unsigned DEPTH_W        = $clog2(DEPTH),
    localparam int unsigned RECORD_LIMIT   = 8
) (
    input logic clk,

    // Commands
    input logic                command_valid,
    input logic [         1:0] command_kind,
    input logic [KEY_BITS-1:0] command_key,
    input logic [         1:0] command_action,

    // Lookup stream timing
    input logic table_ready,
    input logic result_release,
    input logic completion_ready,

    // Symbols, sampled in the reset cycle
    input logic [       WAYS-1:0][  DEPTH-1:0][ENTRY_W-1:0] symbol_table,
    input logic [STASH_DEPTH-1:0][ENTRY_W-1:0]              symbol_stash,
    input logic [            3:0]                           symbol_depth_limit,
    input logic [       KEYS-1:0][   WAYS-1:0][DEPTH_W-1:0] symbol_hash,
    input logic [   KEY_BITS-1:0]                           symbol_watch_key
);

  localparam int unsigned COPIES_W = $clog2(WAYS + STASH_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = READ_TAGS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned MIN_LATENCY = 1;
  localparam int unsigned ORDINAL_W = 3;
  localparam int unsigned MOVES_W = 4;
  localparam int unsigned MAX_DEPTH = 2;

  typedef struct packed {
    logic                   valid;
    logic [KEY_BITS-1:0]    key;
    logic [ACTION_BITS-1:0] action;
  } small_entry_t;

  typedef struct packed {
    logic [CMD_SLOT_W-1:0]        tag;
    logic [EXACT_WAY_W-1:0]       walk;
    logic [WAYS-1:0][DEPTH_W-1:0] index;
    small_entry_t [WAYS-1:0]      way_entry;
    logic                         stash_hit;
    logic [STASH_W-1:0]           stash_hit_index;
    logic [STASH_DEPTH-1:0]       stash_free;
  } small_result_t;

  // ===========================================================================
  // Narrow keys and actions
  // ===========================================================================

  function automatic flow_key_t full_key(input logic [KEY_BITS-1:0] key);
    flow_key_t value;
    value          = '0;
    value.src_port = 16'(key);
    return value;
  endfunction

  function automatic action_t full_action(input logic [ACTION_BITS-1:0] action);
    action_t value;
    value              = '0;
    value.kind         = ACT_RECORD;
    value.record_index = RECORD_W'(action);
    return value;
  endfunction

  function automatic exact_entry_t full_entry(input small_entry_t entry);
    exact_entry_t value;
    value = '0;
    if (entry.valid) begin
      value.valid  = 1'b1;
      value.key    = full_key(entry.key);
      value.action = full_action(entry.action);
    end
    return value;
  endfunction

  function automatic small_entry_t small_entry(input exact_entry_t entry);
    small_entry_t value;
    value.valid  = entry.valid;
    value.key    = entry.key.src_port[KEY_BITS-1:0];
    value.action = entry.action.record_index[ACTION_BITS-1:0];
    return value;
  endfunction

  // ===========================================================================
  // Reset and symbols
  // ===========================================================================

  logic [    KEYS-1:0][WAYS-1:0][DEPTH_W-1:0] hash_index;
  logic [KEY_BITS-1:0]                        watch_key;

  logic                                       rst_n;
  logic [         3:0]                        depth_limit;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depth_limit <= symbol_depth_limit;
      hash_index  <= symbol_hash;
      watch_key   <= symbol_watch_key;
    end
  end

  // ===========================================================================
  // Abstract table
  // ===========================================================================

  small_entry_t [       WAYS-1:0][DEPTH-1:0] table_q;
  small_entry_t [STASH_DEPTH-1:0]            stash_q;
  small_entry_t [       WAYS-1:0][DEPTH-1:0] table_next;
  small_entry_t [STASH_DEPTH-1:0]            stash_next;

  function automatic logic [COPIES_W-1:0] copies_of(input small_entry_t [WAYS-1:0][DEPTH-1:0] ways,
                                                    input small_entry_t [STASH_DEPTH-1:0] stash,
                                                    input logic [KEY_BITS-1:0] key);
    logic [COPIES_W-1:0] count;
    count = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (ways[w][i].valid && ways[w][i].key == key) begin
          count = count + 1'b1;
        end
      end
    end
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (stash[e].valid && stash[e].key == key) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Action a lookup returns, way 0 first and stash last
  function automatic logic [ACTION_BITS-1:0] seen_action(
      input small_entry_t [WAYS-1:0][DEPTH-1:0] ways, input small_entry_t [STASH_DEPTH-1:0] stash,
      input logic [KEY_BITS-1:0] key);
    logic                   found;
    logic [ACTION_BITS-1:0] action;
    found  = 1'b0;
    action = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (!found && ways[w][hash_index[key][w]].valid && ways[w][hash_index[key][w]].key == key) begin
        found  = 1'b1;
        action = ways[w][hash_index[key][w]].action;
      end
    end
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (!found && stash[e].valid && stash[e].key == key) begin
        found  = 1'b1;
        action = stash[e].action;
      end
    end
    return action;
  endfunction

  // Every copy of a key carries one action
  function automatic logic copies_agree(
      input small_entry_t [WAYS-1:0][DEPTH-1:0] ways, input small_entry_t [STASH_DEPTH-1:0] stash,
      input logic [KEY_BITS-1:0] key, input logic [ACTION_BITS-1:0] action);
    logic agree;
    agree = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (ways[w][i].valid && ways[w][i].key == key && ways[w][i].action != action) begin
          agree = 1'b0;
        end
      end
    end
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (stash[e].valid && stash[e].key == key && stash[e].action != action) begin
        agree = 1'b0;
      end
    end
    return agree;
  endfunction

  // Legal starting table: every rule in its own slot and held once
  always_comb begin
    if (!rst_n) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (symbol_table[w][i][ENTRY_W-1]) begin
            assume (symbol_hash[symbol_table[w][i][ENTRY_W-2-:KEY_BITS]][w] == DEPTH_W'(i));
            assume (copies_of(
                symbol_table, symbol_stash, symbol_table[w][i][ENTRY_W-2-:KEY_BITS]
            ) == COPIES_W'(1));
          end
        end
      end
      for (int e = 0; e < STASH_DEPTH; e++) begin
        if (symbol_stash[e][ENTRY_W-1]) begin
          assume (copies_of(symbol_table, symbol_stash, symbol_stash[e][ENTRY_W-2-:KEY_BITS]) ==
                  COPIES_W'(1));
        end
      end
      if (CUCKOO_DEPTH == 0) begin
        assume (symbol_depth_limit >= 4'd1 && symbol_depth_limit <= 4'(MAX_DEPTH));
      end else begin
        assume (symbol_depth_limit == 4'(CUCKOO_DEPTH));
      end
      if (STASH_FULL) begin
        for (int e = 0; e < STASH_DEPTH; e++) begin
          assume (symbol_stash[e][ENTRY_W-1]);
        end
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic          idle;
  logic          decode_engine_valid;
  logic          decode_engine_ready;
  cmd_decoded_t  decode_engine_cmd;
  logic          cmd_exact_op_valid;
  table_op_t     cmd_exact_op;
  logic          exact_cmd_result_valid;
  table_result_t exact_cmd_result;
  logic          cmd_out_completion_valid;
  completion_t   cmd_out_completion;

  /* verilator lint_off PINCONNECTEMPTY */
  nfm_cmd_engine #(
      .EXACT_WAY_DEPTH  (DEPTH),
      .EXACT_STASH_DEPTH(STASH_DEPTH),
      .RECORD_COUNT     (RECORD_LIMIT)
  ) u_engine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_cmd_cuckoo_depth     (depth_limit),
      .decode_engine_valid      (decode_engine_valid),
      .decode_engine_ready      (decode_engine_ready),
      .decode_engine_cmd        (decode_engine_cmd),
      .engine_fetch_slot_free   (),
      .fetch_engine_credits     ((CMD_FIFO_W + 1)'(CMD_OVERLAP)),
      .cmd_exact_op_valid       (cmd_exact_op_valid),
      .cmd_exact_op_ready       (table_ready),
      .cmd_exact_op             (cmd_exact_op),
      .exact_cmd_result_valid   (exact_cmd_result_valid),
      .exact_cmd_result         (exact_cmd_result),
      .exact_cmd_mark_sequence  ('0),
      .cmd_rcache_op_valid      (),
      .cmd_rcache_op_ready      (1'b1),
      .cmd_rcache_op            (),
      .rcache_cmd_done_valid    (1'b0),
      .rcache_cmd_done_slot     ('0),
      .rcache_cmd_done_exported (1'b0),
      .rcache_cmd_done_ring_full(1'b0),
      .cmd_rcache_flush_request (),
      .rcache_cmd_flush_done    (1'b0),
      .rcache_cmd_fence_passed  (1'b0),
      .rcache_cmd_packet_ahead  (1'b0),
      .cmd_out_completion_valid (cmd_out_completion_valid),
      .cmd_out_completion_ready (completion_ready),
      .cmd_out_completion       (cmd_out_completion),
      .cmd_csr_counter_inc      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The script takes the reset off the valid bits of the engine's stash copy,
  // so with STASH_SEEDED the copy starts equal to the table's stash. Every
  // stash rule then starts untried, as after a write that freed a slot.
  if (STASH_SEEDED) begin : g_seeded
    always_comb begin
      if (!rst_n) begin
        for (int e = 0; e < STASH_DEPTH; e++) begin
          assume (u_engine.u_stash.valid_q[e] == symbol_stash[e][ENTRY_W-1]);
          if (symbol_stash[e][ENTRY_W-1]) begin
            assume (u_engine.u_stash.entry_q[e] == full_entry(small_entry_t'(symbol_stash[e])));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Commands in flight
  // ===========================================================================

  logic                      dispatch_fire;
  logic                      completion_fire;
  logic      [ORDINAL_W-1:0] dispatch_ordinal_q;
  logic      [ORDINAL_W-1:0] completion_ordinal_q;
  cmd_kind_e                 command_kind_full;

  always_comb begin
    unique case (command_kind)
      2'd0:    command_kind_full = KIND_EXACT_ADD;
      2'd1:    command_kind_full = KIND_EXACT_DELETE;
      default: command_kind_full = KIND_EXACT_MODIFY;
    endcase
  end

  // With FULL_ADDS every command is an add whose candidate slots are taken
  always_comb begin
    if (FULL_ADDS && rst_n && command_valid) begin
      assume (command_kind == 2'd0);
      for (int w = 0; w < WAYS; w++) begin
        assume (table_q[w][hash_index[command_key][w]].valid);
      end
    end
  end

  // A limit of zero lets commands in at any time
  logic [ORDINAL_W-1:0] offered_count_q;
  logic                 offer_open;

  assign offer_open = COMMAND_LIMIT == 0 || offered_count_q < ORDINAL_W'(COMMAND_LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_count_q <= '0;
    end else if (dispatch_fire && offered_count_q != '1) begin
      offered_count_q <= offered_count_q + 1'b1;
    end
  end

  always_comb begin
    decode_engine_valid      = rst_n && command_valid && offer_open;
    decode_engine_cmd        = '0;
    decode_engine_cmd.kind   = command_kind_full;
    decode_engine_cmd.tag    = 32'(dispatch_ordinal_q);
    decode_engine_cmd.status = STATUS_DONE;
    decode_engine_cmd.key    = full_key(command_key);
    decode_engine_cmd.action = full_action(command_action);
  end

  assign dispatch_fire = decode_engine_valid && decode_engine_ready;

  // Two-move task environment
  if (EARLY_COMMANDS) begin : g_early_commands
    always_comb begin
      if (rst_n && offer_open) begin
        assume (command_valid);
      end
    end
  end

  if (PROMPT_TABLE) begin : g_prompt_table
    always_comb begin
      assume (table_ready);
    end
  end

  if (PROMPT_RESULTS) begin : g_prompt_results
    always_comb begin
      assume (result_release);
    end
  end

  assign idle            = dispatch_ordinal_q == completion_ordinal_q && !cmd_out_completion_valid;
  assign completion_fire = cmd_out_completion_valid && completion_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_ordinal_q   <= '0;
      completion_ordinal_q <= '0;
    end else begin
      if (dispatch_fire) begin
        dispatch_ordinal_q <= dispatch_ordinal_q + 1'b1;
      end
      if (completion_fire) begin
        completion_ordinal_q <= completion_ordinal_q + 1'b1;
      end
    end
  end

  // The command of a table write, taken when the engine loads the operation.
  // The move count of an exact add is in its info from the first move on. A
  // command beside a path writes under its own slot.
  cmd_kind_e                writer_kind_q;
  logic      [KEY_BITS-1:0] writer_key_q;
  logic                     writer_last_q;
  logic                     writer_side_q;
  logic      [ MOVES_W-1:0] writer_moves_q;

  always_ff @(posedge clk) begin
    if (u_engine.commit_op_taken) begin
      writer_kind_q  <= u_engine.slot_cmd_q[u_engine.commit_op.cmd_slot].kind;
      writer_key_q   <= u_engine.slot_cmd_q[u_engine.commit_op.cmd_slot].key.src_port[KEY_BITS-1:0];
      writer_last_q  <= u_engine.commit_finish;
      writer_side_q  <= u_engine.u_commit.op_side_q;
      writer_moves_q <= u_engine.commit_info[INFO_MOVES_LSB+:MOVES_W];
    end
  end

  function automatic logic writer_is(input cmd_kind_e kind, input logic [KEY_BITS-1:0] key);
    return writer_kind_q == kind && writer_key_q == key;
  endfunction

  // ===========================================================================
  // Lookup stream
  // ===========================================================================

  logic                         op_fire;
  logic                         slot_write;
  logic                         stash_write;
  logic                         table_write;
  logic                         read_take;
  small_entry_t                 write_entry;
  logic          [KEY_BITS-1:0] read_key;
  small_result_t                read_answer;

  assign op_fire     = cmd_exact_op_valid && table_ready;
  assign slot_write  = op_fire && cmd_exact_op.kind == TOP_WRITE_SLOT;
  assign stash_write = op_fire && cmd_exact_op.kind == TOP_WRITE_STASH;
  assign table_write = slot_write || stash_write;
  assign read_take   = op_fire && cmd_exact_op.kind == TOP_READ;
  assign write_entry = small_entry(cmd_exact_op.entry);
  assign read_key    = cmd_exact_op.entry.key.src_port[KEY_BITS-1:0];

  // Reads see every write ahead of them in the stream
  always_comb begin
    read_answer      = '0;
    read_answer.tag  = cmd_exact_op.cmd_slot;
    read_answer.walk = cmd_exact_op.walk;
    for (int w = 0; w < WAYS; w++) begin
      read_answer.index[w]     = hash_index[read_key][w];
      read_answer.way_entry[w] = table_q[w][hash_index[read_key][w]];
    end
    for (int e = STASH_DEPTH - 1; e >= 0; e--) begin
      read_answer.stash_free[e] = !stash_q[e].valid;
      if (stash_q[e].valid && stash_q[e].key == read_key) begin
        read_answer.stash_hit       = 1'b1;
        read_answer.stash_hit_index = STASH_W'(e);
      end
    end
  end

  always_comb begin
    table_next = table_q;
    stash_next = stash_q;
    if (slot_write) begin
      table_next[cmd_exact_op.way][DEPTH_W'(cmd_exact_op.index)] = write_entry;
    end
    if (stash_write) begin
      stash_next[1'(cmd_exact_op.stash_index)] = write_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q <= symbol_table;
      stash_q <= symbol_stash;
    end else begin
      table_q <= table_next;
      stash_q <= stash_next;
    end
  end

  // Answers in stream order, no earlier than the pipeline allows
  small_result_t [QUEUE_DEPTH-1:0]      queue_answer_q;
  logic          [QUEUE_DEPTH-1:0][2:0] queue_age_q;
  logic          [    QUEUE_W-1:0]      queue_head_q;
  logic          [    QUEUE_W-1:0]      queue_tail_q;
  logic          [      QUEUE_W:0]      queue_count_q;
  logic                                 queue_pop;
  small_result_t                        head_answer;

  assign head_answer = queue_answer_q[queue_head_q];
  assign queue_pop = queue_count_q != '0 && result_release
      && queue_age_q[queue_head_q] >= 3'(MIN_LATENCY);
  assign exact_cmd_result_valid = queue_pop;

  always_comb begin
    exact_cmd_result                 = '0;
    exact_cmd_result.cmd_slot        = head_answer.tag;
    exact_cmd_result.walk            = head_answer.walk;
    exact_cmd_result.stash_hit       = head_answer.stash_hit;
    exact_cmd_result.stash_hit_index = head_answer.stash_hit_index;
    exact_cmd_result.stash_free      = STASH_ENTRIES'(head_answer.stash_free);
    for (int w = 0; w < WAYS; w++) begin
      exact_cmd_result.index[w]     = EXACT_INDEX_W'(head_answer.index[w]);
      exact_cmd_result.way_entry[w] = full_entry(head_answer.way_entry[w]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (queue_age_q[q] != 3'd7) begin
          queue_age_q[q] <= queue_age_q[q] + 1'b1;
        end
      end
      if (read_take) begin
        queue_answer_q[queue_tail_q] <= read_answer;
        queue_age_q[queue_tail_q]    <= 3'd1;
        queue_tail_q                 <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(read_take) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  // Table writes of the current path, counted from its first move
  logic [MOVES_W-1:0] path_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_writes_q <= '0;
    end else if (table_write && writer_moves_q != '0) begin
      path_writes_q <= writer_last_q ? '0 : path_writes_q + 1'b1;
    end
  end

  // ===========================================================================
  // Watched rule
  // ===========================================================================

  // The watched key is a free symbol, so the properties hold for every key
  logic [COPIES_W-1:0] copies_before;
  logic [COPIES_W-1:0] copies_after;
  logic                watch_deleted;
  logic                watch_modified;

  assign copies_before  = copies_of(table_q, stash_q, watch_key);
  assign copies_after   = copies_of(table_next, stash_next, watch_key);
  assign watch_deleted  = writer_is(KIND_EXACT_DELETE, watch_key);
  assign watch_modified = writer_is(KIND_EXACT_MODIFY, watch_key);

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // Every operation is one the table knows
      if (op_fire) begin
        a_known_kind :
        assert (cmd_exact_op.kind inside {TOP_READ, TOP_WRITE_SLOT, TOP_WRITE_STASH});
      end
      if (read_take) begin
        a_read_key_narrow : assert (cmd_exact_op.entry.key == full_key(read_key));
      end
      if (table_write && write_entry.valid) begin
        a_entry_narrow : assert (cmd_exact_op.entry == full_entry(write_entry));
      end
      if (slot_write) begin
        a_slot_in_range : assert (cmd_exact_op.index < EXACT_INDEX_W'(DEPTH));
      end
      if (stash_write) begin
        a_stash_in_range : assert (cmd_exact_op.stash_index < STASH_W'(STASH_DEPTH));
      end

      // A rule is written only to its own slot of a way
      if (slot_write && write_entry.valid) begin
        a_own_slot :
        assert (DEPTH_W'(cmd_exact_op.index) == hash_index[write_entry.key][cmd_exact_op.way]);
      end

      // A write never takes the last copy of a rule, except for its delete
      if (table_write && copies_before != '0 && copies_after == '0) begin
        a_visible : assert (watch_deleted);
      end

      // The action a lookup sees changes only by a modify of the rule
      if (table_write && copies_before != '0 && copies_after != '0 && !watch_modified) begin
        a_action_kept :
        assert (seen_action(
            table_next, stash_next, watch_key
        ) == seen_action(
            table_q, stash_q, watch_key
        ));
      end
      if (table_write && !watch_modified) begin
        a_copies_agree :
        assert (copies_agree(
            table_next, stash_next, watch_key, seen_action(table_next, stash_next, watch_key)
        ));
      end

      // A second copy lasts for one write, and none is left once a command ends
      if (table_write) begin
        a_copies_bound : assert (copies_after <= COPIES_W'(2));
      end
      if (table_write && copies_before == COPIES_W'(2)) begin
        a_old_copy_next : assert (copies_after == (writer_side_q ? COPIES_W'(2) : COPIES_W'(1)));
      end
      if (table_write && writer_last_q) begin
        a_no_dup_after_write : assert (copies_after <= COPIES_W'(1));
      end
      // A background stash move holds its rule twice between its two writes
      if (idle && !u_engine.move_active) begin
        a_no_dup_idle : assert (copies_before <= COPIES_W'(1));
      end

    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  if (FULL_ADDS) begin : g_move_covers
    always_comb begin
      if (rst_n) begin
        c_move_first : cover (table_write && writer_moves_q != '0 && !writer_last_q);
        c_move_last : cover (table_write && writer_moves_q != '0 && writer_last_q);
        c_watch_moved : cover (table_write && writer_moves_q != '0 && copies_after == COPIES_W'(2));
      end
    end
  end

  // Each write of a two-move path, the watched rule held twice on the way,
  // and the new rule written last
  if (FULL_ADDS && CUCKOO_DEPTH == 2) begin : g_path_covers
    always_comb begin
      if (rst_n) begin
        c_path_first :
        cover (table_write && writer_moves_q == MOVES_W'(2) && path_writes_q == '0
               && copies_after == COPIES_W'(2));
        c_path_second :
        cover (table_write && writer_moves_q == MOVES_W'(2) && path_writes_q == MOVES_W'(1)
               && copies_after == COPIES_W'(2));
        c_path_last :
        cover (table_write && writer_moves_q == MOVES_W'(2) && path_writes_q == MOVES_W'(2)
               && writer_last_q && copies_before == '0 && copies_after == COPIES_W'(1));
      end
    end
  end

  if (!FULL_ADDS && !STASH_SEEDED) begin : g_write_covers
    always_comb begin
      if (rst_n) begin
        c_first_write : cover (table_write);
        c_stash_write : cover (stash_write && write_entry.valid && write_entry.key == watch_key);
        c_delete : cover (table_write && copies_before != '0 && copies_after == '0);
        c_modify :
        cover (table_write && watch_modified && seen_action(
            table_next, stash_next, watch_key
        ) != seen_action(
            table_q, stash_q, watch_key
        ));
      end
    end
  end

  if (STASH_SEEDED) begin : g_stash_move_covers
    always_comb begin
      if (rst_n) begin
        c_stash_move_slot :
        cover (slot_write && writer_kind_q == KIND_STASH_MOVE && copies_after == COPIES_W'(2));
        c_stash_move_clear :
        cover (stash_write && writer_kind_q == KIND_STASH_MOVE && writer_last_q
               && copies_before == COPIES_W'(2));
      end
    end
  end

endmodule
