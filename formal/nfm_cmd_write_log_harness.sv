// =============================================================================
// nfm_cmd_write_log_harness.sv : stale-read check of the write log
// =============================================================================

// A write to a slot of a read set made since that set was read must be
// reported as a hit, and any stash write made since the candidate read as a
// stash hit. The log moves only on a write, so a write every cycle gives every
// sequence of log states, and the proof closes by induction once the log has
// been refilled. The log treats all ways, sets and index
// values alike, so way 0, index 0 of set 0 stands for every slot and set.
module nfm_cmd_write_log_harness
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,

    input logic                                                           log_write_slot,
    input logic                                                           log_write_stash,
    input logic [  EXACT_WAY_W-1:0]                                       log_write_way,
    input logic [EXACT_INDEX_W-1:0]                                       log_write_index,
    input logic [  SEARCH_SETS-1:0][   EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] check_sets,
    input logic [  SEARCH_SETS-1:0]                                       check_set_valid,
    input logic [  SEARCH_SETS-1:0][WRITE_COUNT_W-1:0]                    check_set_writes,
    input logic [WRITE_COUNT_W-1:0]                                       check_writes
);

  localparam int unsigned AGE_W = $clog2(WRITE_LOG_DEPTH + 2);
  localparam logic [AGE_W-1:0] AGE_NONE = AGE_W'(WRITE_LOG_DEPTH + 1);

  // ===========================================================================
  // Reset and the checked slot
  // ===========================================================================

  logic                     rst_n;
  logic [  EXACT_WAY_W-1:0] slot_way;
  logic [EXACT_INDEX_W-1:0] slot_index;
  logic [  SET_INDEX_W-1:0] set;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  assign slot_way   = '0;
  assign slot_index = '0;
  assign set        = '0;

  always_comb begin
    // Other sets and ways can only add hits, and slot indices are only
    // compared, so four bits of index give every case.
    assume (check_set_valid == SEARCH_SETS'(1) << set || check_set_valid == '0);
    for (int k = 0; k < SEARCH_SETS; k++) begin
      for (int w = 0; w < EXACT_WAYS; w++) begin
        if (SET_INDEX_W'(k) != set || EXACT_WAY_W'(w) != slot_way) begin
          assume (check_sets[k][w] == '0);
        end
      end
    end
    // A set is read at or after the candidate read
    assume (check_set_writes[set] <= check_writes);
    assume (log_write_index < EXACT_INDEX_W'(16));
    assume (!(log_write_slot && log_write_stash));
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic check_hit;
  logic check_stash_hit;

  nfm_cmd_write_log u_write_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .log_write_valid (rst_n),
      .log_write_slot  (log_write_slot),
      .log_write_stash (log_write_stash),
      .log_write_way   (log_write_way),
      .log_write_index (log_write_index),
      .check_sets      (check_sets),
      .check_set_valid (check_set_valid),
      .check_set_writes(check_set_writes),
      .check_writes    (check_writes),
      .check_hit       (check_hit),
      .check_stash_hit (check_stash_hit)
  );

  // ===========================================================================
  // Ages of the last slot write and the last stash write
  // ===========================================================================

  // Age 0 is the newest write in the log
  logic [AGE_W-1:0] slot_age_q;
  logic [AGE_W-1:0] stash_age_q;
  logic             slot_written;

  assign slot_written = log_write_slot && log_write_way == slot_way
      && log_write_index == slot_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_age_q  <= AGE_NONE;
      stash_age_q <= AGE_NONE;
    end else begin
      slot_age_q <= slot_written ? '0 : (slot_age_q >= AGE_NONE ? AGE_NONE : slot_age_q + 1'b1);
      stash_age_q <= log_write_stash ? '0
          : (stash_age_q >= AGE_NONE ? AGE_NONE : stash_age_q + 1'b1);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                     slot_in_set;
  logic [WRITE_COUNT_W-1:0] set_since;

  assign slot_in_set = check_set_valid[set] && check_sets[set][slot_way] == slot_index;
  assign set_since   = check_writes - check_set_writes[set];

  always_comb begin
    if (rst_n) begin
      if (slot_in_set && AGE_W'(slot_age_q) < AGE_W'(set_since)) begin
        a_slot_write_seen : assert (check_hit);
      end
      if (AGE_W'(stash_age_q) < AGE_W'(check_writes)) begin
        a_stash_write_seen : assert (check_stash_hit);
      end
      if (check_writes > WRITE_COUNT_W'(WRITE_LOG_DEPTH)) begin
        a_overflow_seen : assert (check_hit);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_slot_write_seen :
      cover (slot_in_set && slot_age_q == AGE_W'(WRITE_LOG_DEPTH - 1)
                                 && check_writes == WRITE_COUNT_W'(WRITE_LOG_DEPTH));
      c_stash_write_seen :
      cover (stash_age_q == AGE_W'(WRITE_LOG_DEPTH - 1)
                                  && check_writes == WRITE_COUNT_W'(WRITE_LOG_DEPTH));
      c_no_hit :
      cover (slot_in_set && slot_age_q == AGE_W'(3) && check_writes == WRITE_COUNT_W'(3)
                        && !check_hit);
      c_seen_by_read :
      cover (slot_in_set && slot_age_q == AGE_W'(2) && check_writes == WRITE_COUNT_W'(5)
                        && set_since == WRITE_COUNT_W'(2) && !check_hit);
    end
  end

endmodule
