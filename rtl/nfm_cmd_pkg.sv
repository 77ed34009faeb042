// =============================================================================
// nfm_cmd_pkg.sv : command engine local types
// =============================================================================

package nfm_cmd_pkg;

  import nfm_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CMD_FIFO_DEPTH = CMD_OVERLAP;
  localparam int unsigned CMD_FIFO_W = $clog2(CMD_FIFO_DEPTH);
  localparam int unsigned CMD_W = CMD_BYTES * 8;
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned WRITE_LOG_DEPTH = 16;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_LOG_DEPTH + 2);
  localparam int unsigned RECORD_COUNT_W = RECORD_W + 1;
  localparam int unsigned INFO_MIN_W = 12;
  localparam int unsigned INFO_MOVES_LSB = 8;
  localparam int unsigned PREFIX_W = 8;
  localparam int unsigned FIELD_ENABLE_W = 6;
  localparam int unsigned ADDR_BITS = 128;
  localparam int unsigned PATH_W = $clog2(CUCKOO_DEPTH_MAX + 1);
  localparam int unsigned CUCKOO_WALKS = EXACT_WAYS;
  localparam int unsigned WALK_W = $clog2(CUCKOO_WALKS);
  localparam int unsigned SEARCH_SETS = 1 + CUCKOO_WALKS * CUCKOO_DEPTH_MAX;
  localparam int unsigned SET_INDEX_W = $clog2(SEARCH_SETS);
  localparam int unsigned READ_TAGS = CMD_OVERLAP * CUCKOO_WALKS;
  localparam int unsigned READ_TAG_W = $clog2(READ_TAGS);
  localparam int unsigned NODE_W = $clog2(CUCKOO_DEPTH_MAX);

  // ===========================================================================
  // Command byte offsets
  // ===========================================================================

  localparam int unsigned OFS_OPCODE = 0;
  localparam int unsigned OFS_TAG = 4;
  localparam int unsigned OFS_ACTION = 8;
  localparam int unsigned OFS_SRC_ADDR = 16;
  localparam int unsigned OFS_DST_ADDR = 32;
  localparam int unsigned OFS_SRC_PORT = 48;
  localparam int unsigned OFS_DST_PORT = 50;
  localparam int unsigned OFS_PROTO = 52;
  localparam int unsigned OFS_L3_TYPE = 53;
  localparam int unsigned OFS_VLAN = 54;
  localparam int unsigned OFS_SRC_PREFIX = 56;
  localparam int unsigned OFS_DST_PREFIX = 57;
  localparam int unsigned OFS_ENABLE = 58;
  localparam int unsigned OFS_WILD_INDEX = 59;
  localparam int unsigned OFS_FIRST_RECORD = 8;
  localparam int unsigned OFS_COUNT = 12;

  // ===========================================================================
  // Decoded command
  // ===========================================================================

  typedef enum logic [3:0] {
    KIND_EXACT_ADD    = 4'd0,
    KIND_EXACT_DELETE = 4'd1,
    KIND_EXACT_MODIFY = 4'd2,
    KIND_WILD_ADD     = 4'd3,
    KIND_WILD_DELETE  = 4'd4,
    KIND_WILD_MODIFY  = 4'd5,
    KIND_RECORD       = 4'd6,
    KIND_FLUSH        = 4'd7,
    KIND_FENCE        = 4'd8,
    KIND_STATUS       = 4'd9,
    KIND_STASH_MOVE   = 4'd10
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e                 kind;
    logic [31:0]               tag;
    cmd_status_e               status;
    flow_key_t                 key;
    action_t                   action;
    logic [PREFIX_W-1:0]       src_prefix;
    logic [PREFIX_W-1:0]       dst_prefix;
    logic [FIELD_ENABLE_W-1:0] field_enable;
    logic [WILD_W-1:0]         wild_index;
    record_op_kind_e           record_kind;
    logic [RECORD_W-1:0]       first_record;
    logic [RECORD_COUNT_W-1:0] record_count;
    mark_sequence_t            mark;
  } cmd_decoded_t;

  // Fetched command beat
  typedef struct packed {
    mark_sequence_t   mark;
    logic             read_error;
    logic [CMD_W-1:0] data;
  } cmd_beat_t;

  // Wildcard rule without its action, as kept in the shadow copy
  typedef struct packed {
    flow_key_t value;
    flow_key_t mask;
  } wild_match_t;

  localparam int unsigned WILD_MATCH_W = $bits(wild_match_t);

endpackage
