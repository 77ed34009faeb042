// =============================================================================
// nfm_rcache_pkg.sv : record cache local types
// =============================================================================

package nfm_rcache_pkg;

  import nfm_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The execution build alone uses part of these constants. Line, tracker and
  // slot fields keep their full-size widths, and reduced sizes leave the upper
  // bits zero.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LINE_W = CACHE_SET_W + CACHE_WAY_W;
  localparam int unsigned WB_SLOT_W = TRACKER_W;
  localparam int unsigned AGE_LIMIT = RECORD_OP_AGE_LIMIT;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT) + 1;
  localparam int unsigned ROOM_PASS_INTERVAL = 256;
  localparam int unsigned ROOM_PASS_W = $clog2(ROOM_PASS_INTERVAL);
  localparam int unsigned EXEC_STAGES = 5;
  localparam int unsigned DATA_FLIGHT = 3;
  localparam int unsigned FLIGHT_W = 10;
  localparam int unsigned PARK_COUNT = 16;
  localparam int unsigned PARK_SMALL_COUNT = 8;
  localparam int unsigned PARK_RESERVE = 5;
  localparam int unsigned PARK_CLAIM_RETRIES = 2;
  localparam int unsigned ARBITER_ROOM = 4;

  localparam logic [DRAM_ID_W-1:0] WRITE_ID_BASE = DRAM_ID_W'(TRACKERS);

  /* verilator lint_on UNUSEDPARAM */

  // Parked misses, fewer for builds with few trackers
  function automatic int unsigned park_entries(input int unsigned tracker_count);
    return (tracker_count < 16) ? PARK_SMALL_COUNT : PARK_COUNT;
  endfunction

  // Free trackers, chain entries and write-back slots that sources other
  // than packet updates leave at the arbiter, one for builds with few trackers
  function automatic int unsigned arbiter_room(input int unsigned tracker_count);
    return (tracker_count < 16) ? 1 : ARBITER_ROOM;
  endfunction

  // ===========================================================================
  // Operations inside the record path
  // ===========================================================================

  // A flush step carries the set to walk in the low record_index bits
  typedef struct packed {
    record_op_t op;
    logic       flush_step;
    logic       epoch;
  } rcache_op_t;

  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RCACHE_OP_W = $bits(rcache_op_t);
  /* verilator lint_on UNUSEDPARAM */

  // Tag stage to data stage
  typedef struct packed {
    logic                 has_op;
    logic                 no_fetch;
    logic                 has_victim;
    logic                 victim_of_miss;
    logic [TRACKER_W-1:0] tracker;
    logic [WB_SLOT_W-1:0] wb_slot;
    logic [LINE_W-1:0]    line;
    rcache_op_t           op;
  } data_item_t;

  // Operation offered to nfm_exec
  typedef struct packed {
    rcache_op_t        op;
    logic [LINE_W-1:0] line;
  } exec_op_t;

endpackage
