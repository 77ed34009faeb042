// =============================================================================
// nfm_exact_dispatch.sv : action dispatch and pipeline stall
// =============================================================================

module nfm_exact_dispatch
  import nfm_pkg::*;
  import nfm_exact_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           resolve_dispatch_valid_s6,
    input resolved_item_t resolve_dispatch_item_s6,

    output logic stage_advance,

    output logic          exact_cmd_result_valid,
    output table_result_t exact_cmd_result,

    output logic       exact_rcache_op_valid,
    input  logic       exact_rcache_op_ready,
    output record_op_t exact_rcache_op,

    output logic      exact_out_delivery_valid,
    input  logic      exact_out_delivery_ready,
    output delivery_t exact_out_delivery,

    output logic              exact_pbuf_free_valid,
    input  logic              exact_pbuf_free_ready,
    output logic [CELL_W-1:0] exact_pbuf_free_handle,

    output logic                exact_csr_commit_done,
    output logic [COUNTERS-1:0] exact_csr_count
);

  localparam int unsigned FIFO_DEPTH = 2;

  typedef struct packed {
    logic aggregated;
    logic rule_drop;
    logic exact_hit;
    logic wild_hit;
    logic default_hit;
  } count_pulse_t;

  count_pulse_t   count_q;

  logic           running_q;
  logic           item_valid_s7_q;
  resolved_item_t item_s7_q;

  logic           packet_s7;
  logic           to_out_s7;
  logic           to_record_s7;
  logic           fence_s7;
  logic           need_rcache_s7;
  logic           need_free_s7;
  logic           rcache_full;
  logic           out_full;
  logic           free_full;
  logic           stall_s7;
  logic           leave_s7;

  record_op_t     record_op_s7;
  delivery_t      delivery_s7;

  // ===========================================================================
  // Stage 7 register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      item_valid_s7_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (stage_advance) begin
        item_valid_s7_q <= resolve_dispatch_valid_s6;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      item_s7_q <= resolve_dispatch_item_s6;
    end
  end

  // ===========================================================================
  // Fate decode and stall
  // ===========================================================================

  // Kinds above ACT_DROP come only from a bad default action word and drop
  always_comb begin
    packet_s7 = item_s7_q.kind == ITEM_PACKET;
    fence_s7 = item_s7_q.kind == ITEM_FENCE;
    to_record_s7 = packet_s7 && item_s7_q.action.kind == ACT_RECORD;
    to_out_s7    = packet_s7 && (item_s7_q.action.kind == ACT_WHOLE ||
        item_s7_q.action.kind == ACT_TRIM || item_s7_q.action.kind == ACT_HEADER);
    need_rcache_s7 = to_record_s7 || fence_s7;
    need_free_s7 = packet_s7 && !to_out_s7;
  end

  assign stall_s7 = item_valid_s7_q && ((need_rcache_s7 && rcache_full) ||
      (to_out_s7 && out_full) || (need_free_s7 && free_full));
  assign stage_advance = running_q && !stall_s7;
  assign leave_s7 = stage_advance && item_valid_s7_q;

  // ===========================================================================
  // Record path
  // ===========================================================================

  // A fence carries only its command slot
  always_comb begin
    record_op_s7          = '0;
    record_op_s7.kind     = ROP_FENCE;
    record_op_s7.cmd_slot = item_s7_q.result.cmd_slot;
    if (!fence_s7) begin
      record_op_s7.kind         = ROP_UPDATE;
      record_op_s7.record_index = item_s7_q.action.record_index;
      record_op_s7.instr        = item_s7_q.action.instr;
      record_op_s7.channel      = item_s7_q.action.channel;
      record_op_s7.frame_len    = item_s7_q.packet.frame_len;
      record_op_s7.timestamp    = item_s7_q.packet.timestamp;
      record_op_s7.tcp_flags    = item_s7_q.packet.header.tcp_flags;
    end
  end

  nfm_exact_fifo #(
      .WIDTH($bits(record_op_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_rcache_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(leave_s7 && need_rcache_s7),
      .push_data (record_op_s7),
      .fifo_full (rcache_full),
      .pop_valid (exact_rcache_op_valid),
      .pop_ready (exact_rcache_op_ready),
      .pop_data  (exact_rcache_op)
  );

  // ===========================================================================
  // Delivery path
  // ===========================================================================

  always_comb begin
    delivery_s7.kind         = item_s7_q.action.kind;
    delivery_s7.channel      = item_s7_q.action.channel;
    delivery_s7.trim_len     = item_s7_q.action.trim_len;
    delivery_s7.handle       = item_s7_q.packet.handle;
    delivery_s7.frame_len    = item_s7_q.packet.frame_len;
    delivery_s7.rx_port      = item_s7_q.packet.rx_port;
    delivery_s7.timestamp    = item_s7_q.packet.timestamp;
    delivery_s7.match_source = item_s7_q.match_source;
    delivery_s7.header       = item_s7_q.packet.header;
  end

  nfm_exact_fifo #(
      .WIDTH($bits(delivery_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(leave_s7 && to_out_s7),
      .push_data (delivery_s7),
      .fifo_full (out_full),
      .pop_valid (exact_out_delivery_valid),
      .pop_ready (exact_out_delivery_ready),
      .pop_data  (exact_out_delivery)
  );

  // ===========================================================================
  // Cell free for drops and aggregated packets
  // ===========================================================================

  nfm_exact_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(leave_s7 && need_free_s7),
      .push_data (item_s7_q.packet.handle),
      .fifo_full (free_full),
      .pop_valid (exact_pbuf_free_valid),
      .pop_ready (exact_pbuf_free_ready),
      .pop_data  (exact_pbuf_free_handle)
  );

  // ===========================================================================
  // Command results, commit and counters
  // ===========================================================================

  assign exact_cmd_result_valid = leave_s7 && (item_s7_q.kind == ITEM_READ || fence_s7);
  assign exact_cmd_result       = item_s7_q.result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact_csr_commit_done <= 1'b0;
      count_q               <= '0;
    end else begin
      exact_csr_commit_done <= leave_s7 && item_s7_q.kind == ITEM_MARKER;
      count_q.aggregated    <= leave_s7 && to_record_s7;
      count_q.rule_drop     <= leave_s7 && need_free_s7 && !to_record_s7;
      count_q.exact_hit     <= leave_s7 && packet_s7 && item_s7_q.match_source == MATCH_EXACT;
      count_q.wild_hit      <= leave_s7 && packet_s7 && item_s7_q.match_source == MATCH_WILD;
      count_q.default_hit   <= leave_s7 && packet_s7 && item_s7_q.match_source == MATCH_DEFAULT;
    end
  end

  always_comb begin
    exact_csr_count                  = '0;
    exact_csr_count[CNT_AGGREGATED]  = count_q.aggregated;
    exact_csr_count[CNT_RULE_DROP]   = count_q.rule_drop;
    exact_csr_count[CNT_EXACT_HIT]   = count_q.exact_hit;
    exact_csr_count[CNT_WILD_HIT]    = count_q.wild_hit;
    exact_csr_count[CNT_DEFAULT_HIT] = count_q.default_hit;
  end

endmodule
