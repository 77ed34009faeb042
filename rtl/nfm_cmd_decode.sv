// =============================================================================
// nfm_cmd_decode.sv : command field decode and argument checks
// =============================================================================

module nfm_cmd_decode
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned RECORD_COUNT   = RECORDS,
    localparam int unsigned RECORD_INDEX_W = $clog2(RECORD_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input  logic      fetch_decode_valid,
    output logic      fetch_decode_ready,
    input  cmd_beat_t fetch_decode_beat,

    output logic         decode_engine_valid,
    input  logic         decode_engine_ready,
    output cmd_decoded_t decode_engine_cmd
);

  localparam logic [7:0] L3_TYPE_MAX = 8'd2;
  localparam logic [PREFIX_W-1:0] PREFIX_MAX = PREFIX_W'(ADDR_BITS);
  localparam logic [31:0] RECORD_LIMIT = 32'(RECORD_COUNT);

  logic            [       CMD_W-1:0] data_s0;
  logic            [             7:0] opcode_s0;
  logic            [            63:0] action_word_s0;
  logic            [             7:0] l3_type_byte_s0;
  logic            [             7:0] wild_index_byte_s0;
  logic            [            31:0] first_record_s0;
  logic            [            31:0] record_count_s0;
  logic            [RECORD_INDEX_W:0] record_end_s0;
  logic                               key_bad_s0;
  logic                               action_bad_s0;
  logic                               wild_index_bad_s0;
  logic                               prefix_bad_s0;
  logic                               ipv4_rule_s0;
  logic            [    PREFIX_W-1:0] prefix_limit_s0;
  logic            [    PREFIX_W-1:0] prefix_base_s0;
  logic                               record_bad_s0;
  cmd_decoded_t                       cmd_s0;
  cmd_kind_e                          kind_s0;
  cmd_status_e                        status_s0;
  record_op_kind_e                    record_kind_s0;
  logic                               out_valid_q;
  cmd_decoded_t                       out_cmd_q;

  // ===========================================================================
  // Fields
  // ===========================================================================

  assign data_s0            = fetch_decode_beat.data;
  assign opcode_s0          = data_s0[8*OFS_OPCODE+:8];
  assign action_word_s0     = data_s0[8*OFS_ACTION+:64];
  assign l3_type_byte_s0    = data_s0[8*OFS_L3_TYPE+:8];
  assign wild_index_byte_s0 = data_s0[8*OFS_WILD_INDEX+:8];
  assign first_record_s0    = data_s0[8*OFS_FIRST_RECORD+:32];
  assign record_count_s0    = data_s0[8*OFS_COUNT+:32];

  always_comb begin
    cmd_s0             = '0;
    cmd_s0.kind        = kind_s0;
    cmd_s0.record_kind = record_kind_s0;
    cmd_s0.tag         = data_s0[8*OFS_TAG+:32];
    cmd_s0.status      = status_s0;
    cmd_s0.mark        = fetch_decode_beat.mark;
    cmd_s0.action      = action_from_word(action_word_s0);

    // Addresses arrive in wire order, first byte most significant
    for (int i = 0; i < 16; i++) begin
      cmd_s0.key.src_addr[127-8*i-:8] = data_s0[8*(OFS_SRC_ADDR+i)+:8];
      cmd_s0.key.dst_addr[127-8*i-:8] = data_s0[8*(OFS_DST_ADDR+i)+:8];
    end
    cmd_s0.key.l3_type  = l3_type_e'(l3_type_byte_s0[1:0]);
    cmd_s0.key.ip_proto = data_s0[8*OFS_PROTO+:8];
    cmd_s0.key.src_port = data_s0[8*OFS_SRC_PORT+:16];
    cmd_s0.key.dst_port = data_s0[8*OFS_DST_PORT+:16];
    cmd_s0.key.vlan_id  = data_s0[8*OFS_VLAN+:12];
    cmd_s0.key.rx_port  = data_s0[8*OFS_VLAN+12];

    cmd_s0.src_prefix   = data_s0[8*OFS_SRC_PREFIX+:8] + prefix_base_s0;
    cmd_s0.dst_prefix   = data_s0[8*OFS_DST_PREFIX+:8] + prefix_base_s0;
    cmd_s0.field_enable = data_s0[8*OFS_ENABLE+:FIELD_ENABLE_W];
    cmd_s0.wild_index   = wild_index_byte_s0[WILD_W-1:0];

    cmd_s0.first_record = RECORD_W'(first_record_s0[RECORD_INDEX_W-1:0]);
    cmd_s0.record_count = RECORD_COUNT_W'(record_count_s0[RECORD_INDEX_W:0]);
  end

  // ===========================================================================
  // Argument checks
  // ===========================================================================

  assign key_bad_s0 = l3_type_byte_s0 > L3_TYPE_MAX;
  assign action_bad_s0 = !action_word_valid(action_word_s0);
  assign wild_index_bad_s0 = wild_index_byte_s0 >= 8'(WILD_RULES);
  // An IPv4 rule counts its prefixes below the 96 bits of the mapped form
  assign ipv4_rule_s0 = l3_type_byte_s0 == 8'(L3_IPV4);
  assign prefix_limit_s0 = ipv4_rule_s0 ? PREFIX_W'(32) : PREFIX_MAX;
  assign prefix_base_s0 = ipv4_rule_s0 ? PREFIX_W'(96) : '0;
  assign prefix_bad_s0 = (data_s0[8*OFS_SRC_PREFIX+:8] > prefix_limit_s0)
      || (data_s0[8*OFS_DST_PREFIX+:8] > prefix_limit_s0);
  assign record_end_s0 = {1'b0, first_record_s0[RECORD_INDEX_W-1:0]}
      + record_count_s0[RECORD_INDEX_W:0];
  assign record_bad_s0 = (record_count_s0 == '0) || (record_count_s0 > RECORD_LIMIT)
      || (first_record_s0 >= RECORD_LIMIT) || (record_end_s0 > (RECORD_INDEX_W + 1)'(RECORD_COUNT));

  // Kind and status by opcode
  always_comb begin
    kind_s0        = KIND_STATUS;
    status_s0      = STATUS_DONE;
    record_kind_s0 = ROP_EXPORT;
    unique case (opcode_s0)
      OP_EXACT_ADD: begin
        kind_s0 = KIND_EXACT_ADD;
        if (key_bad_s0 || action_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_EXACT_DELETE: begin
        kind_s0 = KIND_EXACT_DELETE;
        if (key_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_EXACT_MODIFY: begin
        kind_s0 = KIND_EXACT_MODIFY;
        if (key_bad_s0 || action_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_WILD_ADD: begin
        kind_s0 = KIND_WILD_ADD;
        if (key_bad_s0 || action_bad_s0 || wild_index_bad_s0 || prefix_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_WILD_DELETE: begin
        kind_s0 = KIND_WILD_DELETE;
        if (wild_index_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_WILD_MODIFY: begin
        kind_s0 = KIND_WILD_MODIFY;
        if (action_bad_s0 || wild_index_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE: begin
        kind_s0 = KIND_RECORD;
        if (opcode_s0 == OP_RECORD_EXPORT_RESET) begin
          record_kind_s0 = ROP_EXPORT_RESET;
        end else if (opcode_s0 == OP_RECORD_INVALIDATE) begin
          record_kind_s0 = ROP_INVALIDATE;
        end
        if (record_bad_s0) begin
          kind_s0   = KIND_STATUS;
          status_s0 = STATUS_BAD_ARG;
        end
      end
      OP_CACHE_FLUSH: begin
        kind_s0 = KIND_FLUSH;
      end
      OP_FENCE: begin
        kind_s0 = KIND_FENCE;
      end
      default: begin
        status_s0 = STATUS_BAD_OPCODE;
      end
    endcase

    // A beat that came back with an error response is not trusted
    if (fetch_decode_beat.read_error) begin
      kind_s0   = KIND_STATUS;
      status_s0 = STATUS_BAD_ARG;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  assign fetch_decode_ready = !out_valid_q || decode_engine_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (fetch_decode_ready) begin
      out_valid_q <= fetch_decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_decode_ready && fetch_decode_valid) begin
      out_cmd_q <= cmd_s0;
    end
  end

  assign decode_engine_valid = out_valid_q;
  assign decode_engine_cmd   = out_cmd_q;

endmodule
