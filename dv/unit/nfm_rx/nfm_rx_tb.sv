// =============================================================================
// nfm_rx_tb.sv : ingress with packet buffer for unit tests
// =============================================================================

module nfm_rx_tb
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             por_n,
    input  logic           [     DATA_W-1:0] mac0_rx_tdata,
    input  logic           [     KEEP_W-1:0] mac0_rx_tkeep,
    input  logic                             mac0_rx_tlast,
    input  logic                             mac0_rx_tuser,
    input  logic                             mac0_rx_tvalid,
    output logic                             rx_mac0_tready,
    input  logic           [     DATA_W-1:0] mac1_rx_tdata,
    input  logic           [     KEEP_W-1:0] mac1_rx_tkeep,
    input  logic                             mac1_rx_tlast,
    input  logic                             mac1_rx_tuser,
    input  logic                             mac1_rx_tvalid,
    output logic                             rx_mac1_tready,
    input  logic           [     TIME_W-1:0] ptp_time,
    input  logic           [FRAME_LEN_W-1:0] csr_rx_max_frame,
    input  logic                             csr_rx_commit_request,
    output logic                             rx_csr_commit_inserted,
    input  logic                             cmd_rx_mark_request,
    input  mark_sequence_t                   cmd_rx_mark_sequence,
    output logic                             rx_parse_valid,
    input  logic                             rx_parse_ready,
    output desc_t                            rx_parse_desc,
    output logic           [   COUNTERS-1:0] rx_csr_counter_inc,
    output logic                             rx_csr_ready,
    input  logic                             exact_pbuf_free_valid,
    output logic                             exact_pbuf_free_ready,
    input  logic           [     CELL_W-1:0] exact_pbuf_free_handle,
    input  logic                             out_pbuf_read_valid,
    output logic                             out_pbuf_read_ready,
    input  logic           [     CELL_W-1:0] out_pbuf_read_handle,
    input  logic           [FRAME_LEN_W-1:0] out_pbuf_read_byte_count,
    output logic                             pbuf_out_data_valid,
    input  logic                             pbuf_out_data_ready,
    output logic           [     DATA_W-1:0] pbuf_out_data_data,
    output logic           [     KEEP_W-1:0] pbuf_out_data_keep,
    output logic                             pbuf_out_data_last
);

  logic                                    pbuf_ready;
  logic        [NFM_PORTS-1:0]             rx_pbuf_cell_request;
  logic        [NFM_PORTS-1:0]             rx_pbuf_cell_open;
  logic        [NFM_PORTS-1:0]             pbuf_rx_cell_valid;
  logic        [NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell;
  logic        [NFM_PORTS-1:0]             rx_pbuf_write_valid;
  cell_write_t [NFM_PORTS-1:0]             rx_pbuf_write;
  logic        [NFM_PORTS-1:0]             rx_pbuf_link_valid;
  cell_link_t  [NFM_PORTS-1:0]             rx_pbuf_link;
  logic        [NFM_PORTS-1:0]             rx_pbuf_free_valid;
  cell_free_t  [NFM_PORTS-1:0]             rx_pbuf_free;

  nfm_rx u_rx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .por_n                 (por_n),
      .mac0_rx_tdata         (mac0_rx_tdata),
      .mac0_rx_tkeep         (mac0_rx_tkeep),
      .mac0_rx_tlast         (mac0_rx_tlast),
      .mac0_rx_tuser         (mac0_rx_tuser),
      .mac0_rx_tvalid        (mac0_rx_tvalid),
      .rx_mac0_tready        (rx_mac0_tready),
      .mac1_rx_tdata         (mac1_rx_tdata),
      .mac1_rx_tkeep         (mac1_rx_tkeep),
      .mac1_rx_tlast         (mac1_rx_tlast),
      .mac1_rx_tuser         (mac1_rx_tuser),
      .mac1_rx_tvalid        (mac1_rx_tvalid),
      .rx_mac1_tready        (rx_mac1_tready),
      .ptp_time              (ptp_time),
      .csr_rx_max_frame      (csr_rx_max_frame),
      .csr_rx_commit_request (csr_rx_commit_request),
      .rx_csr_commit_inserted(rx_csr_commit_inserted),
      .cmd_rx_mark_request   (cmd_rx_mark_request),
      .cmd_rx_mark_sequence  (cmd_rx_mark_sequence),
      .rx_parse_valid        (rx_parse_valid),
      .rx_parse_ready        (rx_parse_ready),
      .rx_parse_desc         (rx_parse_desc),
      .rx_csr_counter_inc    (rx_csr_counter_inc),
      .rx_csr_ready          (rx_csr_ready),
      .pbuf_ready            (pbuf_ready),
      .rx_pbuf_cell_request  (rx_pbuf_cell_request),
      .rx_pbuf_cell_open     (rx_pbuf_cell_open),
      .pbuf_rx_cell_valid    (pbuf_rx_cell_valid),
      .pbuf_rx_cell          (pbuf_rx_cell),
      .rx_pbuf_write_valid   (rx_pbuf_write_valid),
      .rx_pbuf_write         (rx_pbuf_write),
      .rx_pbuf_link_valid    (rx_pbuf_link_valid),
      .rx_pbuf_link          (rx_pbuf_link),
      .rx_pbuf_free_valid    (rx_pbuf_free_valid),
      .rx_pbuf_free          (rx_pbuf_free)
  );

  nfm_pbuf u_pbuf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rx_pbuf_cell_request    (rx_pbuf_cell_request),
      .rx_pbuf_cell_open       (rx_pbuf_cell_open),
      .pbuf_rx_cell_valid      (pbuf_rx_cell_valid),
      .pbuf_rx_cell            (pbuf_rx_cell),
      .rx_pbuf_write_valid     (rx_pbuf_write_valid),
      .rx_pbuf_write           (rx_pbuf_write),
      .rx_pbuf_link_valid      (rx_pbuf_link_valid),
      .rx_pbuf_link            (rx_pbuf_link),
      .rx_pbuf_free_valid      (rx_pbuf_free_valid),
      .rx_pbuf_free            (rx_pbuf_free),
      .exact_pbuf_free_valid   (exact_pbuf_free_valid),
      .exact_pbuf_free_ready   (exact_pbuf_free_ready),
      .exact_pbuf_free_handle  (exact_pbuf_free_handle),
      .out_pbuf_free_valid     (1'b0),
      .out_pbuf_free_ready     (),
      .out_pbuf_free_handle    ('0),
      .out_pbuf_read_valid     (out_pbuf_read_valid),
      .out_pbuf_read_ready     (out_pbuf_read_ready),
      .out_pbuf_read_handle    (out_pbuf_read_handle),
      .out_pbuf_read_byte_count(out_pbuf_read_byte_count),
      .pbuf_out_data_valid     (pbuf_out_data_valid),
      .pbuf_out_data_ready     (pbuf_out_data_ready),
      .pbuf_out_data_data      (pbuf_out_data_data),
      .pbuf_out_data_keep      (pbuf_out_data_keep),
      .pbuf_out_data_last      (pbuf_out_data_last),
      .pbuf_ready              (pbuf_ready)
  );

endmodule
