// =============================================================================
// nfm_pkg.sv : shared types, formats and register map
// =============================================================================

package nfm_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NFM_PORTS = 2;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned FRAME_LEN_W = 14;
  localparam int unsigned MIN_FRAME_BYTES = 60;

  localparam int unsigned WINDOW_BYTES = 256;
  localparam int unsigned WINDOW_BEATS = WINDOW_BYTES / BEAT_BYTES;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;

  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned CELL_BEATS = CELL_BYTES / BEAT_BYTES;
  localparam int unsigned CELLS = 2048;
  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned CELLS_PER_BANK = CELLS / BANKS;
  localparam int unsigned BANK_WORDS = CELLS_PER_BANK * CELL_BEATS;

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned RINGS = CHANNELS + 1;
  localparam int unsigned RING_W = $clog2(RINGS);
  localparam int unsigned COMPLETION_RING = CHANNELS;

  localparam int unsigned RECORDS = 1 << 20;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned RECORD_BYTES = 64;
  localparam int unsigned CACHE_SETS = 1024;
  localparam int unsigned CACHE_SET_W = $clog2(CACHE_SETS);
  localparam int unsigned CACHE_WAYS = 8;
  localparam int unsigned CACHE_WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned CACHE_LINES = CACHE_SETS * CACHE_WAYS;
  localparam int unsigned CACHE_TAG_W = RECORD_W - CACHE_SET_W;
  localparam int unsigned TRACKERS = 64;
  localparam int unsigned TRACKER_W = $clog2(TRACKERS);
  localparam int unsigned RECORD_FIFO_DEPTH = 16;

  localparam int unsigned EXACT_WAYS = 4;
  localparam int unsigned EXACT_WAY_W = $clog2(EXACT_WAYS);
  localparam int unsigned EXACT_WAY_ENTRIES = 10240;
  localparam int unsigned EXACT_INDEX_W = 14;
  localparam int unsigned EXACT_HASH_W = 14;
  localparam int unsigned STASH_ENTRIES = 8;
  localparam int unsigned STASH_W = $clog2(STASH_ENTRIES);
  localparam int unsigned WILD_RULES = 64;
  localparam int unsigned WILD_W = $clog2(WILD_RULES);
  localparam int unsigned CUCKOO_DEPTH_MAX = 8;
  localparam int unsigned CMD_OVERLAP = 4;
  localparam int unsigned CMD_SLOT_W = $clog2(CMD_OVERLAP);
  localparam int unsigned TABLE_OP_AGE_LIMIT = 32;
  localparam int unsigned RECORD_OP_AGE_LIMIT = 32;
  localparam int MARK_SEQUENCE_WIDTH = 8;
  typedef logic [MARK_SEQUENCE_WIDTH-1:0] mark_sequence_t;

  localparam int unsigned CMD_BYTES = 64;
  localparam int unsigned ENTRY_UNIT_BYTES = 16;
  localparam int unsigned ENTRY_HDR_BYTES = 16;
  localparam int unsigned PHDR_BYTES = 48;
  localparam int unsigned MAX_BURST_BEATS = 16;

  localparam int unsigned ADDR_W = 64;
  localparam int unsigned HOST_ID_W = 5;
  localparam int unsigned DRAM_ID_W = 7;
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;

  localparam logic [HOST_ID_W-1:0] HOST_ID_CMD_READ = HOST_ID_W'(RINGS);

  // ===========================================================================
  // Flow key
  // ===========================================================================

  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } l3_type_e;

  typedef struct packed {
    l3_type_e     l3_type;
    logic [7:0]   ip_proto;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic         rx_port;
    logic [11:0]  vlan_id;
  } flow_key_t;

  localparam int unsigned KEY_W = $bits(flow_key_t);

  // ===========================================================================
  // Action
  // ===========================================================================

  typedef enum logic [2:0] {
    ACT_WHOLE  = 3'd0,
    ACT_TRIM   = 3'd1,
    ACT_HEADER = 3'd2,
    ACT_RECORD = 3'd3,
    ACT_DROP   = 3'd4
  } action_kind_e;

  typedef enum logic [1:0] {
    INSTR_NETFLOW      = 2'd0,
    INSTR_NETFLOW_EXT  = 2'd1,
    INSTR_TCP_FLAGS    = 2'd2,
    INSTR_INTERARRIVAL = 2'd3
  } instr_e;

  typedef struct packed {
    action_kind_e         kind;
    logic [CHANNEL_W-1:0] channel;
    logic [13:0]          trim_len;
    instr_e               instr;
    logic [RECORD_W-1:0]  record_index;
  } action_t;

  localparam int unsigned ACTION_W = $bits(action_t);

  typedef enum logic [1:0] {
    MATCH_DEFAULT = 2'd0,
    MATCH_EXACT   = 2'd1,
    MATCH_WILD    = 2'd2
  } match_source_e;

  // Action word as seen by software (commands and default action registers)
  function automatic action_t action_from_word(input logic [63:0] word);
    action_t action;
    action.kind         = action_kind_e'(word[2:0]);
    action.channel      = word[7:4];
    action.trim_len     = word[21:8];
    action.instr        = instr_e'(word[25:24]);
    action.record_index = word[51:32];
    return action;
  endfunction

  function automatic logic action_word_valid(input logic [63:0] word);
    return word[2:0] <= 3'(ACT_DROP);
  endfunction

  // ===========================================================================
  // Rule table entries
  // ===========================================================================

  typedef struct packed {
    logic      valid;
    flow_key_t key;
    action_t   action;
  } exact_entry_t;

  localparam int unsigned EXACT_ENTRY_W = $bits(exact_entry_t);

  typedef struct packed {
    logic      valid;
    flow_key_t value;
    flow_key_t mask;
    action_t   action;
  } wild_rule_t;

  // ===========================================================================
  // Parsed-header record (48 bytes, byte 0 in bits 7:0)
  // ===========================================================================

  typedef struct packed {
    logic       malformed;
    logic       truncated;
    logic       l4_valid;
    logic       later_fragment;
    logic       fragment;
    logic [2:0] ext_count;
    logic       ipv4_options;
    l3_type_e   l3_type;
    logic [2:0] mpls_count;
    logic [1:0] vlan_count;
  } phdr_flags_t;

  typedef struct packed {
    logic [15:0][7:0] dst_addr;
    logic [15:0][7:0] src_addr;
    logic [15:0]      dst_port;
    logic [15:0]      src_port;
    logic [7:0]       tcp_flags;
    logic [7:0]       tos;
    logic [7:0]       ttl;
    logic [7:0]       ip_proto;
    logic [7:0]       l4_offset;
    logic [7:0]       l3_offset;
    logic [15:0]      vlan_tci;
    logic [15:0]      ethertype;
    phdr_flags_t      flags;
  } phdr_t;

  localparam int unsigned PHDR_W = $bits(phdr_t);

  // ===========================================================================
  // Streams: ingress, parse, lookup
  // ===========================================================================

  // A rule mark is a marker with rule_mark set, and a settings commit is one
  // without. Neither carries frame fields.
  typedef struct packed {
    logic                   rule_mark;
    mark_sequence_t         mark_sequence;
    logic                   marker;
    logic                   rx_port;
    logic [TIME_W-1:0]      timestamp;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [CELL_W-1:0]      handle;
    logic [WINDOW_W-1:0]    window;
  } desc_t;

  typedef struct packed {
    logic                   rule_mark;
    mark_sequence_t         mark_sequence;
    logic                   marker;
    logic                   rx_port;
    logic [TIME_W-1:0]      timestamp;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [CELL_W-1:0]      handle;
    flow_key_t              key;
    phdr_t                  header;
  } parsed_t;

  // Cell write from nfm_rx into nfm_pbuf
  typedef struct packed {
    logic [CELL_W-1:0] cell_index;
    logic [1:0]        beat;
    logic [DATA_W-1:0] data;
  } cell_write_t;

  // ===========================================================================
  // Table operations between nfm_cmd and nfm_exact
  // ===========================================================================

  typedef enum logic [2:0] {
    TOP_READ        = 3'd0,
    TOP_WRITE_SLOT  = 3'd1,
    TOP_WRITE_STASH = 3'd2,
    TOP_WRITE_WILD  = 3'd3,
    TOP_FENCE       = 3'd4
  } table_op_kind_e;

  typedef struct packed {
    table_op_kind_e           kind;
    logic [CMD_SLOT_W-1:0]    cmd_slot;
    logic [EXACT_WAY_W-1:0]   walk;
    logic [EXACT_WAY_W-1:0]   way;
    logic [EXACT_INDEX_W-1:0] index;
    logic [STASH_W-1:0]       stash_index;
    logic [WILD_W-1:0]        wild_index;
    exact_entry_t             entry;
    wild_rule_t               rule;
  } table_op_t;

  typedef struct packed {
    logic                                     fence;
    logic [CMD_SLOT_W-1:0]                    cmd_slot;
    logic [EXACT_WAY_W-1:0]                   walk;
    logic [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] index;
    exact_entry_t [EXACT_WAYS-1:0]            way_entry;
    logic                                     stash_hit;
    logic [STASH_W-1:0]                       stash_hit_index;
    logic [STASH_ENTRIES-1:0]                 stash_free;
  } table_result_t;

  // ===========================================================================
  // Record operations
  // ===========================================================================

  typedef enum logic [2:0] {
    ROP_UPDATE       = 3'd0,
    ROP_EXPORT       = 3'd1,
    ROP_EXPORT_RESET = 3'd2,
    ROP_INVALIDATE   = 3'd3,
    ROP_TIMEOUT      = 3'd4,
    ROP_FENCE        = 3'd5
  } record_op_kind_e;

  typedef struct packed {
    record_op_kind_e        kind;
    logic [RECORD_W-1:0]    record_index;
    instr_e                 instr;
    logic [CHANNEL_W-1:0]   channel;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [TIME_W-1:0]      timestamp;
    logic [7:0]             tcp_flags;
    logic [CMD_SLOT_W-1:0]  cmd_slot;
  } record_op_t;

  // Record image (64 bytes, byte 0 in bits 7:0)
  typedef struct packed {
    logic [39:0][7:0] body;
    logic [63:0]      last_time;
    logic [63:0]      first_time;
    logic [31:0]      reserved;
    logic [15:0]      sample_count;
    logic [7:0]       channel;
    logic [7:0]       code;
  } record_t;

  localparam logic [7:0] RECORD_CODE_EMPTY = 8'd0;

  function automatic logic [7:0] record_code(input instr_e instr);
    return 8'(instr) + 8'd1;
  endfunction

  typedef enum logic [7:0] {
    EXPORT_COMMAND       = 8'd0,
    EXPORT_COMMAND_RESET = 8'd1,
    EXPORT_INACTIVE      = 8'd2,
    EXPORT_ACTIVE        = 8'd3
  } export_reason_e;

  // ===========================================================================
  // Delivery, export and completion entries
  // ===========================================================================

  typedef struct packed {
    action_kind_e           kind;
    logic [CHANNEL_W-1:0]   channel;
    logic [13:0]            trim_len;
    logic [CELL_W-1:0]      handle;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic                   rx_port;
    logic [TIME_W-1:0]      timestamp;
    match_source_e          match_source;
    phdr_t                  header;
  } delivery_t;

  typedef struct packed {
    logic [RECORD_W-1:0]  record_index;
    logic [CHANNEL_W-1:0] channel;
    export_reason_e       reason;
    logic [TIME_W-1:0]    timestamp;
    logic [DATA_W-1:0]    image;
  } export_entry_t;

  typedef enum logic [7:0] {
    STATUS_DONE        = 8'd0,
    STATUS_EXISTS      = 8'd1,
    STATUS_NOT_FOUND   = 8'd2,
    STATUS_INSERT_FAIL = 8'd3,
    STATUS_RING_FULL   = 8'd4,
    STATUS_BAD_ARG     = 8'd5,
    STATUS_BAD_OPCODE  = 8'd6,
    STATUS_UNSUPPORTED = 8'd7
  } cmd_status_e;

  typedef struct packed {
    logic [31:0] tag;
    cmd_status_e status;
    logic [63:0] info;
  } completion_t;

  typedef enum logic [7:0] {
    ENTRY_WHOLE      = 8'd1,
    ENTRY_TRIMMED    = 8'd2,
    ENTRY_HEADER     = 8'd3,
    ENTRY_EXPORT     = 8'd4,
    ENTRY_COMPLETION = 8'd5
  } entry_type_e;

  // Entry header (16 bytes, byte 0 in bits 7:0)
  typedef struct packed {
    logic [63:0] timestamp;
    logic [31:0] info;
    logic [15:0] length;
    logic [7:0]  flags;
    entry_type_e entry_type;
  } entry_hdr_t;

  // ===========================================================================
  // Commands (64 bytes, byte 0 in bits 7:0)
  // ===========================================================================

  typedef enum logic [7:0] {
    OP_EXACT_ADD           = 8'h01,
    OP_EXACT_DELETE        = 8'h02,
    OP_EXACT_MODIFY        = 8'h03,
    OP_WILD_ADD            = 8'h04,
    OP_WILD_DELETE         = 8'h05,
    OP_WILD_MODIFY         = 8'h06,
    OP_RECORD_EXPORT       = 8'h10,
    OP_RECORD_EXPORT_RESET = 8'h11,
    OP_RECORD_INVALIDATE   = 8'h12,
    OP_CACHE_FLUSH         = 8'h20,
    OP_FENCE               = 8'h30
  } opcode_e;

  // Flow key as 40 bytes in a command
  typedef struct packed {
    logic [2:0]       reserved_bits;
    logic             rx_port;
    logic [11:0]      vlan_id;
    logic [7:0]       l3_type;
    logic [7:0]       ip_proto;
    logic [15:0]      dst_port;
    logic [15:0]      src_port;
    logic [15:0][7:0] dst_addr;
    logic [15:0][7:0] src_addr;
  } cmd_key_t;

  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [7:0]  wild_index;
    logic [7:0]  field_enable;
    logic [7:0]  dst_prefix;
    logic [7:0]  src_prefix;
    cmd_key_t    key;
    logic [63:0] action;
    logic [31:0] tag;
    logic [15:0] reserved;
    logic [7:0]  flags;
    opcode_e     opcode;
  } cmd_rule_t;

  typedef struct packed {
    logic [383:0] reserved;
    logic [31:0]  count;
    logic [31:0]  first_index;
    logic [31:0]  tag;
    logic [15:0]  reserved_hdr;
    logic [7:0]   flags;
    opcode_e      opcode;
  } cmd_record_t;

  // Wildcard field enables (command byte 58)
  localparam int unsigned WILD_EN_L3_TYPE = 0;
  localparam int unsigned WILD_EN_PROTO = 1;
  localparam int unsigned WILD_EN_SRC_PORT = 2;
  localparam int unsigned WILD_EN_DST_PORT = 3;
  localparam int unsigned WILD_EN_RX_PORT = 4;
  localparam int unsigned WILD_EN_VLAN = 5;

  // ===========================================================================
  // Settings
  // ===========================================================================

  typedef struct packed {
    logic [FRAME_LEN_W-1:0] max_frame;
    logic                   key_ignore_port;
    logic                   key_ignore_vlan;
    logic [63:0]            default_action;
    logic [3:0]             cuckoo_depth;
    logic [ADDR_W-1:0]      dram_base;
    logic [RECORD_W-1:0]    scan_first;
    logic [RECORD_W:0]      scan_count;
    logic [15:0]            scan_interval;
    logic                   scan_enable;
    logic [TIME_W-1:0]      inactive_timeout;
    logic [TIME_W-1:0]      active_timeout;
  } settings_t;

  localparam logic [FRAME_LEN_W-1:0] MAX_FRAME_RESET = FRAME_LEN_W'(1518);
  localparam logic [3:0] CUCKOO_DEPTH_RESET = 4'd8;
  localparam logic [15:0] SCAN_INTERVAL_RESET = 16'd64;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [4:0]        size_log2;
    logic [31:0]       head;
    logic              enable;
    logic              restart;
  } ring_config_t;

  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [4:0]        size_log2;
    logic [31:0]       tail;
    logic              enable;
  } cmd_ring_config_t;

  // ===========================================================================
  // Counters
  // ===========================================================================

  typedef enum int unsigned {
    CNT_RX_FRAMES        = 0,
    CNT_ERR_MAC          = 2,
    CNT_ERR_RUNT         = 4,
    CNT_ERR_OVERSIZE     = 6,
    CNT_ERR_KEEP         = 8,
    CNT_ERR_RESET_CUT    = 10,
    CNT_OVERLOAD_NO_CELL = 12,
    CNT_OVERLOAD_FIFO    = 14,
    CNT_DELIVERED        = 16,
    CNT_RING_FULL        = 32,
    CNT_AGGREGATED       = 48,
    CNT_RULE_DROP        = 49,
    CNT_EXACT_HIT        = 50,
    CNT_WILD_HIT         = 51,
    CNT_DEFAULT_HIT      = 52,
    CNT_EXPORTS          = 53,
    CNT_EXPORT_RETRY     = 54,
    CNT_INSERT_FAIL      = 55,
    CNT_COMMANDS         = 56,
    CNT_DRAM_ERROR       = 57,
    CNT_HOST_ERROR       = 58,
    CNT_COMMITS          = 59,
    CNT_CACHE_HIT        = 60,
    CNT_CACHE_MISS       = 61,
    CNT_WRITEBACKS       = 62
  } counter_e;

  localparam int unsigned COUNTERS = 64;
  localparam int unsigned COUNTER_W = 64;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [CSR_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [CSR_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [CSR_ADDR_W-1:0] REG_COMMIT = 16'h000C;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [CSR_ADDR_W-1:0] REG_ERR_STATUS = 16'h0018;
  localparam logic [CSR_ADDR_W-1:0] REG_ERR_ENABLE = 16'h001C;

  localparam logic [CSR_ADDR_W-1:0] REG_MAX_FRAME = 16'h0100;
  localparam logic [CSR_ADDR_W-1:0] REG_KEY_CTRL = 16'h0104;
  localparam logic [CSR_ADDR_W-1:0] REG_DEFAULT_ACTION_LO = 16'h0108;
  localparam logic [CSR_ADDR_W-1:0] REG_DEFAULT_ACTION_HI = 16'h010C;
  localparam logic [CSR_ADDR_W-1:0] REG_CUCKOO_DEPTH = 16'h0110;
  localparam logic [CSR_ADDR_W-1:0] REG_DRAM_BASE_LO = 16'h0114;
  localparam logic [CSR_ADDR_W-1:0] REG_DRAM_BASE_HI = 16'h0118;
  localparam logic [CSR_ADDR_W-1:0] REG_SCAN_FIRST = 16'h0120;
  localparam logic [CSR_ADDR_W-1:0] REG_SCAN_COUNT = 16'h0124;
  localparam logic [CSR_ADDR_W-1:0] REG_SCAN_INTERVAL = 16'h0128;
  localparam logic [CSR_ADDR_W-1:0] REG_SCAN_CTRL = 16'h012C;
  localparam logic [CSR_ADDR_W-1:0] REG_INACTIVE_TIMEOUT_LO = 16'h0130;
  localparam logic [CSR_ADDR_W-1:0] REG_INACTIVE_TIMEOUT_HI = 16'h0134;
  localparam logic [CSR_ADDR_W-1:0] REG_ACTIVE_TIMEOUT_LO = 16'h0138;
  localparam logic [CSR_ADDR_W-1:0] REG_ACTIVE_TIMEOUT_HI = 16'h013C;
  localparam logic [CSR_ADDR_W-1:0] REG_ACTIVE_OFFSET = 16'h0100;

  localparam logic [CSR_ADDR_W-1:0] REG_CMD_BASE_LO = 16'h0400;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_BASE_HI = 16'h0404;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_SIZE = 16'h0408;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_HEAD = 16'h040C;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_TAIL = 16'h0410;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_CTRL = 16'h0414;

  localparam logic [CSR_ADDR_W-1:0] REG_RING_BASE = 16'h0800;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_STRIDE = 16'h0020;
  localparam logic [CSR_ADDR_W-1:0] RING_BASE_LO = 16'h0000;
  localparam logic [CSR_ADDR_W-1:0] RING_BASE_HI = 16'h0004;
  localparam logic [CSR_ADDR_W-1:0] RING_SIZE = 16'h0008;
  localparam logic [CSR_ADDR_W-1:0] RING_HEAD = 16'h000C;
  localparam logic [CSR_ADDR_W-1:0] RING_TAIL = 16'h0010;
  localparam logic [CSR_ADDR_W-1:0] RING_CTRL = 16'h0014;

  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_BASE = 16'h1000;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_STRIDE = 16'h0008;

  localparam logic [31:0] NFM_ID = 32'h4E464D55;
  localparam logic [31:0] NFM_VERSION = 32'h0001_0000;

endpackage
