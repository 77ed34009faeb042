// =============================================================================
// nfm_rx_checker.sv : ingress assertions
// =============================================================================

module nfm_rx_checker
  import nfm_pkg::*;
  import nfm_rx_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                por_n,
    input logic                                pbuf_ready,
    input logic                                rx_mac0_tready,
    input logic                                rx_mac1_tready,
    input logic           [     NFM_PORTS-1:0] mac_tvalid,
    input logic           [     NFM_PORTS-1:0] mac_tready,
    input logic           [     NFM_PORTS-1:0] rx_pbuf_cell_request,
    input logic           [     NFM_PORTS-1:0] rx_pbuf_write_valid,
    input logic           [     NFM_PORTS-1:0] rx_pbuf_link_valid,
    input logic           [     NFM_PORTS-1:0] rx_pbuf_free_valid,
    input logic           [     NFM_PORTS-1:0] window_write_valid,
    input logic                                rx_parse_valid,
    input logic                                rx_parse_ready,
    input desc_t                               rx_parse_desc,
    input logic                                rx_csr_commit_inserted,
    input logic                                cmd_rx_mark_request,
    input mark_sequence_t                      cmd_rx_mark_sequence,
    input logic                                mark_load,
    input logic                                mark_ready,
    input logic                                merge_load,
    input logic           [MARK_PENDING_W-1:0] pending_count_q,
    input mark_pending_t                       pending_head,
    input logic           [     NFM_PORTS-1:0] commit_valid,
    input logic           [     NFM_PORTS-1:0] fifo_full,
    input logic           [     NFM_PORTS-1:0] head_valid,
    input logic           [     NFM_PORTS-1:0] head_pop,
    input port_counts_t   [     NFM_PORTS-1:0] port_counts
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam port_counts_t FRAME_ONLY = '{rx_frames: 1'b1, default: 1'b0};

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_parse_held :
  assert property (rx_parse_valid && !rx_parse_ready |=> rx_parse_valid && $stable(rx_parse_desc));

  a_ready_after_buffer :
  assert property (rx_mac0_tready || rx_mac1_tready |-> pbuf_ready);

  a_ports_ready_together :
  assert property (rx_mac0_tready == rx_mac1_tready);

  // ===========================================================================
  // Receive ready at a reset
  // ===========================================================================

  // These hold across an rst_n assertion, so only the power-up reset of the
  // ready chain disables them.
  logic ready_rst_n;

  assign ready_rst_n = por_n || rst_n;

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_reset_beat
    logic       beat_in_reset;
    logic [2:0] reset_beat_q;

    assign beat_in_reset = !rst_n && mac_tvalid[port] && mac_tready[port];

    // Beat taken in reset, one, two and three edges ago
    always_ff @(posedge clk or negedge ready_rst_n) begin
      if (!ready_rst_n) begin
        reset_beat_q <= '0;
      end else begin
        reset_beat_q <= {reset_beat_q[1:0], beat_in_reset};
      end
    end

    a_ready_synchronized :
    assert property (disable iff (!ready_rst_n) mac_tready[port] == $past(pbuf_ready, 2));

    a_reset_beat_no_cell :
    assert property (disable iff (!ready_rst_n) reset_beat_q[0] |-> !rx_pbuf_cell_request[port]);

    a_reset_beat_no_write :
    assert property (disable iff (!ready_rst_n) reset_beat_q[1] |->
                     !rx_pbuf_write_valid[port] && !rx_pbuf_link_valid[port] &&
                     !window_write_valid[port] && !commit_valid[port]);

    a_reset_beat_no_fate :
    assert property (disable iff (!ready_rst_n) reset_beat_q[2] |->
                     !rx_pbuf_free_valid[port] && port_counts[port] == '0);
  end

  // ===========================================================================
  // Markers
  // ===========================================================================

  a_marker_shown :
  assert property (rx_csr_commit_inserted |-> rx_parse_valid && rx_parse_desc.marker);

  // ===========================================================================
  // Rule marks
  // ===========================================================================

  mark_sequence_t request_last_q;
  mark_sequence_t mark_last_q;
  logic           mark_out;

  assign mark_out = rx_parse_valid && rx_parse_ready && rx_parse_desc.rule_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_last_q <= '0;
      mark_last_q    <= '0;
    end else begin
      if (cmd_rx_mark_request) begin
        request_last_q <= cmd_rx_mark_sequence;
      end
      if (mark_out) begin
        mark_last_q <= rx_parse_desc.mark_sequence;
      end
    end
  end

  a_request_sequence :
  assert property (cmd_rx_mark_request |-> cmd_rx_mark_sequence == request_last_q + 1'b1);

  a_rule_mark_is_marker :
  assert property (rx_parse_valid && rx_parse_desc.rule_mark |-> rx_parse_desc.marker);

  a_rule_mark_shown :
  assert property (mark_load |=> rx_parse_valid && rx_parse_desc.rule_mark &&
                   rx_parse_desc.mark_sequence == $past(
      pending_head.mark_sequence
  ));

  a_rule_mark_holds_frames :
  assert property (mark_ready && merge_load |-> head_pop == '0);

  a_rule_mark_rising :
  assert property (mark_out |-> $signed(rx_parse_desc.mark_sequence - mark_last_q) > 0);

  a_rule_mark_requested :
  assert property (mark_out |-> $signed(request_last_q - rx_parse_desc.mark_sequence) >= 0);

  a_pending_bound :
  assert property (pending_count_q <= MARK_PENDING_W'(MARK_PENDING));

  // ===========================================================================
  // FIFOs and fates
  // ===========================================================================

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_port
    a_no_commit_when_full :
    assert property (commit_valid[port] |-> !fifo_full[port]);

    a_pop_valid :
    assert property (head_pop[port] |-> head_valid[port]);

    a_one_fate :
    assert property ($onehot0(
        {
          port_counts[port].err_mac,
          port_counts[port].err_runt,
          port_counts[port].err_oversize,
          port_counts[port].err_keep,
          port_counts[port].err_reset_cut,
          port_counts[port].overload_no_cell,
          port_counts[port].overload_fifo
        }
    ));

    a_fate_counted :
    assert property (port_counts[port] != '0 |-> port_counts[port].rx_frames);

    a_commit_counted :
    assert property (commit_valid[port] |=> port_counts[port] == FRAME_ONLY);
  end

endmodule

bind nfm_rx nfm_rx_checker u_nfm_rx_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .por_n                 (por_n),
    .pbuf_ready            (pbuf_ready),
    .rx_mac0_tready        (rx_mac0_tready),
    .rx_mac1_tready        (rx_mac1_tready),
    .mac_tvalid            (mac_tvalid),
    .mac_tready            (mac_tready),
    .rx_pbuf_cell_request  (rx_pbuf_cell_request),
    .rx_pbuf_write_valid   (rx_pbuf_write_valid),
    .rx_pbuf_link_valid    (rx_pbuf_link_valid),
    .rx_pbuf_free_valid    (rx_pbuf_free_valid),
    .window_write_valid    (window_write_valid),
    .rx_parse_valid        (rx_parse_valid),
    .rx_parse_ready        (rx_parse_ready),
    .rx_parse_desc         (rx_parse_desc),
    .rx_csr_commit_inserted(rx_csr_commit_inserted),
    .cmd_rx_mark_request   (cmd_rx_mark_request),
    .cmd_rx_mark_sequence  (cmd_rx_mark_sequence),
    .mark_load             (mark_load),
    .mark_ready            (mark_ready),
    .merge_load            (merge_load),
    .pending_count_q       (pending_count_q),
    .pending_head          (pending_q[0]),
    .commit_valid          (commit_valid),
    .fifo_full             (fifo_full),
    .head_valid            (head_valid),
    .head_pop              (head_pop),
    .port_counts           (port_counts)
);
