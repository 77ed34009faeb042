// =============================================================================
// nfm_cmd_write_log.sv : recent table writes for the stale-read check
// =============================================================================

module nfm_cmd_write_log
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned EXACT_WAY_DEPTH = EXACT_WAY_ENTRIES,
    localparam int unsigned INDEX_W         = $clog2(EXACT_WAY_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                   log_write_valid,
    input logic                   log_write_slot,
    input logic                   log_write_stash,
    input logic [EXACT_WAY_W-1:0] log_write_way,
    input logic [    INDEX_W-1:0] log_write_index,

    input  logic [  SEARCH_SETS-1:0][   EXACT_WAYS-1:0][INDEX_W-1:0] check_sets,
    input  logic [  SEARCH_SETS-1:0]                                 check_set_valid,
    input  logic [  SEARCH_SETS-1:0][WRITE_COUNT_W-1:0]              check_set_writes,
    input  logic [WRITE_COUNT_W-1:0]                                 check_writes,
    output logic                                                     check_hit,
    output logic                                                     check_stash_hit
);

  typedef struct packed {
    logic                   slot_write;
    logic                   stash_write;
    logic [EXACT_WAY_W-1:0] way;
    logic [INDEX_W-1:0]     index;
  } write_log_t;

  write_log_t [WRITE_LOG_DEPTH-1:0] log_q;
  logic       [WRITE_LOG_DEPTH-1:0] entry_hit;
  logic       [WRITE_LOG_DEPTH-1:0] stash_hit;

  // Newest write in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
    end else if (log_write_valid) begin
      log_q <= {
        log_q[WRITE_LOG_DEPTH-2:0], log_write_slot, log_write_stash, log_write_way, log_write_index
      };
    end
  end

  // Only the writes made since a set was read count against it. A set
  // counts the writes between the candidate read and its own read, which its
  // read already saw. A candidate set has one slot per way, so each entry
  // needs one compare per set. A stash write changes the free map of every
  // read and is reported on its own.
  logic [SEARCH_SETS-1:0][WRITE_COUNT_W-1:0] set_since;

  always_comb begin
    for (int k = 0; k < SEARCH_SETS; k++) begin
      set_since[k] = check_writes - check_set_writes[k];
    end
  end

  always_comb begin
    for (int e = 0; e < WRITE_LOG_DEPTH; e++) begin
      stash_hit[e] = log_q[e].stash_write && (WRITE_COUNT_W'(e) < check_writes);
      entry_hit[e] = 1'b0;
      for (int k = 0; k < SEARCH_SETS; k++) begin
        if (check_set_valid[k] && log_q[e].slot_write && (WRITE_COUNT_W'(e) < set_since[k])
            && log_q[e].index == check_sets[k][log_q[e].way]) begin
          entry_hit[e] = 1'b1;
        end
      end
    end
  end

  logic overflow;

  // The writes that no longer fit in the log could be of any kind
  assign overflow        = check_writes > WRITE_COUNT_W'(WRITE_LOG_DEPTH);
  assign check_hit       = overflow || (entry_hit != '0);
  assign check_stash_hit = overflow || (stash_hit != '0);

endmodule
