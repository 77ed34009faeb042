// =============================================================================
// nfm_rx_desc_fifo.sv : per-port descriptor FIFO
// =============================================================================

module nfm_rx_desc_fifo
  import nfm_pkg::*;
  import nfm_rx_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            window_write_valid,
    input  logic        [WINDOW_BEAT_W-1:0] window_write_beat,
    input  logic        [       DATA_W-1:0] window_write_data,
    input  logic                            commit_valid,
    input  frame_meta_t                     commit_meta,
    output logic                            fifo_full,
    output logic                            head_valid,
    input  logic                            head_pop,
    output frame_meta_t                     head_meta,
    output logic        [     WINDOW_W-1:0] head_window
);

  // ===========================================================================
  // Pointers
  // ===========================================================================

  // The slot at the write pointer collects the window of the frame in flight,
  // so at most DESC_SLOTS - 1 entries wait in the RAM. The head entry sits in
  // the RAM output register, which keeps it while its slot is written again.
  logic [DESC_SLOT_W-1:0] write_pointer_q;
  logic [DESC_SLOT_W-1:0] read_pointer_q;
  logic [  DESC_SLOT_W:0] stored_count_q;
  logic                   head_valid_q;
  logic                   head_needed;
  logic                   head_fill;

  assign fifo_full   = stored_count_q == (DESC_SLOT_W + 1)'(DESC_SLOTS - 1);
  assign head_needed = !head_valid_q || head_pop;
  assign head_fill   = head_needed && (stored_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (commit_valid) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (head_fill) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (commit_valid || head_fill) begin
      stored_count_q <= stored_count_q + (DESC_SLOT_W + 1)'(commit_valid)
          - (DESC_SLOT_W + 1)'(head_fill);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_needed) begin
      head_valid_q <= head_fill;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [WINDOW_BEATS-1:0][DATA_W-1:0] window_read_data;

  for (genvar beat = 0; beat < WINDOW_BEATS; beat++) begin : g_window
    nfm_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(DESC_SLOTS)
    ) u_window_ram (
        .clk          (clk),
        .write_enable (window_write_valid && (window_write_beat == WINDOW_BEAT_W'(beat))),
        .write_address(write_pointer_q),
        .write_data   (window_write_data),
        .read_enable  (head_fill),
        .read_address (read_pointer_q),
        .read_data    (window_read_data[beat])
    );
  end

  nfm_ram_1r1w #(
      .WIDTH($bits(frame_meta_t)),
      .DEPTH(DESC_SLOTS)
  ) u_meta_ram (
      .clk          (clk),
      .write_enable (commit_valid),
      .write_address(write_pointer_q),
      .write_data   (commit_meta),
      .read_enable  (head_fill),
      .read_address (read_pointer_q),
      .read_data    (head_meta)
  );

  // ===========================================================================
  // Head
  // ===========================================================================

  // Window beats past the end of the frame hold an older frame, so they are
  // returned as zero.
  always_comb begin
    for (int beat = 0; beat < WINDOW_BEATS; beat++) begin
      head_window[beat*DATA_W+:DATA_W] =
          (head_meta.frame_len > FRAME_LEN_W'(beat * BEAT_BYTES)) ? window_read_data[beat] : '0;
    end
  end

  assign head_valid = head_valid_q;

endmodule
