// =============================================================================
// nfm_parse_l2.sv : Ethernet and VLAN tag stage
// =============================================================================

module nfm_parse_l2
  import nfm_pkg::*;
  import nfm_parse_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  advance,
    input  logic  valid_in,
    input  desc_t desc_in,
    input  logic  key_ignore_port,
    input  logic  key_ignore_vlan,
    output logic  valid_out,
    output walk_t walk_out
);

  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned ETHERTYPE_BYTE = 12;
  localparam int unsigned VLAN_CHOICES = 4;

  function automatic logic [15:0] frame_field16(input logic [WINDOW_W-1:0] window,
                                                input int unsigned index);
    return {window[8*index+:8], window[8*(index+1)+:8]};
  endfunction

  logic  [     LIMIT_W-1:0]              limit_s0;
  logic  [VLAN_CHOICES-1:0][LIMIT_W-1:0] room_choice_s0;
  logic                                  eth_fits_s0;
  logic                                  tag_1_fits_s0;
  logic                                  tag_2_fits_s0;
  logic  [            15:0]              ethertype_0_s0;
  logic  [            15:0]              ethertype_1_s0;
  logic  [            15:0]              ethertype_2_s0;
  logic  [            15:0]              tci_1_s0;
  walk_t                                 walk_s0;
  logic                                  valid_q;
  walk_t                                 walk_q;

  // Parse limit
  always_comb begin
    if (desc_in.frame_len >= FRAME_LEN_W'(WINDOW_BYTES)) begin
      limit_s0 = LIMIT_W'(WINDOW_BYTES);
    end else begin
      limit_s0 = desc_in.frame_len[LIMIT_W-1:0];
    end
  end

  always_comb begin
    for (int v = 0; v < VLAN_CHOICES; v++) begin
      room_choice_s0[v] = limit_s0 - LIMIT_W'(ETH_BYTES + v * TAG_BYTES);
    end
  end

  assign eth_fits_s0    = desc_in.frame_len >= FRAME_LEN_W'(ETH_BYTES);
  assign tag_1_fits_s0  = desc_in.frame_len >= FRAME_LEN_W'(ETH_BYTES + TAG_BYTES);
  assign tag_2_fits_s0  = desc_in.frame_len >= FRAME_LEN_W'(ETH_BYTES + 2 * TAG_BYTES);
  assign ethertype_0_s0 = frame_field16(desc_in.window, ETHERTYPE_BYTE);
  assign tci_1_s0       = frame_field16(desc_in.window, ETH_BYTES);
  assign ethertype_1_s0 = frame_field16(desc_in.window, ETHERTYPE_BYTE + TAG_BYTES);
  assign ethertype_2_s0 = frame_field16(desc_in.window, ETHERTYPE_BYTE + 2 * TAG_BYTES);

  // Ethernet and tags
  always_comb begin
    walk_s0                      = '0;
    walk_s0.meta.rule_mark       = desc_in.rule_mark;
    walk_s0.meta.mark_sequence   = desc_in.mark_sequence;
    walk_s0.meta.marker          = desc_in.marker;
    walk_s0.meta.rx_port         = desc_in.rx_port;
    walk_s0.meta.timestamp       = desc_in.timestamp;
    walk_s0.meta.frame_len       = desc_in.frame_len;
    walk_s0.meta.handle          = desc_in.handle;
    walk_s0.meta.key_ignore_port = key_ignore_port;
    walk_s0.meta.key_ignore_vlan = key_ignore_vlan;
    walk_s0.next                 = WALK_DONE;

    if (!eth_fits_s0) begin
      walk_s0.flags.truncated = 1'b1;
    end else begin
      walk_s0.ethertype = ethertype_0_s0;
      if (is_vlan_tpid(ethertype_0_s0)) begin
        if (!tag_1_fits_s0) begin
          walk_s0.flags.truncated = 1'b1;
        end else begin
          walk_s0.flags.vlan_count = 2'd1;
          walk_s0.vlan_tci         = tci_1_s0;
          walk_s0.ethertype        = ethertype_1_s0;
          if (is_vlan_tpid(ethertype_1_s0)) begin
            if (!tag_2_fits_s0) begin
              walk_s0.flags.truncated = 1'b1;
            end else begin
              walk_s0.flags.vlan_count = 2'd2;
              walk_s0.ethertype        = ethertype_2_s0;
              walk_s0.flags.malformed  = is_vlan_tpid(ethertype_2_s0);
            end
          end
        end
      end
    end

    // Next header
    walk_s0.position = POSITION_W'(ETH_END_WORD) + POSITION_W'(walk_s0.flags.vlan_count);
    walk_s0.room     = room_choice_s0[walk_s0.flags.vlan_count];
    if (!walk_s0.flags.truncated && !walk_s0.flags.malformed) begin
      unique case (walk_s0.ethertype)
        ETHERTYPE_MPLS_UC, ETHERTYPE_MPLS_MC: walk_s0.next = WALK_MPLS;
        ETHERTYPE_IPV4:                       walk_s0.next = WALK_IPV4;
        ETHERTYPE_IPV6:                       walk_s0.next = WALK_IPV6;
        default:                              walk_s0.next = WALK_DONE;
      endcase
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
      walk_q <= walk_s0;
    end
  end

  assign valid_out = valid_q;
  assign walk_out  = walk_q;

endmodule
