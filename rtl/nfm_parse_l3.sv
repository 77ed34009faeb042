// =============================================================================
// nfm_parse_l3.sv : IPv4 and IPv6 header stage
// =============================================================================

module nfm_parse_l3
  import nfm_pkg::*;
  import nfm_parse_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          advance,
    input  logic          valid_in,
    input  walk_t         walk_in,
    input  window_words_t window_in,
    output logic          valid_out,
    output walk_t         walk_out
);

  localparam logic [3:0] IPV4_MIN_IHL = 4'(IPV4_MIN_WORDS);
  localparam int unsigned L3_CHOICES = 8;
  localparam int unsigned L3_CHOICE_W = $clog2(L3_CHOICES);

  word_t [ L3_CHOICES-1:0][L3_WORDS-1:0] header_choice_s2;
  logic  [L3_CHOICE_W-1:0]               header_index_s2;
  word_t [   L3_WORDS-1:0]               header_s2;
  logic  [            3:0]               version_s2;
  logic  [            3:0]               ihl_s2;
  logic                                  ipv4_s2;
  logic                                  ipv6_s2;
  logic                                  start_fits_s2;
  logic                                  ipv4_min_fits_s2;
  logic                                  ipv4_fits_s2;
  logic                                  ipv6_fits_s2;
  logic  [    LIMIT_W-1:0]               room_words_s2;
  logic  [    LIMIT_W-1:0]               ipv4_room_s2;
  logic  [           12:0]               fragment_offset_s2;
  logic                                  more_fragments_s2;
  logic  [ POSITION_W-1:0]               ipv4_end_s2;
  logic  [ POSITION_W-1:0]               ipv6_end_s2;
  walk_t                                 walk_s2;
  logic                                  valid_q;
  walk_t                                 walk_q;

  // Header words, from one of the starts that tags and labels allow
  always_comb begin
    for (int j = 0; j < L3_CHOICES; j++) begin
      for (int i = 0; i < L3_WORDS; i++) begin
        header_choice_s2[j][i] = window_in[ETH_END_WORD+j+i];
      end
    end
  end

  assign header_index_s2    = L3_CHOICE_W'(walk_in.position - POSITION_W'(ETH_END_WORD));
  assign header_s2          = header_choice_s2[header_index_s2];

  assign version_s2         = header_s2[0][7:4];
  assign ihl_s2             = header_s2[0][3:0];
  assign more_fragments_s2  = word_byte(header_s2[1], 2) [5];
  assign fragment_offset_s2 = 13'(word_field16(header_s2[1], 2));
  assign ipv4_end_s2        = walk_in.position + POSITION_W'(ihl_s2);
  assign ipv6_end_s2        = walk_in.position + POSITION_W'(IPV6_WORDS);

  // Fit checks against the room left at the header start
  assign room_words_s2      = walk_in.room >> 2;
  assign ipv4_room_s2       = walk_in.room - LIMIT_W'({ihl_s2, 2'b00});
  assign start_fits_s2      = walk_in.room != '0;
  assign ipv4_min_fits_s2   = room_words_s2 >= LIMIT_W'(IPV4_MIN_WORDS);
  assign ipv4_fits_s2       = LIMIT_W'(ihl_s2) <= room_words_s2;
  assign ipv6_fits_s2       = room_words_s2 >= LIMIT_W'(IPV6_WORDS);

  // IP version after a label stack comes from the first nibble
  always_comb begin
    ipv4_s2 = 1'b0;
    ipv6_s2 = 1'b0;
    unique case (walk_in.next)
      WALK_IPV4: ipv4_s2 = 1'b1;
      WALK_IPV6: ipv6_s2 = 1'b1;
      WALK_NIBBLE: begin
        ipv4_s2 = start_fits_s2 && (version_s2 == IP_VERSION_4);
        ipv6_s2 = start_fits_s2 && (version_s2 == IP_VERSION_6);
      end
      default:   ;
    endcase
  end

  // IP header. The header words are kept raw and the record stage picks the
  // fields by IP version, so no fit decision steers the wide address fields.
  always_comb begin
    walk_s2           = walk_in;
    walk_s2.l3_header = header_s2;
    if (walk_in.next == WALK_NIBBLE) begin
      walk_s2.next            = WALK_DONE;
      walk_s2.flags.truncated = !start_fits_s2;
      if (ipv4_s2) begin
        walk_s2.ethertype = ETHERTYPE_IPV4;
      end
      if (ipv6_s2) begin
        walk_s2.ethertype = ETHERTYPE_IPV6;
      end
    end

    if (ipv4_s2) begin
      walk_s2.next      = WALK_DONE;
      walk_s2.l3_offset = start_byte(walk_in.position);
      walk_s2.ip_proto  = word_byte(header_s2[2], 1);
      if (!ipv4_min_fits_s2) begin
        walk_s2.flags.truncated = 1'b1;
      end else if ((version_s2 != IP_VERSION_4) || (ihl_s2 < IPV4_MIN_IHL)) begin
        walk_s2.flags.malformed = 1'b1;
      end else if (!ipv4_fits_s2) begin
        walk_s2.flags.truncated = 1'b1;
      end else begin
        walk_s2.flags.l3_type        = L3_IPV4;
        walk_s2.flags.ipv4_options   = ihl_s2 != IPV4_MIN_IHL;
        walk_s2.flags.fragment       = more_fragments_s2 || (fragment_offset_s2 != '0);
        walk_s2.flags.later_fragment = fragment_offset_s2 != '0;
        walk_s2.position             = ipv4_end_s2;
        walk_s2.room                 = ipv4_room_s2;
        if (fragment_offset_s2 == '0) begin
          walk_s2.next = WALK_L4_SELECT;
          if (ipv4_room_s2 != '0) begin
            walk_s2.l4_offset = start_byte(ipv4_end_s2);
          end
        end
      end
    end

    if (ipv6_s2) begin
      walk_s2.next      = WALK_DONE;
      walk_s2.l3_offset = start_byte(walk_in.position);
      walk_s2.ip_proto  = word_byte(header_s2[1], 2);
      if (!ipv6_fits_s2) begin
        walk_s2.flags.truncated = 1'b1;
      end else if (version_s2 != IP_VERSION_6) begin
        walk_s2.flags.malformed = 1'b1;
      end else begin
        walk_s2.next          = WALK_EXTENSION;
        walk_s2.position      = ipv6_end_s2;
        walk_s2.room          = walk_in.room - LIMIT_W'(IPV6_WORDS * WORD_BYTES);
        walk_s2.flags.l3_type = L3_IPV6;
      end
    end
  end

  // Stage register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_in) begin
      walk_q <= walk_s2;
    end
  end

  assign valid_out = valid_q;
  assign walk_out  = walk_q;

endmodule
