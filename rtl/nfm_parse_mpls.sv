// =============================================================================
// nfm_parse_mpls.sv : MPLS label stack stage
// =============================================================================

module nfm_parse_mpls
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

  localparam int unsigned BOTTOM_BYTE = 2;
  localparam int unsigned TAG_CHOICES = 4;

  word_t [TAG_CHOICES-1:0][MPLS_MAX-1:0] label_choice_s1;
  word_t [   MPLS_MAX-1:0]               label_s1;
  logic  [   MPLS_MAX-1:0]               label_fits_s1;
  logic  [   MPLS_MAX-1:0]               label_bottom_s1;
  logic                                  stack_ended_s1;
  logic  [    LIMIT_W-1:0]               room_words_s1;
  logic  [     MPLS_MAX:0][ LIMIT_W-1:0] room_choice_s1;
  walk_t                                 walk_s1;
  logic                                  valid_q;
  walk_t                                 walk_q;

  // Labels at the tag end, which moves with the tag count
  always_comb begin
    for (int v = 0; v < TAG_CHOICES; v++) begin
      for (int k = 0; k < MPLS_MAX; k++) begin
        label_choice_s1[v][k] = window_in[ETH_END_WORD+v+k];
      end
    end
  end

  assign label_s1      = label_choice_s1[walk_in.flags.vlan_count];

  assign room_words_s1 = walk_in.room >> 2;

  always_comb begin
    for (int k = 0; k < MPLS_MAX; k++) begin
      label_fits_s1[k]   = LIMIT_W'(k + 1) <= room_words_s1;
      label_bottom_s1[k] = label_s1[k][8*BOTTOM_BYTE];
    end
  end

  // Room after each label count, ahead of the scan
  always_comb begin
    for (int k = 0; k <= MPLS_MAX; k++) begin
      room_choice_s1[k] = walk_in.room - LIMIT_W'(k * WORD_BYTES);
    end
  end

  // Bottom of stack
  always_comb begin
    walk_s1        = walk_in;
    walk_s1.room   = room_choice_s1[0];
    stack_ended_s1 = 1'b0;
    if (walk_in.next == WALK_MPLS) begin
      walk_s1.next = WALK_DONE;
      for (int k = 0; k < MPLS_MAX; k++) begin
        if (!stack_ended_s1) begin
          if (!label_fits_s1[k]) begin
            walk_s1.flags.truncated = 1'b1;
            stack_ended_s1          = 1'b1;
          end else begin
            walk_s1.flags.mpls_count = 3'(k + 1);
            if (label_bottom_s1[k]) begin
              walk_s1.next     = WALK_NIBBLE;
              walk_s1.position = walk_in.position + POSITION_W'(k + 1);
              walk_s1.room     = room_choice_s1[k+1];
              stack_ended_s1   = 1'b1;
            end
          end
        end
      end

      // A fifth label is not walked
      if (!stack_ended_s1) begin
        walk_s1.flags.malformed = 1'b1;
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
      walk_q <= walk_s1;
    end
  end

  assign valid_out = valid_q;
  assign walk_out  = walk_q;

endmodule
