// =============================================================================
// nfm_rx.sv : two-port ingress and descriptor merge
// =============================================================================

module nfm_rx
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
  import nfm_rx_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         por_n,
    input  logic           [     DATA_W-1:0]             mac0_rx_tdata,
    input  logic           [     KEEP_W-1:0]             mac0_rx_tkeep,
    input  logic                                         mac0_rx_tlast,
    input  logic                                         mac0_rx_tuser,
    input  logic                                         mac0_rx_tvalid,
    output logic                                         rx_mac0_tready,
    input  logic           [     DATA_W-1:0]             mac1_rx_tdata,
    input  logic           [     KEEP_W-1:0]             mac1_rx_tkeep,
    input  logic                                         mac1_rx_tlast,
    input  logic                                         mac1_rx_tuser,
    input  logic                                         mac1_rx_tvalid,
    output logic                                         rx_mac1_tready,
    input  logic           [     TIME_W-1:0]             ptp_time,
    input  logic           [FRAME_LEN_W-1:0]             csr_rx_max_frame,
    input  logic                                         csr_rx_commit_request,
    output logic                                         rx_csr_commit_inserted,
    input  logic                                         cmd_rx_mark_request,
    input  mark_sequence_t                               cmd_rx_mark_sequence,
    output logic                                         rx_parse_valid,
    input  logic                                         rx_parse_ready,
    output desc_t                                        rx_parse_desc,
    output logic           [   COUNTERS-1:0]             rx_csr_counter_inc,
    output logic                                         rx_csr_ready,
    input  logic                                         pbuf_ready,
    output logic           [  NFM_PORTS-1:0]             rx_pbuf_cell_request,
    output logic           [  NFM_PORTS-1:0]             rx_pbuf_cell_open,
    input  logic           [  NFM_PORTS-1:0]             pbuf_rx_cell_valid,
    input  logic           [  NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell,
    output logic           [  NFM_PORTS-1:0]             rx_pbuf_write_valid,
    output cell_write_t    [  NFM_PORTS-1:0]             rx_pbuf_write,
    output logic           [  NFM_PORTS-1:0]             rx_pbuf_link_valid,
    output cell_link_t     [  NFM_PORTS-1:0]             rx_pbuf_link,
    output logic           [  NFM_PORTS-1:0]             rx_pbuf_free_valid,
    output cell_free_t     [  NFM_PORTS-1:0]             rx_pbuf_free
);

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic         [  NFM_PORTS-1:0][       DATA_W-1:0] mac_tdata;
  logic         [  NFM_PORTS-1:0][       KEEP_W-1:0] mac_tkeep;
  logic         [  NFM_PORTS-1:0]                    mac_tlast;
  logic         [  NFM_PORTS-1:0]                    mac_tuser;
  logic         [  NFM_PORTS-1:0]                    mac_tvalid;
  logic         [  NFM_PORTS-1:0]                    mac_tready;
  logic         [  NFM_PORTS-1:0]                    window_write_valid;
  logic         [  NFM_PORTS-1:0][WINDOW_BEAT_W-1:0] window_write_beat;
  logic         [  NFM_PORTS-1:0][       DATA_W-1:0] window_write_data;
  logic         [  NFM_PORTS-1:0]                    commit_valid;
  frame_meta_t  [  NFM_PORTS-1:0]                    commit_meta;
  logic         [  NFM_PORTS-1:0]                    fifo_full;
  logic         [  NFM_PORTS-1:0]                    head_valid;
  logic         [  NFM_PORTS-1:0]                    head_pop;
  frame_meta_t  [  NFM_PORTS-1:0]                    head_meta;
  logic         [  NFM_PORTS-1:0][     WINDOW_W-1:0] head_window;
  port_counts_t [  NFM_PORTS-1:0]                    port_counts;
  logic         [FRAME_LEN_W-1:0]                    max_frame_flip_q;
  logic         [FRAME_LEN_W-1:0]                    max_frame;

  assign mac_tdata      = {mac1_rx_tdata, mac0_rx_tdata};
  assign mac_tkeep      = {mac1_rx_tkeep, mac0_rx_tkeep};
  assign mac_tlast      = {mac1_rx_tlast, mac0_rx_tlast};
  assign mac_tuser      = {mac1_rx_tuser, mac0_rx_tuser};
  assign mac_tvalid     = {mac1_rx_tvalid, mac0_rx_tvalid};
  assign rx_mac0_tready = mac_tready[0];
  assign rx_mac1_tready = mac_tready[1];
  assign rx_csr_ready   = mac_tready[0] && pbuf_ready;

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_port
    nfm_rx_port u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .por_n               (por_n),
        .pbuf_ready          (pbuf_ready),
        .mac_rx_tdata        (mac_tdata[port]),
        .mac_rx_tkeep        (mac_tkeep[port]),
        .mac_rx_tlast        (mac_tlast[port]),
        .mac_rx_tuser        (mac_tuser[port]),
        .mac_rx_tvalid       (mac_tvalid[port]),
        .rx_mac_tready       (mac_tready[port]),
        .ptp_time            (ptp_time),
        .max_frame           (max_frame),
        .rx_pbuf_cell_request(rx_pbuf_cell_request[port]),
        .rx_pbuf_cell_open   (rx_pbuf_cell_open[port]),
        .pbuf_rx_cell_valid  (pbuf_rx_cell_valid[port]),
        .pbuf_rx_cell        (pbuf_rx_cell[port]),
        .rx_pbuf_write_valid (rx_pbuf_write_valid[port]),
        .rx_pbuf_write       (rx_pbuf_write[port]),
        .rx_pbuf_link_valid  (rx_pbuf_link_valid[port]),
        .rx_pbuf_link        (rx_pbuf_link[port]),
        .rx_pbuf_free_valid  (rx_pbuf_free_valid[port]),
        .rx_pbuf_free        (rx_pbuf_free[port]),
        .window_write_valid  (window_write_valid[port]),
        .window_write_beat   (window_write_beat[port]),
        .window_write_data   (window_write_data[port]),
        .commit_valid        (commit_valid[port]),
        .commit_meta         (commit_meta[port]),
        .fifo_full           (fifo_full[port]),
        .port_counts         (port_counts[port])
    );

    nfm_rx_desc_fifo u_fifo (
        .clk               (clk),
        .rst_n             (rst_n),
        .window_write_valid(window_write_valid[port]),
        .window_write_beat (window_write_beat[port]),
        .window_write_data (window_write_data[port]),
        .commit_valid      (commit_valid[port]),
        .commit_meta       (commit_meta[port]),
        .fifo_full         (fifo_full[port]),
        .head_valid        (head_valid[port]),
        .head_pop          (head_pop[port]),
        .head_meta         (head_meta[port]),
        .head_window       (head_window[port])
    );
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    rx_csr_counter_inc = '0;
    for (int port = 0; port < NFM_PORTS; port++) begin
      rx_csr_counter_inc[CNT_RX_FRAMES+port]        = port_counts[port].rx_frames;
      rx_csr_counter_inc[CNT_ERR_MAC+port]          = port_counts[port].err_mac;
      rx_csr_counter_inc[CNT_ERR_RUNT+port]         = port_counts[port].err_runt;
      rx_csr_counter_inc[CNT_ERR_OVERSIZE+port]     = port_counts[port].err_oversize;
      rx_csr_counter_inc[CNT_ERR_KEEP+port]         = port_counts[port].err_keep;
      rx_csr_counter_inc[CNT_ERR_RESET_CUT+port]    = port_counts[port].err_reset_cut;
      rx_csr_counter_inc[CNT_OVERLOAD_NO_CELL+port] = port_counts[port].overload_no_cell;
      rx_csr_counter_inc[CNT_OVERLOAD_FIFO+port]    = port_counts[port].overload_fifo;
    end
    rx_csr_counter_inc[CNT_COMMITS] = rx_csr_commit_inserted;
  end

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic                                                   commit_pending_q;
  logic                                                   next_port_q;
  logic                                                   parse_valid_q;
  desc_t                                                  parse_desc_q;
  logic                                                   inserted_q;
  logic                                                   merge_load;
  logic                                                   marker_load;
  logic                                                   frame_load;
  logic                                                   pick_valid;
  logic                                                   pick_port;
  desc_t                                                  pick_desc;

  // ===========================================================================
  // Rule marks
  // ===========================================================================

  // A frame whose last beat is taken in the request cycle reaches its FIFO two
  // cycles later, so the frame counts are sampled three cycles after the
  // request.
  logic           [    MARK_DELAY-1:0]                    request_delay_q;
  mark_sequence_t [    MARK_DELAY-1:0]                    sequence_delay_q;
  logic           [     NFM_PORTS-1:0][FRAME_COUNT_W-1:0] commit_count_q;
  logic           [     NFM_PORTS-1:0][FRAME_COUNT_W-1:0] pop_count_q;
  mark_pending_t  [  MARK_PENDING-1:0]                    pending_q;
  mark_pending_t  [  MARK_PENDING-1:0]                    pending_next;
  logic           [MARK_PENDING_W-1:0]                    pending_count_q;
  logic           [MARK_PENDING_W-1:0]                    pending_count_next;
  logic           [MARK_PENDING_W-1:0]                    pending_kept;
  logic           [     NFM_PORTS-1:0]                    port_passed;
  logic                                                   mark_take;
  logic                                                   mark_ready;
  logic                                                   mark_load;
  mark_pending_t                                          mark_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_delay_q <= '0;
    end else begin
      request_delay_q <= {request_delay_q[MARK_DELAY-2:0], cmd_rx_mark_request};
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_rx_mark_request) begin
      sequence_delay_q[0] <= cmd_rx_mark_sequence;
    end
    for (int stage = 1; stage < MARK_DELAY; stage++) begin
      if (request_delay_q[stage-1]) begin
        sequence_delay_q[stage] <= sequence_delay_q[stage-1];
      end
    end
  end

  // Frames into and out of each descriptor FIFO
  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_count_q[port] <= '0;
      end else if (commit_valid[port]) begin
        commit_count_q[port] <= commit_count_q[port] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pop_count_q[port] <= '0;
      end else if (head_pop[port]) begin
        pop_count_q[port] <= pop_count_q[port] + 1'b1;
      end
    end

    // Signed difference, never more than two FIFO depths apart
    logic [FRAME_COUNT_W-1:0] pop_lead;

    assign pop_lead          = pop_count_q[port] - pending_q[0].snapshot[port];
    assign port_passed[port] = !pop_lead[FRAME_COUNT_W-1];
  end

  // Pending snapshots, oldest first. A request that finds the queue full
  // moves the newest entry up to its own counts and sequence.
  assign mark_take              = request_delay_q[MARK_DELAY-1];
  assign mark_new.mark_sequence = sequence_delay_q[MARK_DELAY-1];
  assign mark_new.snapshot      = commit_count_q;
  assign mark_ready             = (pending_count_q != '0) && (&port_passed);
  assign mark_load              = merge_load && !commit_pending_q && mark_ready;

  always_comb begin
    pending_next = pending_q;
    pending_kept = pending_count_q;
    if (mark_load) begin
      for (int entry = 0; entry < MARK_PENDING - 1; entry++) begin
        pending_next[entry] = pending_q[entry+1];
      end
      pending_kept = pending_count_q - 1'b1;
    end
    pending_count_next = pending_kept;
    if (mark_take) begin
      if (pending_kept == MARK_PENDING_W'(MARK_PENDING)) begin
        pending_next[MARK_PENDING-1] = mark_new;
      end else begin
        pending_next[pending_kept] = mark_new;
        pending_count_next         = pending_kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (mark_load || mark_take) begin
      pending_count_q <= pending_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_load || mark_take) begin
      pending_q <= pending_next;
    end
  end

  // ===========================================================================
  // Merge
  // ===========================================================================

  // A pending commit marker goes out first, then a rule mark whose frames
  // have all left the FIFOs. Otherwise the ports alternate when both have a
  // descriptor.
  assign merge_load  = !parse_valid_q || rx_parse_ready;
  assign marker_load = merge_load && commit_pending_q;
  assign frame_load  = merge_load && !commit_pending_q && !mark_ready;

  always_comb begin
    pick_valid = 1'b0;
    pick_port  = 1'b0;
    if (head_valid[0] && head_valid[1]) begin
      pick_valid = 1'b1;
      pick_port  = next_port_q;
    end else if (head_valid[0] || head_valid[1]) begin
      pick_valid = 1'b1;
      pick_port  = head_valid[1];
    end
  end

  always_comb begin
    head_pop = '0;
    if (frame_load && pick_valid) begin
      head_pop[pick_port] = 1'b1;
    end
  end

  always_comb begin
    pick_desc = '0;
    if (commit_pending_q) begin
      pick_desc.marker = 1'b1;
    end else if (mark_ready) begin
      pick_desc.marker        = 1'b1;
      pick_desc.rule_mark     = 1'b1;
      pick_desc.mark_sequence = pending_q[0].mark_sequence;
    end else begin
      pick_desc.rx_port   = pick_port;
      pick_desc.timestamp = head_meta[pick_port].timestamp;
      pick_desc.frame_len = head_meta[pick_port].frame_len;
      pick_desc.handle    = head_meta[pick_port].handle;
      pick_desc.window    = head_window[pick_port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_valid_q <= 1'b0;
    end else if (merge_load) begin
      parse_valid_q <= commit_pending_q || mark_ready || pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load && (commit_pending_q || mark_ready || pick_valid)) begin
      parse_desc_q <= pick_desc;
    end
  end

  // Port to take when both heads are valid, port 0 first after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_port_q <= 1'b0;
    end else if (|head_pop) begin
      next_port_q <= !pick_port;
    end
  end

  // ===========================================================================
  // Settings commit
  // ===========================================================================

  // The maximum frame length taken here applies to frames whose first beat
  // arrives from the next cycle on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
      inserted_q       <= 1'b0;
    end else begin
      commit_pending_q <= (commit_pending_q && !marker_load) || csr_rx_commit_request;
      inserted_q       <= marker_load;
    end
  end

  // Held XOR-ed with MAX_FRAME_RESET, as in the ports, so that the flops
  // reset to 0.
  assign max_frame = max_frame_flip_q ^ MAX_FRAME_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_frame_flip_q <= '0;
    end else if (marker_load) begin
      max_frame_flip_q <= csr_rx_max_frame ^ MAX_FRAME_RESET;
    end
  end

  assign rx_parse_valid         = parse_valid_q;
  assign rx_parse_desc          = parse_desc_q;
  assign rx_csr_commit_inserted = inserted_q;

endmodule
