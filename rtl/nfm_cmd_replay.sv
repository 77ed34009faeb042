// =============================================================================
// nfm_cmd_replay.sv : candidate read brought up to date
// =============================================================================

module nfm_cmd_replay
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH = EXACT_WAY_ENTRIES,
    parameter int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(EXACT_WAY_DEPTH),
    localparam int unsigned STASH_INDEX_W = $clog2(EXACT_STASH_DEPTH),
    localparam int unsigned SLOTS = CMD_OVERLAP,
    localparam int unsigned READ_W            = EXACT_WAYS * (INDEX_W + 2) + 1 + STASH_INDEX_W
        + EXACT_STASH_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Table writes as the engine's output register takes them
    input logic                  replay_write_valid,
    // Only the kind, place and entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input table_op_t             replay_write_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input flow_key_t [SLOTS-1:0] replay_slot_keys,

    // Candidate read of one slot and the writes made since
    input  logic [   CMD_SLOT_W-1:0] replay_slot,
    input  logic [WRITE_COUNT_W-1:0] replay_writes,
    input  logic [       READ_W-1:0] replay_read,
    output logic [       READ_W-1:0] replay_result,

    // Slot writes since a stored read that cleared one of its places
    input  logic [       READ_W-1:0] check_read,
    input  logic [WRITE_COUNT_W-1:0] check_writes,
    output logic                     check_freed
);

  typedef struct packed {
    logic [EXACT_WAYS-1:0][INDEX_W-1:0] index;
    logic [EXACT_WAYS-1:0]              way_valid;
    logic [EXACT_WAYS-1:0]              way_match;
    logic                               stash_hit;
    logic [STASH_INDEX_W-1:0]           stash_hit_index;
    logic [EXACT_STASH_DEPTH-1:0]       stash_free;
  } slot_read_t;

  typedef struct packed {
    logic                     slot_write;
    logic                     stash_write;
    logic [EXACT_WAY_W-1:0]   way;
    logic [INDEX_W-1:0]       index;
    logic [STASH_INDEX_W-1:0] stash_index;
    logic                     valid;
    logic [SLOTS-1:0]         match;
  } replay_entry_t;

  // ===========================================================================
  // Write log
  // ===========================================================================

  // Each write keeps whether its entry holds the key of each slot. The key
  // compare is made here, once per write, instead of at commit.
  replay_entry_t [WRITE_LOG_DEPTH-1:0] log_q;
  replay_entry_t                       log_next;

  always_comb begin
    log_next             = '0;
    log_next.slot_write  = replay_write_op.kind == TOP_WRITE_SLOT;
    log_next.stash_write = replay_write_op.kind == TOP_WRITE_STASH;
    log_next.way         = replay_write_op.way;
    log_next.index       = INDEX_W'(replay_write_op.index);
    log_next.stash_index = STASH_INDEX_W'(replay_write_op.stash_index);
    log_next.valid       = replay_write_op.entry.valid;
    for (int s = 0; s < SLOTS; s++) begin
      log_next.match[s] = replay_write_op.entry.valid
          && replay_write_op.entry.key == replay_slot_keys[s];
    end
  end

  // Newest write in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
    end else if (replay_write_valid) begin
      log_q <= {log_q[WRITE_LOG_DEPTH-2:0], log_next};
    end
  end

  // ===========================================================================
  // Replay
  // ===========================================================================

  // The newest write since the read decides each candidate slot and each
  // stash entry. The caller reads again when more writes were made than the
  // log holds.
  slot_read_t read;
  slot_read_t result;

  assign read = slot_read_t'(replay_read);

  always_comb begin
    logic [EXACT_STASH_DEPTH-1:0] stash_found;
    logic [EXACT_STASH_DEPTH-1:0] stash_valid;
    logic [EXACT_STASH_DEPTH-1:0] stash_match;
    logic [EXACT_STASH_DEPTH-1:0] holder;

    result = read;

    for (int w = 0; w < EXACT_WAYS; w++) begin
      for (int e = WRITE_LOG_DEPTH - 1; e >= 0; e--) begin
        if (WRITE_COUNT_W'(e) < replay_writes && log_q[e].slot_write
            && log_q[e].way == EXACT_WAY_W'(w) && log_q[e].index == read.index[w]) begin
          result.way_valid[w] = log_q[e].valid;
          result.way_match[w] = log_q[e].match[replay_slot];
        end
      end
    end

    stash_found = '0;
    stash_valid = '0;
    stash_match = '0;
    for (int j = 0; j < EXACT_STASH_DEPTH; j++) begin
      for (int e = WRITE_LOG_DEPTH - 1; e >= 0; e--) begin
        if (WRITE_COUNT_W'(e) < replay_writes && log_q[e].stash_write
            && log_q[e].stash_index == STASH_INDEX_W'(j)) begin
          stash_found[j] = 1'b1;
          stash_valid[j] = log_q[e].valid;
          stash_match[j] = log_q[e].match[replay_slot];
        end
      end
    end

    result.stash_hit       = 1'b0;
    result.stash_hit_index = '0;
    for (int j = EXACT_STASH_DEPTH - 1; j >= 0; j--) begin
      holder[j] = stash_found[j] ? stash_match[j]
          : (read.stash_hit && read.stash_hit_index == STASH_INDEX_W'(j));
      if (stash_found[j]) begin
        result.stash_free[j] = !stash_valid[j];
      end
      if (holder[j]) begin
        result.stash_hit       = 1'b1;
        result.stash_hit_index = STASH_INDEX_W'(j);
      end
    end
  end

  assign replay_result = READ_W'(result);

  // ===========================================================================
  // Freed candidate slots
  // ===========================================================================

  // Only the candidate set of the read is compared
  /* verilator lint_off UNUSEDSIGNAL */
  slot_read_t                       check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [WRITE_LOG_DEPTH-1:0] freed;

  assign check = slot_read_t'(check_read);

  always_comb begin
    for (int e = 0; e < WRITE_LOG_DEPTH; e++) begin
      freed[e] = WRITE_COUNT_W'(e) < check_writes && log_q[e].slot_write && !log_q[e].valid
          && log_q[e].index == check.index[log_q[e].way];
    end
  end

  // Writes that no longer fit in the log could have freed a place
  assign check_freed = freed != '0 || check_writes > WRITE_COUNT_W'(WRITE_LOG_DEPTH);

endmodule
