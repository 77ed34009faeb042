// =============================================================================
// nfm_rx_checker.sv : ingress assertions
// =============================================================================

module nfm_rx_checker
  import nfm_pkg::*;
  import nfm_rx_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pbuf_ready,
    input logic                         rx_mac0_tready,
    input logic                         rx_mac1_tready,
    input logic                         rx_parse_valid,
    input logic                         rx_parse_ready,
    input desc_t                        rx_parse_desc,
    input logic                         rx_csr_commit_inserted,
    input logic         [NFM_PORTS-1:0] commit_valid,
    input logic         [NFM_PORTS-1:0] fifo_full,
    input logic         [NFM_PORTS-1:0] head_valid,
    input logic         [NFM_PORTS-1:0] head_pop,
    input port_counts_t [NFM_PORTS-1:0] port_counts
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
  // Markers
  // ===========================================================================

  a_marker_shown :
  assert property (rx_csr_commit_inserted |-> rx_parse_valid && rx_parse_desc.marker);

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
    .pbuf_ready            (pbuf_ready),
    .rx_mac0_tready        (rx_mac0_tready),
    .rx_mac1_tready        (rx_mac1_tready),
    .rx_parse_valid        (rx_parse_valid),
    .rx_parse_ready        (rx_parse_ready),
    .rx_parse_desc         (rx_parse_desc),
    .rx_csr_commit_inserted(rx_csr_commit_inserted),
    .commit_valid          (commit_valid),
    .fifo_full             (fifo_full),
    .head_valid            (head_valid),
    .head_pop              (head_pop),
    .port_counts           (port_counts)
);
