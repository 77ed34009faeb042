// =============================================================================
// nfm_pbuf.sv : cell-based packet buffer
// =============================================================================

module nfm_pbuf
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
#(
    parameter int unsigned CELL_COUNT = CELLS
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic        [  NFM_PORTS-1:0]             rx_pbuf_cell_request,
    input  logic        [  NFM_PORTS-1:0]             rx_pbuf_cell_open,
    output logic        [  NFM_PORTS-1:0]             pbuf_rx_cell_valid,
    output logic        [  NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell,
    input  logic        [  NFM_PORTS-1:0]             rx_pbuf_write_valid,
    input  cell_write_t [  NFM_PORTS-1:0]             rx_pbuf_write,
    input  logic        [  NFM_PORTS-1:0]             rx_pbuf_link_valid,
    input  cell_link_t  [  NFM_PORTS-1:0]             rx_pbuf_link,
    input  logic        [  NFM_PORTS-1:0]             rx_pbuf_free_valid,
    input  cell_free_t  [  NFM_PORTS-1:0]             rx_pbuf_free,
    input  logic                                      exact_pbuf_free_valid,
    output logic                                      exact_pbuf_free_ready,
    input  logic        [     CELL_W-1:0]             exact_pbuf_free_handle,
    input  logic                                      out_pbuf_free_valid,
    output logic                                      out_pbuf_free_ready,
    input  logic        [     CELL_W-1:0]             out_pbuf_free_handle,
    input  logic                                      out_pbuf_read_valid,
    output logic                                      out_pbuf_read_ready,
    input  logic        [     CELL_W-1:0]             out_pbuf_read_handle,
    input  logic        [FRAME_LEN_W-1:0]             out_pbuf_read_byte_count,
    output logic                                      pbuf_out_data_valid,
    input  logic                                      pbuf_out_data_ready,
    output logic        [     DATA_W-1:0]             pbuf_out_data_data,
    output logic        [     KEEP_W-1:0]             pbuf_out_data_keep,
    output logic                                      pbuf_out_data_last,
    output logic                                      pbuf_ready
);

  localparam int unsigned INDEX_W = $clog2(CELL_COUNT);
  localparam int unsigned SLOT_W = INDEX_W - BANK_W;
  localparam int unsigned BANK_CELLS = CELL_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = SLOT_W + BEAT_W;

  if (CELL_COUNT > CELLS || CELL_COUNT < 4 * BANKS || (CELL_COUNT & (CELL_COUNT - 1)) != 0) begin : g_size_check
    $error("CELL_COUNT must be a power of two from %0d to %0d", 4 * BANKS, CELLS);
  end

  // ===========================================================================
  // Initialization
  // ===========================================================================

  // The free lists need no fill pass, so the buffer is ready one cycle after reset.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pbuf_ready = ready_q;

  // No request is taken before the buffer is ready.
  logic read_valid_gated;
  logic read_ready_inner;
  logic exact_valid_gated;
  logic out_valid_gated;

  assign read_valid_gated    = out_pbuf_read_valid && ready_q;
  assign out_pbuf_read_ready = read_ready_inner && ready_q;
  assign exact_valid_gated   = exact_pbuf_free_valid && ready_q;
  assign out_valid_gated     = out_pbuf_free_valid && ready_q;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic [BANKS-1:0]             free_push_valid;
  logic [BANKS-1:0][SLOT_W-1:0] free_push_slot;

  nfm_pbuf_alloc #(
      .CELL_COUNT(CELL_COUNT)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rx_pbuf_cell_request(rx_pbuf_cell_request),
      .rx_pbuf_cell_open   (rx_pbuf_cell_open),
      .pbuf_rx_cell_valid  (pbuf_rx_cell_valid),
      .pbuf_rx_cell        (pbuf_rx_cell),
      .free_push_valid     (free_push_valid),
      .free_push_slot      (free_push_slot)
  );

  // ===========================================================================
  // Last-cell flags
  // ===========================================================================

  // A cell is marked last when it is handed to a port and cleared when a link
  // to the next cell is written. The flags are written before they are read.
  logic [CELL_COUNT-1:0] cell_last_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NFM_PORTS; port++) begin
      if (pbuf_rx_cell_valid[port]) begin
        cell_last_q[INDEX_W'(pbuf_rx_cell[port])] <= 1'b1;
      end
      if (rx_pbuf_link_valid[port]) begin
        cell_last_q[INDEX_W'(rx_pbuf_link[port].cell_index)] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Data banks and link RAM
  // ===========================================================================

  logic       [      BANKS-1:0]                  data_write_enable;
  logic       [      BANKS-1:0][BANK_ADDR_W-1:0] data_write_address;
  logic       [      BANKS-1:0][     DATA_W-1:0] data_write_data;
  logic       [      BANKS-1:0]                  data_read_enable;
  logic       [BANK_ADDR_W-1:0]                  data_read_address;
  logic       [      BANKS-1:0][     DATA_W-1:0] data_read_data;

  logic                                          link_write_enable;
  cell_link_t                                    link_write;
  logic                                          link_hold_valid_q;
  cell_link_t                                    link_hold_q;
  logic                                          walk_link_read_enable;
  logic       [    INDEX_W-1:0]                  walk_link_read_cell;
  logic                                          read_link_read_enable;
  logic       [    INDEX_W-1:0]                  read_link_read_cell;
  logic       [     CELL_W-1:0]                  link_read_data;
  logic                                          walk_link_blocked;

  // The ports never write one bank in the same cycle, so each bank takes the
  // write of the port that holds it.
  always_comb begin
    data_write_enable  = '0;
    data_write_address = '0;
    data_write_data    = '0;
    for (int port = 0; port < NFM_PORTS; port++) begin
      if (rx_pbuf_write_valid[port]) begin
        data_write_enable[cell_bank(rx_pbuf_write[port].cell_index)] = 1'b1;
        data_write_address[cell_bank(rx_pbuf_write[port].cell_index)] = {
            SLOT_W'(cell_slot(rx_pbuf_write[port].cell_index)), rx_pbuf_write[port].beat};
        data_write_data[cell_bank(rx_pbuf_write[port].cell_index)] = rx_pbuf_write[port].data;
      end
    end
  end

  // When both ports link in one cycle, port 1 is held and written in the
  // next. A port links once per cell, four beats apart, so the hold is always
  // empty again before either port links next.
  always_comb begin
    link_write_enable = 1'b1;
    link_write        = link_hold_q;
    if (!link_hold_valid_q) begin
      link_write_enable = |rx_pbuf_link_valid;
      link_write        = rx_pbuf_link_valid[0] ? rx_pbuf_link[0] : rx_pbuf_link[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_hold_valid_q <= 1'b0;
    end else begin
      link_hold_valid_q <= &rx_pbuf_link_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (&rx_pbuf_link_valid) begin
      link_hold_q <= rx_pbuf_link[1];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    nfm_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_CELLS * CELL_BEATS)
    ) u_data_ram (
        .clk          (clk),
        .write_enable (data_write_enable[bank]),
        .write_address(data_write_address[bank]),
        .write_data   (data_write_data[bank]),
        .read_enable  (data_read_enable[bank]),
        .read_address (data_read_address),
        .read_data    (data_read_data[bank])
    );
  end

  // One link RAM for every cell, so it is large enough for a macro. The
  // reader reads a link once per cell and goes first, and the walker waits.
  nfm_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(CELL_COUNT)
  ) u_link_ram (
      .clk          (clk),
      .write_enable (link_write_enable),
      .write_address(INDEX_W'(link_write.cell_index)),
      .write_data   (link_write.next),
      .read_enable  (read_link_read_enable || walk_link_read_enable),
      .read_address (read_link_read_enable ? read_link_read_cell : walk_link_read_cell),
      .read_data    (link_read_data)
  );

  // The walker also waits while a link is held, so it never reads a link
  // before the link is written.
  assign walk_link_blocked = read_link_read_enable || link_hold_valid_q;

  // ===========================================================================
  // Reader
  // ===========================================================================

  logic              read_free_valid;
  logic              read_free_ready;
  logic [CELL_W-1:0] read_free_handle;

  nfm_pbuf_read #(
      .CELL_COUNT(CELL_COUNT)
  ) u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .out_pbuf_read_valid     (read_valid_gated),
      .out_pbuf_read_ready     (read_ready_inner),
      .out_pbuf_read_handle    (out_pbuf_read_handle),
      .out_pbuf_read_byte_count(out_pbuf_read_byte_count),
      .pbuf_out_data_valid     (pbuf_out_data_valid),
      .pbuf_out_data_ready     (pbuf_out_data_ready),
      .pbuf_out_data_data      (pbuf_out_data_data),
      .pbuf_out_data_keep      (pbuf_out_data_keep),
      .pbuf_out_data_last      (pbuf_out_data_last),
      .data_read_enable        (data_read_enable),
      .data_read_address       (data_read_address),
      .data_read_data          (data_read_data),
      .link_read_enable        (read_link_read_enable),
      .link_read_cell          (read_link_read_cell),
      .link_read_data          (link_read_data),
      .read_free_valid         (read_free_valid),
      .read_free_ready         (read_free_ready),
      .read_free_handle        (read_free_handle)
  );

  // ===========================================================================
  // Frees
  // ===========================================================================

  nfm_pbuf_free #(
      .CELL_COUNT(CELL_COUNT)
  ) u_free (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rx_pbuf_free_valid    (rx_pbuf_free_valid),
      .rx_pbuf_free          (rx_pbuf_free),
      .exact_pbuf_free_valid (exact_valid_gated),
      .exact_pbuf_free_ready (exact_pbuf_free_ready),
      .exact_pbuf_free_handle(exact_pbuf_free_handle),
      .out_pbuf_free_valid   (out_valid_gated),
      .out_pbuf_free_ready   (out_pbuf_free_ready),
      .out_pbuf_free_handle  (out_pbuf_free_handle),
      .read_free_valid       (read_free_valid),
      .read_free_ready       (read_free_ready),
      .read_free_handle      (read_free_handle),
      .cell_last             (cell_last_q),
      .link_read_blocked     (walk_link_blocked),
      .link_read_enable      (walk_link_read_enable),
      .link_read_cell        (walk_link_read_cell),
      .link_read_data        (link_read_data),
      .free_push_valid       (free_push_valid),
      .free_push_slot        (free_push_slot)
  );

endmodule
