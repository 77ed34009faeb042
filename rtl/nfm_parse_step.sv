// =============================================================================
// nfm_parse_step.sv : IPv6 extension header or transport select step
// =============================================================================

module nfm_parse_step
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

  localparam int unsigned TAIL_POSITION_W = POSITION_W + 1;

  word_t                       head_s;
  word_t                       tail_s;
  logic  [TAIL_POSITION_W-1:0] tail_position_s;
  logic  [                7:0] length_field_s;
  logic  [     END_WORD_W-1:0] length_words_s;
  logic  [     POSITION_W-1:0] next_position_s;
  logic  [     END_WORD_W-1:0] room_words_s;
  logic                        fits_s;
  logic  [               12:0] fragment_offset_s;
  walk_t                       walk_s;
  logic                        valid_q;
  walk_t                       walk_q;

  // Words at the header start
  assign tail_position_s = TAIL_POSITION_W'(walk_in.position) + TAIL_POSITION_W'(TCP_FLAGS_WORD);
  assign head_s = window_in[walk_in.position];
  assign tail_s = tail_position_s[POSITION_W] ? '0 : window_in[tail_position_s[POSITION_W-1:0]];

  // Extension header length
  assign length_field_s = word_byte(head_s, 1);
  always_comb begin
    unique case (walk_in.ip_proto)
      PROTO_FRAGMENT: length_words_s = END_WORD_W'(EXT_MIN_WORDS);
      PROTO_AH:       length_words_s = END_WORD_W'(length_field_s) + END_WORD_W'(2);
      default:        length_words_s = (END_WORD_W'(length_field_s) + END_WORD_W'(1)) << 1;
    endcase
  end

  assign room_words_s      = END_WORD_W'(walk_in.room >> 2);
  assign next_position_s   = walk_in.position + POSITION_W'(length_words_s);
  assign fits_s            = length_words_s <= room_words_s;
  assign fragment_offset_s = 13'(word_field16(head_s, 2) >> 3);

  // Walk one header
  always_comb begin
    walk_s = walk_in;
    unique case (walk_in.next)
      WALK_L4_SELECT: begin
        walk_s.next    = WALK_L4_DECODE;
        walk_s.l4_head = head_s;
        walk_s.l4_tail = tail_s;
      end
      WALK_EXTENSION: begin
        if (!is_extension(walk_in.ip_proto)) begin
          walk_s.next = WALK_DONE;
          if (walk_in.ip_proto != PROTO_NO_NEXT) begin
            walk_s.next    = WALK_L4_DECODE;
            walk_s.l4_head = head_s;
            walk_s.l4_tail = tail_s;
            if (walk_in.room != '0) begin
              walk_s.l4_offset = start_byte(walk_in.position);
            end
          end
        end else if (walk_in.flags.ext_count == 3'(EXT_MAX)) begin
          walk_s.next            = WALK_DONE;
          walk_s.flags.malformed = 1'b1;
        end else if (!fits_s) begin
          walk_s.next            = WALK_DONE;
          walk_s.flags.truncated = 1'b1;
        end else begin
          walk_s.flags.ext_count = walk_in.flags.ext_count + 3'd1;
          walk_s.ip_proto        = word_byte(head_s, 0);
          walk_s.position        = next_position_s;
          walk_s.room            = walk_in.room - LIMIT_W'({length_words_s, 2'b00});
          if (walk_in.ip_proto == PROTO_FRAGMENT) begin
            walk_s.flags.fragment = 1'b1;
            if (fragment_offset_s != '0) begin
              walk_s.flags.later_fragment = 1'b1;
              walk_s.next                 = WALK_DONE;
            end
          end
        end
      end
      default: ;
    endcase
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
      walk_q <= walk_s;
    end
  end

  assign valid_out = valid_q;
  assign walk_out  = walk_q;

endmodule
