// =============================================================================
// nfm_parse_pkg.sv : header walk types and helpers
// =============================================================================

package nfm_parse_pkg;

  // ===========================================================================
  // Window as words
  // ===========================================================================

  // Every header starts 2 bytes past a 4-byte boundary (14-byte Ethernet header,
  // then lengths in multiples of 4), so the walk addresses the window as words
  // starting at byte 2. Word w holds bytes 4w+2 .. 4w+5, the lowest in bits 7:0.
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_W = WORD_BYTES * 8;
  localparam int unsigned WORD_SKEW = 2;
  localparam int unsigned WINDOW_WORDS = nfm_pkg::WINDOW_BYTES / WORD_BYTES;
  localparam int unsigned POSITION_W = $clog2(WINDOW_WORDS);
  localparam int unsigned OFFSET_W = POSITION_W + 2;
  localparam int unsigned LIMIT_W = OFFSET_W + 1;

  // Wide enough for a position plus the longest extension header (512 words)
  localparam int unsigned END_WORD_W = 10;

  typedef logic [WORD_W-1:0] word_t;
  typedef word_t [WINDOW_WORDS-1:0] window_words_t;

  // Lowest word each stage can still address
  localparam int unsigned L2_FIRST_WORD = 3;
  localparam int unsigned L4_FIRST_WORD = 8;
  localparam int unsigned STEP_FIRST_WORD = 13;
  localparam int unsigned EXT_MIN_WORDS = 2;
  localparam int unsigned EXT_MAX = 4;
  localparam int unsigned STEPS = EXT_MAX + 1;

  // ===========================================================================
  // Header sizes in words
  // ===========================================================================

  localparam int unsigned ETH_END_WORD = 3;
  localparam int unsigned MPLS_MAX = 4;
  localparam int unsigned IPV4_MIN_WORDS = 5;
  localparam int unsigned IPV6_WORDS = 10;
  localparam int unsigned L3_WORDS = IPV6_WORDS;
  localparam int unsigned TCP_MIN_WORDS = 5;
  localparam int unsigned UDP_WORDS = 2;
  localparam int unsigned ICMP_WORDS = 2;
  localparam int unsigned ICMPV6_WORDS = 1;
  localparam int unsigned TCP_FLAGS_WORD = 3;

  // ===========================================================================
  // Protocol numbers
  // ===========================================================================

  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_QINQ = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_MPLS_UC = 16'h8847;
  localparam logic [15:0] ETHERTYPE_MPLS_MC = 16'h8848;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;

  localparam logic [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ROUTING = 8'd43;
  localparam logic [7:0] PROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] PROTO_AH = 8'd51;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [7:0] PROTO_NO_NEXT = 8'd59;
  localparam logic [7:0] PROTO_DST_OPTS = 8'd60;

  localparam logic [3:0] IP_VERSION_4 = 4'd4;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;

  // ===========================================================================
  // Walk state
  // ===========================================================================

  typedef enum logic [2:0] {
    WALK_DONE      = 3'd0,
    WALK_MPLS      = 3'd1,
    WALK_IPV4      = 3'd2,
    WALK_IPV6      = 3'd3,
    WALK_NIBBLE    = 3'd4,
    WALK_EXTENSION = 3'd5,
    WALK_L4_SELECT = 3'd6,
    WALK_L4_DECODE = 3'd7
  } walk_next_e;

  typedef struct packed {
    logic                            rule_mark;
    nfm_pkg::mark_sequence_t         mark_sequence;
    logic                            marker;
    logic                            rx_port;
    logic [nfm_pkg::TIME_W-1:0]      timestamp;
    logic [nfm_pkg::FRAME_LEN_W-1:0] frame_len;
    logic [nfm_pkg::CELL_W-1:0]      handle;
    logic                            key_ignore_port;
    logic                            key_ignore_vlan;
  } walk_meta_t;

  // The room is the byte count from the next header start to the parse limit,
  // min(frame_len, 256). Every header is checked against it, never beyond it.
  typedef struct packed {
    walk_meta_t            meta;
    walk_next_e            next;
    logic [POSITION_W-1:0] position;
    logic [LIMIT_W-1:0]    room;
    nfm_pkg::phdr_flags_t  flags;
    logic [15:0]           ethertype;
    logic [15:0]           vlan_tci;
    logic [OFFSET_W-1:0]   l3_offset;
    logic [OFFSET_W-1:0]   l4_offset;
    logic [7:0]            ip_proto;
    word_t [L3_WORDS-1:0]  l3_header;
    word_t                 l4_head;
    word_t                 l4_tail;
  } walk_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic window_words_t words_from_window(input logic [nfm_pkg::WINDOW_W-1:0] window);
    window_words_t words;
    words = '0;
    for (int w = 0; w < WINDOW_WORDS - 1; w++) begin
      words[w] = window[8*(WORD_BYTES*w+WORD_SKEW)+:WORD_W];
    end
    words[WINDOW_WORDS-1][WORD_W/2-1:0] = window[nfm_pkg::WINDOW_W-1-:WORD_W/2];
    return words;
  endfunction

  function automatic logic [7:0] word_byte(input word_t word, input int unsigned index);
    return word[8*index+:8];
  endfunction

  // Big-endian 16-bit field at bytes index and index+1 of a word
  function automatic logic [15:0] word_field16(input word_t word, input int unsigned index);
    return {word[8*index+:8], word[8*(index+1)+:8]};
  endfunction

  function automatic logic [31:0] word_field32(input word_t word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  function automatic logic [OFFSET_W-1:0] start_byte(input logic [POSITION_W-1:0] position);
    return {position, 2'(WORD_SKEW)};
  endfunction

  function automatic logic is_vlan_tpid(input logic [15:0] ethertype);
    return (ethertype == ETHERTYPE_VLAN) || (ethertype == ETHERTYPE_QINQ);
  endfunction

  function automatic logic is_extension(input logic [7:0] proto);
    return (proto == PROTO_HOP_BY_HOP) || (proto == PROTO_ROUTING) ||
        (proto == PROTO_FRAGMENT) || (proto == PROTO_DST_OPTS) || (proto == PROTO_AH);
  endfunction

endpackage
