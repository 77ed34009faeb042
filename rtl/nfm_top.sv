// =============================================================================
// nfm_top.sv : Nectarine-FMU flow-monitoring offload engine
// =============================================================================

module nfm_top
  import nfm_pkg::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH   = EXACT_WAY_ENTRIES,
    parameter int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES,
    parameter int unsigned CACHE_SET_COUNT   = CACHE_SETS,
    parameter int unsigned CACHE_WAY_COUNT   = CACHE_WAYS,
    parameter int unsigned TRACKER_COUNT     = TRACKERS,
    parameter int unsigned CELL_COUNT        = CELLS,
    parameter int unsigned RECORD_COUNT      = RECORDS
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    // Receive port 0
    input  logic [DATA_W-1:0] mac0_rx_tdata,
    input  logic [KEEP_W-1:0] mac0_rx_tkeep,
    input  logic              mac0_rx_tlast,
    input  logic              mac0_rx_tuser,
    input  logic              mac0_rx_tvalid,
    output logic              rx_mac0_tready,

    // Receive port 1
    input  logic [DATA_W-1:0] mac1_rx_tdata,
    input  logic [KEEP_W-1:0] mac1_rx_tkeep,
    input  logic              mac1_rx_tlast,
    input  logic              mac1_rx_tuser,
    input  logic              mac1_rx_tvalid,
    output logic              rx_mac1_tready,

    // PTP time
    input logic [TIME_W-1:0] ptp_time,

    // Register port
    input  logic [CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic [           2:0] s_csr_awprot,
    input  logic                  s_csr_awvalid,
    output logic                  s_csr_awready,
    input  logic [CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [           3:0] s_csr_wstrb,
    input  logic                  s_csr_wvalid,
    output logic                  s_csr_wready,
    output logic [           1:0] s_csr_bresp,
    output logic                  s_csr_bvalid,
    input  logic                  s_csr_bready,
    input  logic [CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic [           2:0] s_csr_arprot,
    input  logic                  s_csr_arvalid,
    output logic                  s_csr_arready,
    output logic [CSR_DATA_W-1:0] s_csr_rdata,
    output logic [           1:0] s_csr_rresp,
    output logic                  s_csr_rvalid,
    input  logic                  s_csr_rready,

    // Host master
    output logic [HOST_ID_W-1:0] m_host_awid,
    output logic [   ADDR_W-1:0] m_host_awaddr,
    output logic [          7:0] m_host_awlen,
    output logic [          2:0] m_host_awsize,
    output logic [          1:0] m_host_awburst,
    output logic                 m_host_awlock,
    output logic [          3:0] m_host_awcache,
    output logic [          2:0] m_host_awprot,
    output logic                 m_host_awvalid,
    input  logic                 m_host_awready,
    output logic [   DATA_W-1:0] m_host_wdata,
    output logic [   KEEP_W-1:0] m_host_wstrb,
    output logic                 m_host_wlast,
    output logic                 m_host_wvalid,
    input  logic                 m_host_wready,
    input  logic [HOST_ID_W-1:0] m_host_bid,
    input  logic [          1:0] m_host_bresp,
    input  logic                 m_host_bvalid,
    output logic                 m_host_bready,
    output logic [HOST_ID_W-1:0] m_host_arid,
    output logic [   ADDR_W-1:0] m_host_araddr,
    output logic [          7:0] m_host_arlen,
    output logic [          2:0] m_host_arsize,
    output logic [          1:0] m_host_arburst,
    output logic                 m_host_arlock,
    output logic [          3:0] m_host_arcache,
    output logic [          2:0] m_host_arprot,
    output logic                 m_host_arvalid,
    input  logic                 m_host_arready,
    input  logic [HOST_ID_W-1:0] m_host_rid,
    input  logic [   DATA_W-1:0] m_host_rdata,
    input  logic [          1:0] m_host_rresp,
    input  logic                 m_host_rlast,
    input  logic                 m_host_rvalid,
    output logic                 m_host_rready,

    // DRAM master
    output logic [DRAM_ID_W-1:0] m_dram_awid,
    output logic [   ADDR_W-1:0] m_dram_awaddr,
    output logic [          7:0] m_dram_awlen,
    output logic [          2:0] m_dram_awsize,
    output logic [          1:0] m_dram_awburst,
    output logic                 m_dram_awlock,
    output logic [          3:0] m_dram_awcache,
    output logic [          2:0] m_dram_awprot,
    output logic                 m_dram_awvalid,
    input  logic                 m_dram_awready,
    output logic [   DATA_W-1:0] m_dram_wdata,
    output logic [   KEEP_W-1:0] m_dram_wstrb,
    output logic                 m_dram_wlast,
    output logic                 m_dram_wvalid,
    input  logic                 m_dram_wready,
    input  logic [DRAM_ID_W-1:0] m_dram_bid,
    input  logic [          1:0] m_dram_bresp,
    input  logic                 m_dram_bvalid,
    output logic                 m_dram_bready,
    output logic [DRAM_ID_W-1:0] m_dram_arid,
    output logic [   ADDR_W-1:0] m_dram_araddr,
    output logic [          7:0] m_dram_arlen,
    output logic [          2:0] m_dram_arsize,
    output logic [          1:0] m_dram_arburst,
    output logic                 m_dram_arlock,
    output logic [          3:0] m_dram_arcache,
    output logic [          2:0] m_dram_arprot,
    output logic                 m_dram_arvalid,
    input  logic                 m_dram_arready,
    input  logic [DRAM_ID_W-1:0] m_dram_rid,
    input  logic [   DATA_W-1:0] m_dram_rdata,
    input  logic [          1:0] m_dram_rresp,
    input  logic                 m_dram_rlast,
    input  logic                 m_dram_rvalid,
    output logic                 m_dram_rready,

    // Interrupt requests, one per ring
    output logic [RINGS-1:0] irq
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Interface fields keep their full-size widths, so a size may shrink by a
  // power of two but never exceed its package value.
  localparam bit SizesFit = EXACT_WAY_DEPTH <= EXACT_WAY_ENTRIES
      && EXACT_STASH_DEPTH <= STASH_ENTRIES && CACHE_SET_COUNT <= CACHE_SETS
      && CACHE_WAY_COUNT <= CACHE_WAYS && TRACKER_COUNT <= TRACKERS && CELL_COUNT <= CELLS
      && RECORD_COUNT <= RECORDS && CACHE_SET_COUNT <= RECORD_COUNT;

  if (!SizesFit) begin : g_size_error
    $error("nfm_top: size parameter above its nfm_pkg value");
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic core_rst_n;
  logic frame_por_n;

  nfm_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (core_rst_n)
  );

  nfm_reset_sync u_por_sync (
      .clk        (clk),
      .async_rst_n(por_n),
      .sync_rst_n (frame_por_n)
  );

  // ===========================================================================
  // Port opening
  // ===========================================================================

  // Every port opens in the cycle the receive ports raise tready, which is
  // when initialization ends. Until then the register port and both masters
  // are held closed here, whatever their units drive.
  logic rx_csr_ready;
  logic pbuf_ready;
  logic ports_open;

  assign ports_open = rx_csr_ready;

  // ===========================================================================
  // Settings and registers
  // ===========================================================================

  settings_t                             csr_settings_snapshot;
  settings_t                             csr_settings_inserted;
  settings_t                             csr_settings_active;
  logic                                  csr_rx_commit_request;
  logic                                  rx_csr_commit_inserted;
  logic                                  exact_csr_commit_done;
  ring_config_t     [   RINGS-1:0]       csr_ring_config;
  logic             [   RINGS-1:0][31:0] out_csr_ring_tail;
  logic             [   RINGS-1:0]       out_csr_ring_irq;
  cmd_ring_config_t                      csr_cmd_ring;
  logic             [        31:0]       cmd_csr_head;
  logic             [COUNTERS-1:0]       rx_csr_counter_inc;
  logic             [COUNTERS-1:0]       exact_csr_counter_inc;
  logic             [COUNTERS-1:0]       cmd_csr_counter_inc;
  logic             [COUNTERS-1:0]       rcache_csr_counter_inc;
  logic             [COUNTERS-1:0]       out_csr_counter_inc;
  logic                                  rcache_csr_dram_read_error;
  logic                                  rcache_csr_dram_write_error;
  logic                                  out_csr_host_write_error;
  logic                                  cmd_csr_read_error;
  logic                                  rcache_csr_flush_busy;
  logic                                  csr_awready;
  logic                                  csr_wready;
  logic                                  csr_arready;

  assign s_csr_awready = csr_awready & ports_open;
  assign s_csr_wready  = csr_wready & ports_open;
  assign s_csr_arready = csr_arready & ports_open;

  nfm_csr #(
      .READY_UNITS(2)
  ) u_csr (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .s_csr_awaddr               (s_csr_awaddr),
      .s_csr_awprot               (s_csr_awprot),
      .s_csr_awvalid              (s_csr_awvalid & ports_open),
      .s_csr_awready              (csr_awready),
      .s_csr_wdata                (s_csr_wdata),
      .s_csr_wstrb                (s_csr_wstrb),
      .s_csr_wvalid               (s_csr_wvalid & ports_open),
      .s_csr_wready               (csr_wready),
      .s_csr_bresp                (s_csr_bresp),
      .s_csr_bvalid               (s_csr_bvalid),
      .s_csr_bready               (s_csr_bready),
      .s_csr_araddr               (s_csr_araddr),
      .s_csr_arprot               (s_csr_arprot),
      .s_csr_arvalid              (s_csr_arvalid & ports_open),
      .s_csr_arready              (csr_arready),
      .s_csr_rdata                (s_csr_rdata),
      .s_csr_rresp                (s_csr_rresp),
      .s_csr_rvalid               (s_csr_rvalid),
      .s_csr_rready               (s_csr_rready),
      .csr_settings_snapshot      (csr_settings_snapshot),
      .csr_settings_inserted      (csr_settings_inserted),
      .csr_settings_active        (csr_settings_active),
      .csr_rx_commit_request      (csr_rx_commit_request),
      .rx_csr_commit_inserted     (rx_csr_commit_inserted),
      .exact_csr_commit_done      (exact_csr_commit_done),
      .csr_ring_config            (csr_ring_config),
      .out_csr_ring_tail          (out_csr_ring_tail),
      .out_csr_ring_irq           (out_csr_ring_irq),
      .csr_cmd_ring               (csr_cmd_ring),
      .cmd_csr_head               (cmd_csr_head),
      .rx_csr_counter_inc         (rx_csr_counter_inc),
      .exact_csr_counter_inc      (exact_csr_counter_inc),
      .cmd_csr_counter_inc        (cmd_csr_counter_inc),
      .rcache_csr_counter_inc     (rcache_csr_counter_inc),
      .out_csr_counter_inc        (out_csr_counter_inc),
      .rcache_csr_dram_read_error (rcache_csr_dram_read_error),
      .rcache_csr_dram_write_error(rcache_csr_dram_write_error),
      .out_csr_host_write_error   (out_csr_host_write_error),
      .cmd_csr_read_error         (cmd_csr_read_error),
      .rcache_csr_flush_busy      (rcache_csr_flush_busy),
      .units_csr_ready            ({pbuf_ready, rx_csr_ready}),
      .irq                        (irq)
  );

  // ===========================================================================
  // Ingress and packet buffer
  // ===========================================================================

  logic                                                   rx_parse_valid;
  logic                                                   rx_parse_ready;
  desc_t                                                  rx_parse_desc;
  logic                                                   cmd_rx_mark_request;
  mark_sequence_t                                         cmd_rx_mark_sequence;
  mark_sequence_t                                         exact_cmd_mark_sequence;
  logic                                                   exact_cmd_clear_done;
  logic                     [  NFM_PORTS-1:0]             rx_pbuf_cell_request;
  logic                     [  NFM_PORTS-1:0]             rx_pbuf_cell_open;
  logic                     [  NFM_PORTS-1:0]             pbuf_rx_cell_valid;
  logic                     [  NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell;
  logic                     [  NFM_PORTS-1:0]             rx_pbuf_write_valid;
  cell_write_t              [  NFM_PORTS-1:0]             rx_pbuf_write;
  logic                     [  NFM_PORTS-1:0]             rx_pbuf_link_valid;
  nfm_pbuf_pkg::cell_link_t [  NFM_PORTS-1:0]             rx_pbuf_link;
  logic                     [  NFM_PORTS-1:0]             rx_pbuf_free_valid;
  nfm_pbuf_pkg::cell_free_t [  NFM_PORTS-1:0]             rx_pbuf_free;
  logic                                                   exact_pbuf_free_valid;
  logic                                                   exact_pbuf_free_ready;
  logic                     [     CELL_W-1:0]             exact_pbuf_free_handle;
  logic                                                   out_pbuf_free_valid;
  logic                                                   out_pbuf_free_ready;
  logic                     [     CELL_W-1:0]             out_pbuf_free_handle;
  logic                                                   out_pbuf_read_valid;
  logic                                                   out_pbuf_read_ready;
  logic                     [     CELL_W-1:0]             out_pbuf_read_handle;
  logic                     [FRAME_LEN_W-1:0]             out_pbuf_read_byte_count;
  logic                                                   pbuf_out_data_valid;
  logic                                                   pbuf_out_data_ready;
  logic                     [     DATA_W-1:0]             pbuf_out_data_data;
  logic                     [     KEEP_W-1:0]             pbuf_out_data_keep;
  logic                                                   pbuf_out_data_last;

  nfm_rx u_rx (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .por_n                 (frame_por_n),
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
      .csr_rx_max_frame      (csr_settings_snapshot.max_frame),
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

  nfm_pbuf #(
      .CELL_COUNT(CELL_COUNT)
  ) u_pbuf (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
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
      .out_pbuf_free_valid     (out_pbuf_free_valid),
      .out_pbuf_free_ready     (out_pbuf_free_ready),
      .out_pbuf_free_handle    (out_pbuf_free_handle),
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

  // ===========================================================================
  // Parse and classification
  // ===========================================================================

  logic          parse_exact_valid;
  logic          parse_exact_ready;
  parsed_t       parse_exact_parsed;
  logic          cmd_exact_op_valid;
  logic          cmd_exact_op_ready;
  table_op_t     cmd_exact_op;
  logic          exact_cmd_result_valid;
  table_result_t exact_cmd_result;
  logic          exact_rcache_op_valid;
  logic          exact_rcache_op_ready;
  record_op_t    exact_rcache_op;
  logic          exact_out_delivery_valid;
  logic          exact_out_delivery_ready;
  delivery_t     exact_out_delivery;

  nfm_parse u_parse (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .rx_parse_valid           (rx_parse_valid),
      .rx_parse_ready           (rx_parse_ready),
      .rx_parse_desc            (rx_parse_desc),
      .parse_exact_valid        (parse_exact_valid),
      .parse_exact_ready        (parse_exact_ready),
      .parse_exact_parsed       (parse_exact_parsed),
      .csr_parse_key_ignore_port(csr_settings_snapshot.key_ignore_port),
      .csr_parse_key_ignore_vlan(csr_settings_snapshot.key_ignore_vlan)
  );

  nfm_exact #(
      .EXACT_WAY_DEPTH  (EXACT_WAY_DEPTH),
      .EXACT_STASH_DEPTH(EXACT_STASH_DEPTH)
  ) u_exact (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .parse_exact_valid       (parse_exact_valid),
      .parse_exact_ready       (parse_exact_ready),
      .parse_exact_parsed      (parse_exact_parsed),
      .cmd_exact_op_valid      (cmd_exact_op_valid),
      .cmd_exact_op_ready      (cmd_exact_op_ready),
      .cmd_exact_op            (cmd_exact_op),
      .exact_cmd_result_valid  (exact_cmd_result_valid),
      .exact_cmd_result        (exact_cmd_result),
      .exact_rcache_op_valid   (exact_rcache_op_valid),
      .exact_rcache_op_ready   (exact_rcache_op_ready),
      .exact_rcache_op         (exact_rcache_op),
      .exact_out_delivery_valid(exact_out_delivery_valid),
      .exact_out_delivery_ready(exact_out_delivery_ready),
      .exact_out_delivery      (exact_out_delivery),
      .exact_pbuf_free_valid   (exact_pbuf_free_valid),
      .exact_pbuf_free_ready   (exact_pbuf_free_ready),
      .exact_pbuf_free_handle  (exact_pbuf_free_handle),
      .csr_exact_default_action(csr_settings_snapshot.default_action),
      .exact_csr_commit_done   (exact_csr_commit_done),
      .exact_csr_count         (exact_csr_counter_inc),
      .exact_cmd_mark_sequence (exact_cmd_mark_sequence),
      .exact_cmd_clear_done    (exact_cmd_clear_done)
  );

  // ===========================================================================
  // Commands
  // ===========================================================================

  logic                         cmd_reserve_op_valid;
  logic                         cmd_reserve_op_ready;
  logic                         cmd_rcache_op_valid;
  logic                         cmd_rcache_op_ready;
  record_op_t                   cmd_rcache_op;
  logic                         rcache_cmd_done_valid;
  logic        [CMD_SLOT_W-1:0] rcache_cmd_done_slot;
  logic                         rcache_cmd_done_exported;
  logic                         rcache_cmd_done_ring_full;
  logic                         cmd_rcache_flush_request;
  logic                         rcache_cmd_flush_done;
  logic                         rcache_cmd_fence_passed;
  logic                         rcache_cmd_packet_ahead;
  logic                         cmd_out_completion_valid;
  logic                         cmd_out_completion_ready;
  completion_t                  cmd_out_completion;
  logic                         cmd_host_arvalid;
  logic                         cmd_host_rready;

  nfm_cmd #(
      .EXACT_WAY_DEPTH  (EXACT_WAY_DEPTH),
      .EXACT_STASH_DEPTH(EXACT_STASH_DEPTH),
      .RECORD_COUNT     (RECORD_COUNT)
  ) u_cmd (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .m_host_arid              (m_host_arid),
      .m_host_araddr            (m_host_araddr),
      .m_host_arlen             (m_host_arlen),
      .m_host_arsize            (m_host_arsize),
      .m_host_arburst           (m_host_arburst),
      .m_host_arvalid           (cmd_host_arvalid),
      .m_host_arready           (m_host_arready & ports_open),
      .m_host_rid               (m_host_rid),
      .m_host_rdata             (m_host_rdata),
      .m_host_rresp             (m_host_rresp),
      .m_host_rlast             (m_host_rlast),
      .m_host_rvalid            (m_host_rvalid & ports_open),
      .m_host_rready            (cmd_host_rready),
      .csr_cmd_ring             (csr_cmd_ring),
      .cmd_csr_head             (cmd_csr_head),
      .csr_cmd_cuckoo_depth     (csr_settings_inserted.cuckoo_depth),
      .cmd_csr_read_error       (cmd_csr_read_error),
      .cmd_csr_counter_inc      (cmd_csr_counter_inc),
      .cmd_exact_op_valid       (cmd_exact_op_valid),
      .cmd_exact_op_ready       (cmd_exact_op_ready),
      .cmd_exact_op             (cmd_exact_op),
      .exact_cmd_result_valid   (exact_cmd_result_valid),
      .exact_cmd_result         (exact_cmd_result),
      .cmd_rx_mark_request      (cmd_rx_mark_request),
      .cmd_rx_mark_sequence     (cmd_rx_mark_sequence),
      .exact_cmd_mark_sequence  (exact_cmd_mark_sequence),
      .exact_cmd_clear_done     (exact_cmd_clear_done),
      .cmd_rcache_op_valid      (cmd_reserve_op_valid),
      .cmd_rcache_op_ready      (cmd_reserve_op_ready),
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
      .cmd_out_completion       (cmd_out_completion)
  );

  assign m_host_arvalid = cmd_host_arvalid & ports_open;
  assign m_host_rready  = cmd_host_rready & ports_open;

  // Command fetch attributes
  assign m_host_arlock  = 1'b0;
  assign m_host_arcache = 4'b0011;
  assign m_host_arprot  = 3'b000;

  // ===========================================================================
  // Record path
  // ===========================================================================

  logic                          export_rcache_op_valid;
  logic                          export_rcache_op_ready;
  record_op_t                    export_rcache_op;
  logic                          out_export_reserve_ready;
  logic                          export_out_reserve;
  logic                          out_cmd_reserve_ready;
  logic                          cmd_out_reserve;
  logic                          exec_out_claim_valid;
  logic          [CHANNEL_W-1:0] exec_out_claim_channel;
  logic                          out_exec_claim_grant;
  logic                          exec_out_export_valid;
  export_entry_t                 exec_out_export;
  logic                          exec_out_reserve_return;
  logic                          rcache_dram_awvalid;
  logic                          rcache_dram_wvalid;
  logic                          rcache_dram_bready;
  logic                          rcache_dram_arvalid;
  logic                          rcache_dram_rready;

  nfm_export u_export (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .ptp_time                (ptp_time),
      .csr_export_scan_first   (csr_settings_inserted.scan_first),
      .csr_export_scan_count   (csr_settings_inserted.scan_count),
      .csr_export_scan_interval(csr_settings_inserted.scan_interval),
      .csr_export_scan_enable  (csr_settings_inserted.scan_enable),
      .out_export_reserve_ready(out_export_reserve_ready),
      .export_out_reserve      (export_out_reserve),
      .export_rcache_op_valid  (export_rcache_op_valid),
      .export_rcache_op_ready  (export_rcache_op_ready),
      .export_rcache_op        (export_rcache_op)
  );

  // Command exports reserve their queue entry before the record arbiter
  nfm_out_reserve u_cmd_reserve (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .issue_valid  (cmd_reserve_op_valid),
      .issue_ready  (cmd_reserve_op_ready),
      .issue_kind   (cmd_rcache_op.kind),
      .pass_valid   (cmd_rcache_op_valid),
      .pass_ready   (cmd_rcache_op_ready),
      .reserve_ready(out_cmd_reserve_ready),
      .reserve_take (cmd_out_reserve)
  );

  nfm_rcache #(
      .CACHE_SET_COUNT(CACHE_SET_COUNT),
      .CACHE_WAY_COUNT(CACHE_WAY_COUNT),
      .TRACKER_COUNT  (TRACKER_COUNT),
      .RECORD_COUNT   (RECORD_COUNT)
  ) u_rcache (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .ptp_time                   (ptp_time),
      .csr_rcache_dram_base       (csr_settings_inserted.dram_base),
      .csr_exec_inactive_timeout  (csr_settings_inserted.inactive_timeout),
      .csr_exec_active_timeout    (csr_settings_inserted.active_timeout),
      .exact_rcache_op_valid      (exact_rcache_op_valid),
      .exact_rcache_op_ready      (exact_rcache_op_ready),
      .exact_rcache_op            (exact_rcache_op),
      .cmd_rcache_op_valid        (cmd_rcache_op_valid),
      .cmd_rcache_op_ready        (cmd_rcache_op_ready),
      .cmd_rcache_op              (cmd_rcache_op),
      .export_rcache_op_valid     (export_rcache_op_valid),
      .export_rcache_op_ready     (export_rcache_op_ready),
      .export_rcache_op           (export_rcache_op),
      .rcache_cmd_done_valid      (rcache_cmd_done_valid),
      .rcache_cmd_done_slot       (rcache_cmd_done_slot),
      .rcache_cmd_done_exported   (rcache_cmd_done_exported),
      .rcache_cmd_done_ring_full  (rcache_cmd_done_ring_full),
      .rcache_cmd_fence_passed    (rcache_cmd_fence_passed),
      .rcache_cmd_packet_ahead    (rcache_cmd_packet_ahead),
      .cmd_rcache_flush_request   (cmd_rcache_flush_request),
      .rcache_cmd_flush_done      (rcache_cmd_flush_done),
      .rcache_csr_flush_busy      (rcache_csr_flush_busy),
      .exec_out_claim_valid       (exec_out_claim_valid),
      .exec_out_claim_channel     (exec_out_claim_channel),
      .out_exec_claim_grant       (out_exec_claim_grant),
      .exec_out_export_valid      (exec_out_export_valid),
      .exec_out_export            (exec_out_export),
      .exec_out_reserve_return    (exec_out_reserve_return),
      .rcache_csr_counter_inc     (rcache_csr_counter_inc),
      .rcache_csr_dram_read_error (rcache_csr_dram_read_error),
      .rcache_csr_dram_write_error(rcache_csr_dram_write_error),
      .m_dram_awid                (m_dram_awid),
      .m_dram_awaddr              (m_dram_awaddr),
      .m_dram_awlen               (m_dram_awlen),
      .m_dram_awsize              (m_dram_awsize),
      .m_dram_awburst             (m_dram_awburst),
      .m_dram_awlock              (m_dram_awlock),
      .m_dram_awcache             (m_dram_awcache),
      .m_dram_awprot              (m_dram_awprot),
      .m_dram_awvalid             (rcache_dram_awvalid),
      .m_dram_awready             (m_dram_awready & ports_open),
      .m_dram_wdata               (m_dram_wdata),
      .m_dram_wstrb               (m_dram_wstrb),
      .m_dram_wlast               (m_dram_wlast),
      .m_dram_wvalid              (rcache_dram_wvalid),
      .m_dram_wready              (m_dram_wready & ports_open),
      .m_dram_bid                 (m_dram_bid),
      .m_dram_bresp               (m_dram_bresp),
      .m_dram_bvalid              (m_dram_bvalid & ports_open),
      .m_dram_bready              (rcache_dram_bready),
      .m_dram_arid                (m_dram_arid),
      .m_dram_araddr              (m_dram_araddr),
      .m_dram_arlen               (m_dram_arlen),
      .m_dram_arsize              (m_dram_arsize),
      .m_dram_arburst             (m_dram_arburst),
      .m_dram_arlock              (m_dram_arlock),
      .m_dram_arcache             (m_dram_arcache),
      .m_dram_arprot              (m_dram_arprot),
      .m_dram_arvalid             (rcache_dram_arvalid),
      .m_dram_arready             (m_dram_arready & ports_open),
      .m_dram_rid                 (m_dram_rid),
      .m_dram_rdata               (m_dram_rdata),
      .m_dram_rresp               (m_dram_rresp),
      .m_dram_rlast               (m_dram_rlast),
      .m_dram_rvalid              (m_dram_rvalid & ports_open),
      .m_dram_rready              (rcache_dram_rready)
  );

  assign m_dram_awvalid = rcache_dram_awvalid & ports_open;
  assign m_dram_wvalid  = rcache_dram_wvalid & ports_open;
  assign m_dram_bready  = rcache_dram_bready & ports_open;
  assign m_dram_arvalid = rcache_dram_arvalid & ports_open;
  assign m_dram_rready  = rcache_dram_rready & ports_open;

  // ===========================================================================
  // Delivery
  // ===========================================================================

  logic out_host_awvalid;
  logic out_host_wvalid;
  logic out_host_bready;

  nfm_out u_out (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .exact_out_delivery_valid(exact_out_delivery_valid),
      .exact_out_delivery_ready(exact_out_delivery_ready),
      .exact_out_delivery      (exact_out_delivery),
      .out_pbuf_read_valid     (out_pbuf_read_valid),
      .out_pbuf_read_ready     (out_pbuf_read_ready),
      .out_pbuf_read_handle    (out_pbuf_read_handle),
      .out_pbuf_read_byte_count(out_pbuf_read_byte_count),
      .pbuf_out_data_valid     (pbuf_out_data_valid),
      .pbuf_out_data_ready     (pbuf_out_data_ready),
      .pbuf_out_data_data      (pbuf_out_data_data),
      .pbuf_out_data_keep      (pbuf_out_data_keep),
      .pbuf_out_data_last      (pbuf_out_data_last),
      .out_pbuf_free_valid     (out_pbuf_free_valid),
      .out_pbuf_free_ready     (out_pbuf_free_ready),
      .out_pbuf_free_handle    (out_pbuf_free_handle),
      .out_export_reserve_ready(out_export_reserve_ready),
      .export_out_reserve      (export_out_reserve),
      .out_cmd_reserve_ready   (out_cmd_reserve_ready),
      .cmd_out_reserve         (cmd_out_reserve),
      .exec_out_claim_valid    (exec_out_claim_valid),
      .exec_out_claim_channel  (exec_out_claim_channel),
      .out_exec_claim_grant    (out_exec_claim_grant),
      .exec_out_export_valid   (exec_out_export_valid),
      .exec_out_export         (exec_out_export),
      .exec_out_reserve_return (exec_out_reserve_return),
      .cmd_out_completion_valid(cmd_out_completion_valid),
      .cmd_out_completion_ready(cmd_out_completion_ready),
      .cmd_out_completion      (cmd_out_completion),
      .csr_ring_config         (csr_ring_config),
      .out_csr_ring_tail       (out_csr_ring_tail),
      .out_csr_ring_irq        (out_csr_ring_irq),
      .out_csr_counter_inc     (out_csr_counter_inc),
      .out_csr_host_write_error(out_csr_host_write_error),
      .m_host_awid             (m_host_awid),
      .m_host_awaddr           (m_host_awaddr),
      .m_host_awlen            (m_host_awlen),
      .m_host_awsize           (m_host_awsize),
      .m_host_awburst          (m_host_awburst),
      .m_host_awvalid          (out_host_awvalid),
      .m_host_awready          (m_host_awready & ports_open),
      .m_host_wdata            (m_host_wdata),
      .m_host_wstrb            (m_host_wstrb),
      .m_host_wlast            (m_host_wlast),
      .m_host_wvalid           (out_host_wvalid),
      .m_host_wready           (m_host_wready & ports_open),
      .m_host_bid              (m_host_bid),
      .m_host_bresp            (m_host_bresp),
      .m_host_bvalid           (m_host_bvalid & ports_open),
      .m_host_bready           (out_host_bready)
  );

  assign m_host_awvalid = out_host_awvalid & ports_open;
  assign m_host_wvalid  = out_host_wvalid & ports_open;
  assign m_host_bready  = out_host_bready & ports_open;

  // Ring write attributes
  assign m_host_awlock  = 1'b0;
  assign m_host_awcache = 4'b0011;
  assign m_host_awprot  = 3'b000;

endmodule
