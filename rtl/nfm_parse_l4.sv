// =============================================================================
// nfm_parse_l4.sv : transport header decode and record assembly
// =============================================================================

module nfm_parse_l4
  import nfm_pkg::*;
  import nfm_parse_pkg::*;
(
    // The walk position is spent once the transport words are captured.
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_t   walk_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output parsed_t parsed_out
);

  localparam logic [3:0] TCP_MIN_OFFSET = 4'(TCP_MIN_WORDS);

  logic      [        3:0] data_offset_l4;
  logic                    tcp_min_fits_l4;
  logic      [LIMIT_W-1:0] room_words_l4;
  logic                    tcp_fits_l4;
  logic                    udp_fits_l4;
  logic                    icmp_fits_l4;
  logic                    icmpv6_fits_l4;
  logic                    l4_valid_l4;
  logic                    truncated_l4;
  logic                    ip_taken_l4;
  logic      [        7:0] ip_proto_l4;
  logic      [        7:0] tos_l4;
  logic      [        7:0] ttl_l4;
  logic      [      127:0] src_addr_l4;
  logic      [      127:0] dst_addr_l4;
  logic                    malformed_l4;
  logic      [       15:0] src_port_l4;
  logic      [       15:0] dst_port_l4;
  logic      [        7:0] tcp_flags_l4;
  phdr_t                   header_l4;
  flow_key_t               key_l4;

  assign room_words_l4   = walk_in.room >> 2;
  assign data_offset_l4  = walk_in.l4_tail[7:4];
  assign tcp_min_fits_l4 = LIMIT_W'(TCP_MIN_WORDS) <= room_words_l4;
  assign tcp_fits_l4     = LIMIT_W'(data_offset_l4) <= room_words_l4;
  assign udp_fits_l4     = LIMIT_W'(UDP_WORDS) <= room_words_l4;
  assign icmp_fits_l4    = LIMIT_W'(ICMP_WORDS) <= room_words_l4;
  assign icmpv6_fits_l4  = LIMIT_W'(ICMPV6_WORDS) <= room_words_l4;

  // Transport header
  always_comb begin
    l4_valid_l4  = 1'b0;
    truncated_l4 = 1'b0;
    malformed_l4 = 1'b0;
    src_port_l4  = '0;
    dst_port_l4  = '0;
    tcp_flags_l4 = '0;
    if (walk_in.next == WALK_L4_DECODE) begin
      unique case (walk_in.ip_proto)
        PROTO_TCP: begin
          if (!tcp_min_fits_l4) begin
            truncated_l4 = 1'b1;
          end else if (data_offset_l4 < TCP_MIN_OFFSET) begin
            malformed_l4 = 1'b1;
          end else if (!tcp_fits_l4) begin
            truncated_l4 = 1'b1;
          end else begin
            l4_valid_l4  = 1'b1;
            src_port_l4  = word_field16(walk_in.l4_head, 0);
            dst_port_l4  = word_field16(walk_in.l4_head, 2);
            tcp_flags_l4 = word_byte(walk_in.l4_tail, 1);
          end
        end
        PROTO_UDP: begin
          truncated_l4 = !udp_fits_l4;
          l4_valid_l4  = udp_fits_l4;
          if (udp_fits_l4) begin
            src_port_l4 = word_field16(walk_in.l4_head, 0);
            dst_port_l4 = word_field16(walk_in.l4_head, 2);
          end
        end
        PROTO_ICMP: begin
          truncated_l4 = !icmp_fits_l4;
          l4_valid_l4  = icmp_fits_l4;
          if (icmp_fits_l4) begin
            dst_port_l4 = word_field16(walk_in.l4_head, 0);
          end
        end
        PROTO_ICMPV6: begin
          truncated_l4 = !icmpv6_fits_l4;
          l4_valid_l4  = icmpv6_fits_l4;
          if (icmpv6_fits_l4) begin
            dst_port_l4 = word_field16(walk_in.l4_head, 0);
          end
        end
        default: ;
      endcase
    end
  end

  // IP fields by version, zero where no IP header was taken
  assign ip_taken_l4 = walk_in.flags.l3_type != L3_NONE;
  assign ip_proto_l4 = ip_taken_l4 ? walk_in.ip_proto : '0;

  always_comb begin
    tos_l4      = '0;
    ttl_l4      = '0;
    src_addr_l4 = '0;
    dst_addr_l4 = '0;
    unique case (walk_in.flags.l3_type)
      L3_IPV4: begin
        tos_l4      = word_byte(walk_in.l3_header[0], 1);
        ttl_l4      = word_byte(walk_in.l3_header[2], 0);
        src_addr_l4 = {80'd0, 16'hFFFF, word_field32(walk_in.l3_header[3])};
        dst_addr_l4 = {80'd0, 16'hFFFF, word_field32(walk_in.l3_header[4])};
      end
      L3_IPV6: begin
        tos_l4 = {walk_in.l3_header[0][3:0], walk_in.l3_header[0][15:12]};
        ttl_l4 = word_byte(walk_in.l3_header[1], 3);
        for (int i = 0; i < 4; i++) begin
          src_addr_l4[127-32*i-:32] = word_field32(walk_in.l3_header[2+i]);
          dst_addr_l4[127-32*i-:32] = word_field32(walk_in.l3_header[6+i]);
        end
      end
      default: ;
    endcase
  end

  // Parsed-header record
  always_comb begin
    header_l4                 = '0;
    header_l4.flags           = walk_in.flags;
    header_l4.flags.l4_valid  = l4_valid_l4;
    header_l4.flags.truncated = walk_in.flags.truncated || truncated_l4;
    header_l4.flags.malformed = walk_in.flags.malformed || malformed_l4;
    header_l4.ethertype       = walk_in.ethertype;
    header_l4.vlan_tci        = walk_in.vlan_tci;
    header_l4.l3_offset       = walk_in.l3_offset;
    header_l4.l4_offset       = walk_in.l4_offset;
    header_l4.ip_proto        = ip_proto_l4;
    header_l4.ttl             = ttl_l4;
    header_l4.tos             = tos_l4;
    header_l4.tcp_flags       = tcp_flags_l4;
    header_l4.src_port        = src_port_l4;
    header_l4.dst_port        = dst_port_l4;
    for (int i = 0; i < 16; i++) begin
      header_l4.src_addr[i] = src_addr_l4[127-8*i-:8];
      header_l4.dst_addr[i] = dst_addr_l4[127-8*i-:8];
    end
  end

  // Flow key
  always_comb begin
    key_l4          = '0;
    key_l4.l3_type  = walk_in.flags.l3_type;
    key_l4.ip_proto = ip_proto_l4;
    key_l4.src_addr = src_addr_l4;
    key_l4.dst_addr = dst_addr_l4;
    key_l4.src_port = src_port_l4;
    key_l4.dst_port = dst_port_l4;
    key_l4.rx_port  = walk_in.meta.rx_port && !walk_in.meta.key_ignore_port;
    key_l4.vlan_id  = walk_in.meta.key_ignore_vlan ? '0 : walk_in.vlan_tci[11:0];
  end

  always_comb begin
    parsed_out               = '0;
    parsed_out.rule_mark     = walk_in.meta.rule_mark;
    parsed_out.mark_sequence = walk_in.meta.mark_sequence;
    parsed_out.marker        = walk_in.meta.marker;
    parsed_out.rx_port       = walk_in.meta.rx_port;
    parsed_out.timestamp     = walk_in.meta.timestamp;
    parsed_out.frame_len     = walk_in.meta.frame_len;
    parsed_out.handle        = walk_in.meta.handle;
    parsed_out.key           = key_l4;
    parsed_out.header        = header_l4;
  end

endmodule
