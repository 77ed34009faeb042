// =============================================================================
// nfm_out_pkg.sv : local types of the ring writer
// =============================================================================

package nfm_out_pkg;

  import nfm_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANES = BEAT_BYTES / ENTRY_UNIT_BYTES;
  localparam int unsigned LANE_W = ENTRY_UNIT_BYTES * 8;
  localparam int unsigned LANE_COUNT_W = 3;
  localparam int unsigned UNIT_W = 20;
  localparam int unsigned BEAT_POS_W = UNIT_W - 2;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned ENTRY_DEPTH = 128;
  localparam int unsigned EXPORT_SLOTS = 4;
  localparam int unsigned RESERVE_ISSUERS = 2;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int unsigned WRITE_DEPTH = 32;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned BURST_DEPTH = 8;
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int unsigned READ_DEPTH = ENTRY_DEPTH - EXPORT_SLOTS;
  localparam int unsigned COMP_DEPTH = 2;
  localparam int unsigned COMP_COUNT_W = $clog2(COMP_DEPTH + 1);
  localparam int unsigned COMPLETION_BEATS = 2;
  localparam int unsigned COMPLETION_BEAT_COUNT_W = $clog2(COMPLETION_BEATS + 1);
  localparam int unsigned QUEUED_BEATS_MAX = MAX_BURST_BEATS + 1;
  localparam int unsigned RELEASED_MAX = QUEUED_BEATS_MAX + COMPLETION_BEATS;
  localparam int unsigned RELEASED_COUNT_W = $clog2(RELEASED_MAX + 1);
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned OUTSTANDING_MAX = 64;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned EXPORT_UNITS = (ENTRY_HDR_BYTES + RECORD_BYTES) / ENTRY_UNIT_BYTES;
  localparam int unsigned FLUSH_AGE = 64;
  localparam int unsigned FLUSH_AGE_W = $clog2(FLUSH_AGE + 1);
  localparam int unsigned FLUSH_WAIT = 64;
  localparam int unsigned FLUSH_WAIT_W = $clog2(FLUSH_WAIT + 1);
  localparam int unsigned SIZE_LOG2_MIN = 12;
  localparam int unsigned SIZE_LOG2_MAX = 24;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ===========================================================================
  // Queued entry, header first then inline payload or frame bytes
  // ===========================================================================

  typedef struct packed {
    logic [RING_W-1:0]      ring;
    logic                   from_pbuf;
    logic [FRAME_LEN_W-1:0] payload_bytes;
    entry_hdr_t             header;
    logic [DATA_W-1:0]      payload;
  } entry_t;

  // ===========================================================================
  // Delivery in the decision stage
  // ===========================================================================

  typedef struct packed {
    action_kind_e           kind;
    logic [CHANNEL_W-1:0]   channel;
    logic [CELL_W-1:0]      handle;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [FRAME_LEN_W-1:0] payload_bytes;
    logic                   rx_port;
    logic [TIME_W-1:0]      timestamp;
    match_source_e          match_source;
    phdr_t                  header;
  } decision_t;

  // ===========================================================================
  // Ring beat from the lane packer
  // ===========================================================================

  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [BEAT_POS_W-1:0]   pos;
    logic [DATA_W-1:0]       data;
    logic [KEEP_W-1:0]       strobe;
    logic                    end_valid;
    logic [LANE_COUNT_W-1:0] end_lanes;
  } ring_beat_t;

  // ===========================================================================
  // Host write bursts and data beats
  // ===========================================================================

  // Address split at bit 24, the largest ring, so that each stage has a short adder
  localparam int unsigned ADDR_HIGH_W = ADDR_W - SIZE_LOG2_MAX;
  localparam int unsigned ADDR_MID_W = SIZE_LOG2_MAX - 12;

  typedef struct packed {
    logic [RING_W-1:0]      ring;
    logic [7:0]             len;
    logic [ADDR_HIGH_W-1:0] high;
    logic                   carry;
    logic [ADDR_MID_W-1:0]  page;
    logic [5:0]             beat;
  } burst_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strobe;
    logic              last;
  } write_beat_t;

  // ===========================================================================
  // Frame reads and frees toward the packet buffer
  // ===========================================================================

  typedef struct packed {
    logic [CELL_W-1:0]      handle;
    logic [FRAME_LEN_W-1:0] byte_count;
  } frame_read_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } frame_beat_t;

  // Tail checkpoint, the tail that the B response of burst seq allows
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [UNIT_W-1:0] tail;
  } checkpoint_t;

  function automatic logic [UNIT_W-1:0] unit_mask(input logic [4:0] size_log2);
    logic [4:0] clamped;
    clamped = size_log2;
    if (size_log2 < 5'(SIZE_LOG2_MIN)) clamped = 5'(SIZE_LOG2_MIN);
    if (size_log2 > 5'(SIZE_LOG2_MAX)) clamped = 5'(SIZE_LOG2_MAX);
    return UNIT_W'((UNIT_W + 1)'(1) << (clamped - 5'd4)) - UNIT_W'(1);
  endfunction

endpackage
