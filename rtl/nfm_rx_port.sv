// =============================================================================
// nfm_rx_port.sv : one receive port, checks and cell writes
// =============================================================================

module nfm_rx_port
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
  import nfm_rx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             por_n,
    input  logic                             pbuf_ready,
    input  logic         [       DATA_W-1:0] mac_rx_tdata,
    input  logic         [       KEEP_W-1:0] mac_rx_tkeep,
    input  logic                             mac_rx_tlast,
    input  logic                             mac_rx_tuser,
    input  logic                             mac_rx_tvalid,
    output logic                             rx_mac_tready,
    input  logic         [       TIME_W-1:0] ptp_time,
    input  logic         [  FRAME_LEN_W-1:0] max_frame,
    output logic                             rx_pbuf_cell_request,
    output logic                             rx_pbuf_cell_open,
    input  logic                             pbuf_rx_cell_valid,
    input  logic         [       CELL_W-1:0] pbuf_rx_cell,
    output logic                             rx_pbuf_write_valid,
    output cell_write_t                      rx_pbuf_write,
    output logic                             rx_pbuf_link_valid,
    output cell_link_t                       rx_pbuf_link,
    output logic                             rx_pbuf_free_valid,
    output cell_free_t                       rx_pbuf_free,
    output logic                             window_write_valid,
    output logic         [WINDOW_BEAT_W-1:0] window_write_beat,
    output logic         [       DATA_W-1:0] window_write_data,
    output logic                             commit_valid,
    output frame_meta_t                      commit_meta,
    input  logic                             fifo_full,
    output port_counts_t                     port_counts
);

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic ready_rst_n;
  logic ready_q;
  logic beat_accept;

  // tready must fall at a clock edge, as the in-frame flag sees it. pbuf_ready
  // drops asynchronously with rst_n, so it is synchronized, and the flops are
  // cleared only while por_n and rst_n are both asserted, as at power-up.
  // Beats taken in the two or three cycles before tready falls reach the flag
  // alone, because the pipeline below is already in reset.
  assign ready_rst_n = por_n || rst_n;

  nfm_sync u_ready_sync (
      .clk     (clk),
      .rst_n   (ready_rst_n),
      .async_in(pbuf_ready),
      .sync_out(ready_q)
  );

  assign rx_mac_tready = ready_q;
  assign beat_accept   = mac_rx_tvalid && ready_q;

  // The wire-side frame flag survives rst_n, and the frame flag of the
  // pipeline does not. A beat seen while only the first is set belongs to a
  // frame that was cut by reset and is discarded up to its tlast.
  logic in_frame_q;
  logic frame_open_q;
  logic beat_discard;

  assign beat_discard = in_frame_q && !frame_open_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      in_frame_q <= 1'b0;
    end else if (beat_accept) begin
      in_frame_q <= !mac_rx_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (beat_accept && !beat_discard) begin
      frame_open_q <= !mac_rx_tlast;
    end
  end

  logic              beat_valid_s1;
  logic              beat_first_s1;
  logic              beat_discard_s1;
  logic              beat_last_s1;
  logic              beat_error_s1;
  logic [DATA_W-1:0] beat_data_s1;
  logic [KEEP_W-1:0] beat_keep_s1;
  logic [TIME_W-1:0] beat_time_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      beat_first_s1   <= !frame_open_q && !beat_discard;
      beat_discard_s1 <= beat_discard;
      beat_last_s1    <= mac_rx_tlast;
      beat_error_s1   <= mac_rx_tuser;
      beat_data_s1    <= mac_rx_tdata;
      beat_keep_s1    <= mac_rx_tkeep;
      beat_time_s1    <= ptp_time;
    end
  end

  // ===========================================================================
  // Beat checks and length
  // ===========================================================================

  logic            keep_full_s1;
  logic            keep_contiguous_s1;
  logic            keep_bad_s1;
  logic [LANE_W:0] keep_count_s1;
  logic [LANE_W:0] beat_bytes_s1;
  logic [LANE_W:0] count_tree         [LANE_W+1][KEEP_W];

  assign keep_full_s1 = &beat_keep_s1;
  // Contiguous from bit 0: every set lane has its lower neighbour set
  assign keep_contiguous_s1 = beat_keep_s1[0] &&
      (&(~beat_keep_s1[KEEP_W-1:1] | beat_keep_s1[KEEP_W-2:0]));
  assign keep_bad_s1 = beat_last_s1 ? !keep_contiguous_s1 : !keep_full_s1;

  // Byte count of the last beat as an adder tree
  always_comb begin
    count_tree = '{default: '{default: '0}};
    for (int lane = 0; lane < KEEP_W; lane++) begin
      count_tree[0][lane] = (LANE_W + 1)'(beat_keep_s1[lane]);
    end
    for (int level = 1; level <= LANE_W; level++) begin
      for (int node = 0; node < (KEEP_W >> level); node++) begin
        count_tree[level][node] = count_tree[level-1][2*node] + count_tree[level-1][2*node+1];
      end
    end
  end

  assign keep_count_s1 = count_tree[LANE_W][0];
  assign beat_bytes_s1 = beat_last_s1 ? keep_count_s1 : (LANE_W + 1)'(BEAT_BYTES);

  // Frame position as seen by this stage
  logic [    LENGTH_W-1:0] length_q;
  logic [FRAME_BEAT_W-1:0] frame_beat_q;
  logic [ FRAME_LEN_W-1:0] frame_max_flip_q;
  logic [ FRAME_LEN_W-1:0] frame_max;
  logic [    LENGTH_W-1:0] length_before_s1;
  logic [    LENGTH_W-1:0] length_after_s1;
  logic [FRAME_BEAT_W-1:0] frame_beat_s1;
  logic [ FRAME_LEN_W-1:0] frame_max_s1;
  logic                    too_long_s1;

  // The limit is held XOR-ed with MAX_FRAME_RESET, so that its flops reset to
  // 0. An asynchronous set misses removal at WC against the reset port budget.
  assign frame_max = frame_max_flip_q ^ MAX_FRAME_RESET;

  assign length_before_s1 = beat_first_s1 ? '0 : length_q;
  assign frame_beat_s1 = beat_first_s1 ? '0 : frame_beat_q;
  assign frame_max_s1 = beat_first_s1 ? max_frame : frame_max;
  assign too_long_s1 = !beat_first_s1 && (length_q > {1'b0, frame_max});

  // The length saturates once it passes the largest setting, so it stays oversize.
  assign length_after_s1 = length_before_s1[LENGTH_W-1] ? length_before_s1 :
      length_before_s1 + LENGTH_W'(beat_bytes_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q         <= '0;
      frame_beat_q     <= '0;
      frame_max_flip_q <= '0;
    end else if (beat_valid_s1 && !beat_discard_s1) begin
      length_q         <= length_after_s1;
      frame_beat_q     <= (frame_beat_s1 == '1) ? frame_beat_s1 : frame_beat_s1 + 1'b1;
      frame_max_flip_q <= frame_max_s1 ^ MAX_FRAME_RESET;
    end
  end

  // ===========================================================================
  // Cell request
  // ===========================================================================

  // A cell is asked for one cycle ahead of the beat that opens it. A frame
  // that has passed its maximum or missed a cell asks for no more.
  logic frame_no_cell_q;

  assign rx_pbuf_cell_request = beat_valid_s1 && !beat_discard_s1 &&
      (frame_beat_s1[WINDOW_BEAT_W-1:0] == '0) &&
      (beat_first_s1 || (!too_long_s1 && !frame_no_cell_q));

  // ===========================================================================
  // Write stage
  // ===========================================================================

  logic                    beat_valid_s2;
  logic                    beat_first_s2;
  logic                    beat_discard_s2;
  logic                    beat_last_s2;
  logic                    beat_error_s2;
  logic                    beat_keep_bad_s2;
  logic                    cell_request_s2;
  logic [      DATA_W-1:0] beat_data_s2;
  logic [      TIME_W-1:0] beat_time_s2;
  logic [    LENGTH_W-1:0] length_s2;
  logic [FRAME_BEAT_W-1:0] frame_beat_s2;
  logic [ FRAME_LEN_W-1:0] frame_max_s2;
  logic [      DATA_W-1:0] masked_data_s1;

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      masked_data_s1[8*lane+:8] = beat_keep_s1[lane] ? beat_data_s1[8*lane+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2   <= 1'b0;
      cell_request_s2 <= 1'b0;
    end else begin
      beat_valid_s2   <= beat_valid_s1;
      cell_request_s2 <= rx_pbuf_cell_request;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      beat_first_s2    <= beat_first_s1;
      beat_discard_s2  <= beat_discard_s1;
      beat_last_s2     <= beat_last_s1;
      beat_error_s2    <= beat_error_s1;
      beat_keep_bad_s2 <= keep_bad_s1;
      beat_data_s2     <= masked_data_s1;
      beat_time_s2     <= beat_time_s1;
      length_s2        <= length_after_s1;
      frame_beat_s2    <= frame_beat_s1;
      frame_max_s2     <= frame_max_s1;
    end
  end

  // ===========================================================================
  // Cell chain
  // ===========================================================================

  typedef enum logic [1:0] {
    CELLS_NONE = 2'd0,
    CELLS_ONE  = 2'd1,
    CELLS_MORE = 2'd2
  } cell_count_e;

  logic                     cell_open_q;
  logic        [CELL_W-1:0] current_cell_q;
  logic        [CELL_W-1:0] first_cell_q;
  cell_count_e              cell_count_q;
  logic                     cell_take;
  logic                     cell_missed;
  logic                     beat_write;
  logic                     beat_end;
  logic        [CELL_W-1:0] end_first_cell;
  cell_count_e              end_cell_count;

  assign cell_take                = beat_valid_s2 && cell_request_s2 && pbuf_rx_cell_valid;
  assign cell_missed              = beat_valid_s2 && cell_request_s2 && !pbuf_rx_cell_valid;
  assign beat_write               = beat_valid_s2 && !beat_discard_s2 && (cell_take || cell_open_q);
  assign beat_end                 = beat_valid_s2 && beat_last_s2;

  assign rx_pbuf_write_valid      = beat_write;
  assign rx_pbuf_write.cell_index = cell_take ? pbuf_rx_cell : current_cell_q;
  assign rx_pbuf_write.beat       = frame_beat_s2[BEAT_W-1:0];
  assign rx_pbuf_write.data       = beat_data_s2;

  assign rx_pbuf_link_valid       = cell_take && !beat_first_s2;
  assign rx_pbuf_link.cell_index  = current_cell_q;
  assign rx_pbuf_link.next        = pbuf_rx_cell;
  assign rx_pbuf_cell_open        = cell_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_open_q <= 1'b0;
    end else if (beat_valid_s2) begin
      cell_open_q <= beat_write && (frame_beat_s2[BEAT_W-1:0] != '1) && !beat_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_take) begin
      current_cell_q <= pbuf_rx_cell;
    end
    if (cell_take && beat_first_s2) begin
      first_cell_q <= pbuf_rx_cell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_count_q <= CELLS_NONE;
    end else if (beat_valid_s2 && !beat_discard_s2) begin
      cell_count_q <= end_cell_count;
    end
  end

  assign end_first_cell = beat_first_s2 ? pbuf_rx_cell : first_cell_q;

  always_comb begin
    if (beat_first_s2) begin
      end_cell_count = cell_take ? CELLS_ONE : CELLS_NONE;
    end else if (cell_take) begin
      end_cell_count = CELLS_MORE;
    end else begin
      end_cell_count = cell_count_q;
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic              keep_bad_q;
  logic [TIME_W-1:0] frame_time_q;
  logic              end_keep_bad;
  logic              end_no_cell;
  logic [TIME_W-1:0] end_time;

  assign end_keep_bad = beat_keep_bad_s2 || (!beat_first_s2 && keep_bad_q);
  assign end_no_cell  = cell_missed || (!beat_first_s2 && frame_no_cell_q);
  assign end_time     = beat_first_s2 ? beat_time_s2 : frame_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_bad_q      <= 1'b0;
      frame_no_cell_q <= 1'b0;
    end else if (beat_valid_s2 && !beat_discard_s2) begin
      keep_bad_q      <= end_keep_bad;
      frame_no_cell_q <= end_no_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s2 && beat_first_s2) begin
      frame_time_q <= beat_time_s2;
    end
  end

  // ===========================================================================
  // Window capture
  // ===========================================================================

  assign window_write_valid = beat_valid_s2 && !beat_discard_s2 &&
      (frame_beat_s2 < FRAME_BEAT_W'(WINDOW_BEATS));
  assign window_write_beat = frame_beat_s2[WINDOW_BEAT_W-1:0];
  assign window_write_data = beat_data_s2;

  // ===========================================================================
  // Fate
  // ===========================================================================

  // Causes are ranked: MAC error, tkeep, runt, oversize, no cell, full FIFO.
  logic         is_runt;
  logic         is_oversize;
  logic         frame_accept;
  port_counts_t fate;

  assign is_runt     = length_s2 < LENGTH_W'(MIN_FRAME_BYTES);
  assign is_oversize = length_s2 > {1'b0, frame_max_s2};

  always_comb begin
    fate         = '0;
    frame_accept = 1'b0;
    if (beat_end) begin
      fate.rx_frames = 1'b1;
      if (beat_discard_s2) begin
        fate.err_reset_cut = 1'b1;
      end else if (beat_error_s2) begin
        fate.err_mac = 1'b1;
      end else if (end_keep_bad) begin
        fate.err_keep = 1'b1;
      end else if (is_runt) begin
        fate.err_runt = 1'b1;
      end else if (is_oversize) begin
        fate.err_oversize = 1'b1;
      end else if (end_no_cell) begin
        fate.overload_no_cell = 1'b1;
      end else if (fifo_full) begin
        fate.overload_fifo = 1'b1;
      end else begin
        frame_accept = 1'b1;
      end
    end
  end

  assign commit_valid          = frame_accept;
  assign commit_meta.timestamp = end_time;
  assign commit_meta.frame_len = length_s2[FRAME_LEN_W-1:0];
  assign commit_meta.handle    = end_first_cell;

  // ===========================================================================
  // Drop frees and counters
  // ===========================================================================

  logic         free_valid_q;
  cell_free_t   free_q;
  port_counts_t counts_q;
  logic         drop_with_cells;

  assign drop_with_cells = beat_end && !beat_discard_s2 && !frame_accept &&
      (end_cell_count != CELLS_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      counts_q     <= '0;
    end else begin
      free_valid_q <= drop_with_cells;
      counts_q     <= fate;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_with_cells) begin
      free_q <= '{handle: end_first_cell, single: end_cell_count == CELLS_ONE};
    end
  end

  assign rx_pbuf_free_valid = free_valid_q;
  assign rx_pbuf_free       = free_q;
  assign port_counts        = counts_q;

endmodule
