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

    input  logic [  SEARCH_SETS-1:0][EXACT_WAYS-1:0][INDEX_W-1:0] check_sets,
    input  logic [  SEARCH_SETS-1:0]                              check_set_valid,
    input  logic [WRITE_COUNT_W-1:0]                              check_writes,
    output logic                                                  check_hit
);

  typedef struct packed {
    logic                   slot_write;
    logic                   stash_write;
    logic [EXACT_WAY_W-1:0] way;
    logic [INDEX_W-1:0]     index;
  } write_log_t;

  write_log_t [WRITE_LOG_DEPTH-1:0] log_q;
  logic       [WRITE_LOG_DEPTH-1:0] entry_hit;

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

  // Only the writes made since the candidate read count. A candidate set has
  // one slot per way, so each entry needs one compare per set. A stash write
  // changes the free map and the stash match of every read, so it hits all.
  always_comb begin
    for (int e = 0; e < WRITE_LOG_DEPTH; e++) begin
      entry_hit[e] = log_q[e].stash_write;
      for (int k = 0; k < SEARCH_SETS; k++) begin
        if (check_set_valid[k] && log_q[e].slot_write
            && log_q[e].index == check_sets[k][log_q[e].way]) begin
          entry_hit[e] = 1'b1;
        end
      end
      entry_hit[e] = entry_hit[e] && (WRITE_COUNT_W'(e) < check_writes);
    end
  end

  assign check_hit = (check_writes > WRITE_COUNT_W'(WRITE_LOG_DEPTH)) || (entry_hit != '0);

endmodule
