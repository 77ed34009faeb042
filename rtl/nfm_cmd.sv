// =============================================================================
// nfm_cmd.sv : command engine
// =============================================================================

module nfm_cmd
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH   = EXACT_WAY_ENTRIES,
    parameter int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES,
    parameter int unsigned RECORD_COUNT      = RECORDS
) (
    input logic clk,
    input logic rst_n,

    // Command ring read
    output logic [HOST_ID_W-1:0] m_host_arid,
    output logic [   ADDR_W-1:0] m_host_araddr,
    output logic [          7:0] m_host_arlen,
    output logic [          2:0] m_host_arsize,
    output logic [          1:0] m_host_arburst,
    output logic                 m_host_arvalid,
    input  logic                 m_host_arready,
    input  logic [HOST_ID_W-1:0] m_host_rid,
    input  logic [   DATA_W-1:0] m_host_rdata,
    input  logic [          1:0] m_host_rresp,
    input  logic                 m_host_rlast,
    input  logic                 m_host_rvalid,
    output logic                 m_host_rready,

    // Registers
    input  cmd_ring_config_t                csr_cmd_ring,
    output logic             [        31:0] cmd_csr_head,
    input  logic             [         3:0] csr_cmd_cuckoo_depth,
    output logic                            cmd_csr_read_error,
    output logic             [COUNTERS-1:0] cmd_csr_counter_inc,

    // Rule table
    output logic          cmd_exact_op_valid,
    input  logic          cmd_exact_op_ready,
    output table_op_t     cmd_exact_op,
    input  logic          exact_cmd_result_valid,
    input  table_result_t exact_cmd_result,

    // Table clear after reset
    input logic exact_cmd_clear_done,

    // Rule-change markers
    output logic           cmd_rx_mark_request,
    output mark_sequence_t cmd_rx_mark_sequence,
    input  mark_sequence_t exact_cmd_mark_sequence,

    // Record path
    output logic                        cmd_rcache_op_valid,
    input  logic                        cmd_rcache_op_ready,
    output record_op_t                  cmd_rcache_op,
    input  logic                        rcache_cmd_done_valid,
    input  logic       [CMD_SLOT_W-1:0] rcache_cmd_done_slot,
    input  logic                        rcache_cmd_done_exported,
    input  logic                        rcache_cmd_done_ring_full,
    output logic                        cmd_rcache_flush_request,
    input  logic                        rcache_cmd_flush_done,
    input  logic                        rcache_cmd_fence_passed,
    input  logic                        rcache_cmd_packet_ahead,

    // Completions
    output logic        cmd_out_completion_valid,
    input  logic        cmd_out_completion_ready,
    output completion_t cmd_out_completion
);

  logic                        fetch_decode_valid;
  logic                        fetch_decode_ready;
  cmd_beat_t                   fetch_decode_beat;
  logic                        decode_engine_valid;
  logic                        decode_engine_ready;
  cmd_decoded_t                decode_engine_cmd;
  logic         [         1:0] engine_fetch_slot_free;
  logic         [CMD_FIFO_W:0] fetch_engine_credits;

  nfm_cmd_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_cmd_ring           (csr_cmd_ring),
      .cmd_csr_head           (cmd_csr_head),
      .cmd_csr_read_error     (cmd_csr_read_error),
      .m_host_arid            (m_host_arid),
      .m_host_araddr          (m_host_araddr),
      .m_host_arlen           (m_host_arlen),
      .m_host_arsize          (m_host_arsize),
      .m_host_arburst         (m_host_arburst),
      .m_host_arvalid         (m_host_arvalid),
      .m_host_arready         (m_host_arready),
      .m_host_rid             (m_host_rid),
      .m_host_rdata           (m_host_rdata),
      .m_host_rresp           (m_host_rresp),
      .m_host_rlast           (m_host_rlast),
      .m_host_rvalid          (m_host_rvalid),
      .m_host_rready          (m_host_rready),
      .fetch_decode_valid     (fetch_decode_valid),
      .fetch_decode_ready     (fetch_decode_ready),
      .fetch_decode_beat      (fetch_decode_beat),
      .engine_fetch_slot_free (engine_fetch_slot_free),
      .fetch_engine_credits   (fetch_engine_credits),
      .exact_cmd_clear_done   (exact_cmd_clear_done),
      .cmd_rx_mark_request    (cmd_rx_mark_request),
      .cmd_rx_mark_sequence   (cmd_rx_mark_sequence),
      .exact_cmd_mark_sequence(exact_cmd_mark_sequence)
  );

  nfm_cmd_decode #(
      .RECORD_COUNT(RECORD_COUNT)
  ) u_decode (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_decode_valid (fetch_decode_valid),
      .fetch_decode_ready (fetch_decode_ready),
      .fetch_decode_beat  (fetch_decode_beat),
      .decode_engine_valid(decode_engine_valid),
      .decode_engine_ready(decode_engine_ready),
      .decode_engine_cmd  (decode_engine_cmd)
  );

  nfm_cmd_engine #(
      .EXACT_WAY_DEPTH  (EXACT_WAY_DEPTH),
      .EXACT_STASH_DEPTH(EXACT_STASH_DEPTH),
      .RECORD_COUNT     (RECORD_COUNT)
  ) u_engine (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_cmd_cuckoo_depth     (csr_cmd_cuckoo_depth),
      .decode_engine_valid      (decode_engine_valid),
      .decode_engine_ready      (decode_engine_ready),
      .decode_engine_cmd        (decode_engine_cmd),
      .engine_fetch_slot_free   (engine_fetch_slot_free),
      .fetch_engine_credits     (fetch_engine_credits),
      .cmd_exact_op_valid       (cmd_exact_op_valid),
      .cmd_exact_op_ready       (cmd_exact_op_ready),
      .cmd_exact_op             (cmd_exact_op),
      .exact_cmd_result_valid   (exact_cmd_result_valid),
      .exact_cmd_result         (exact_cmd_result),
      .exact_cmd_mark_sequence  (exact_cmd_mark_sequence),
      .cmd_rcache_op_valid      (cmd_rcache_op_valid),
      .cmd_rcache_op_ready      (cmd_rcache_op_ready),
      .cmd_rcache_op            (cmd_rcache_op),
      .rcache_cmd_done_valid    (rcache_cmd_done_valid),
      .rcache_cmd_done_slot     (rcache_cmd_done_slot),
      .rcache_cmd_done_exported (rcache_cmd_done_exported),
      .rcache_cmd_done_ring_full(rcache_cmd_done_ring_full),
      .cmd_rcache_flush_request (cmd_rcache_flush_request),
      .rcache_cmd_flush_done    (rcache_cmd_flush_done),
      .rcache_cmd_fence_passed  (rcache_cmd_fence_passed),
      .rcache_cmd_packet_ahead  (rcache_cmd_packet_ahead),
      .cmd_out_completion_valid (cmd_out_completion_valid),
      .cmd_out_completion_ready (cmd_out_completion_ready),
      .cmd_out_completion       (cmd_out_completion),
      .cmd_csr_counter_inc      (cmd_csr_counter_inc)
  );

endmodule
