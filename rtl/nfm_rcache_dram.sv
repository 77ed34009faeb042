// =============================================================================
// nfm_rcache_dram.sv : write-back buffer and DRAM AXI4 master
// =============================================================================

module nfm_rcache_dram
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned TRACKER_COUNT   = TRACKERS,
    parameter  int unsigned RECORD_COUNT    = RECORDS,
    localparam int unsigned INDEX_W         = $clog2(RECORD_COUNT),
    localparam int unsigned TRACKER_INDEX_W = $clog2(TRACKER_COUNT),
    localparam int unsigned SLOT_COUNT      = TRACKER_COUNT,
    localparam int unsigned SLOT_W          = $clog2(SLOT_COUNT)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] csr_rcache_dram_base,

    // Record in T0, whose address is registered for T1
    input logic [INDEX_W-1:0] tag_dram_record,

    // Fill reads from the trackers
    input  logic                       track_dram_read_valid,
    input  logic [TRACKER_INDEX_W-1:0] track_dram_read_id,
    input  logic [  TRACKER_COUNT-1:0] track_dram_free,
    output logic                       dram_track_fill_valid,
    output logic [TRACKER_INDEX_W-1:0] dram_track_fill_id,
    output logic [         DATA_W-1:0] dram_track_fill_data,

    // Write-back slots
    output logic [SLOT_COUNT-1:0]              wb_tag_valid,
    output logic [SLOT_COUNT-1:0][INDEX_W-1:0] wb_tag_record,
    output logic [SLOT_COUNT-1:0]              wb_tag_keep,
    output logic [SLOT_COUNT-1:0][ LINE_W-1:0] wb_tag_line,
    output logic                               wb_tag_free_valid,
    output logic [      SLOT_W:0]              wb_tag_free_count,
    output logic [    SLOT_W-1:0]              wb_tag_free_slot,
    output logic                               wb_tag_release_valid,
    output logic [   INDEX_W-1:0]              wb_tag_release_record,
    output logic [    LINE_W-1:0]              wb_tag_release_line,
    input  logic                               tag_wb_alloc_valid,
    input  logic [   INDEX_W-1:0]              tag_wb_record,
    input  logic [    LINE_W-1:0]              tag_wb_line,
    input  logic                               tag_wb_keep,

    // Victim data from the data stage
    input logic              data_wb_valid,
    input logic [SLOT_W-1:0] data_wb_slot,
    input logic [DATA_W-1:0] data_wb_data,

    // Flush
    input  logic flush_wb_note,
    input  logic flush_wb_mark,
    output logic wb_flush_waiting,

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
    // Write IDs are 64 plus the slot and read IDs are below 64, so bit 6 of
    // each response ID is known. SLVERR and DECERR differ in bit 0 only, and
    // a read is one beat, so rlast carries nothing.
    /* verilator lint_off UNUSEDSIGNAL */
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
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 m_dram_rvalid,
    output logic                 m_dram_rready,

    // Events
    output logic dram_read_error,
    output logic dram_write_error,
    output logic dram_writeback
);

  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned LOW_W = 32;
  localparam int unsigned OFFSET_W = 6;

  // Low half of a record address above the beat offset, and its carry into
  // the high half
  typedef struct packed {
    logic                      carry;
    logic [LOW_W-OFFSET_W-1:0] low;
  } record_address_t;

  // ===========================================================================
  // Record address
  // ===========================================================================

  // The base is registered before the adders, whose results fan out to every
  // tracker or slot. The upper half of the base plus one is kept as well, so
  // that a stored low half gives the whole address through its carry and a
  // select.
  logic [    ADDR_W-1:0] base_q;
  logic [ADDR_W-1:LOW_W] base_high_next_q;
  logic                  open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q           <= '0;
      base_high_next_q <= '0;
      open_q           <= 1'b0;
    end else begin
      base_q           <= csr_rcache_dram_base;
      base_high_next_q <= csr_rcache_dram_base[ADDR_W-1:LOW_W] + 1'b1;
      open_q           <= 1'b1;
    end
  end

  function automatic record_address_t record_offset(input logic [LOW_W-1:OFFSET_W] base_low,
                                                    input logic [INDEX_W-1:0] record);
    return (LOW_W - OFFSET_W + 1)'(base_low) + (LOW_W - OFFSET_W + 1)'(record);
  endfunction

  function automatic logic [ADDR_W-1:0] record_address(
      input record_address_t offset, input logic [ADDR_W-1:LOW_W] base_high,
      input logic [ADDR_W-1:LOW_W] base_high_next, input logic [OFFSET_W-1:0] base_beat);
    return {offset.carry ? base_high_next : base_high, offset.low, base_beat};
  endfunction

  // Every address is added up a cycle before the AR or AW register takes it,
  // so those registers load through selects only. The DRAM base changes only
  // while no record is cached, so a stored address stays valid.

  // ===========================================================================
  // Read addresses
  // ===========================================================================

  // The record in T0 gives the address of the read that T1 may issue
  record_address_t                     new_offset_q;
  record_address_t [TRACKER_COUNT-1:0] track_offset_q;

  always_ff @(posedge clk) begin
    new_offset_q <= record_offset(base_q[LOW_W-1:OFFSET_W], tag_dram_record);
  end

  // Every free tracker takes the address of the record in T1, so a tracker
  // holds its own address from its allocation on and the T1 decision reaches
  // no enable here.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      if (track_dram_free[t]) begin
        track_offset_q[t] <= new_offset_q;
      end
    end
  end

  // ===========================================================================
  // Read address channel
  // ===========================================================================

  logic                                  ar_valid_q;
  logic            [TRACKER_INDEX_W-1:0] ar_id_q;
  logic            [         ADDR_W-1:0] ar_addr_q;
  logic                                  ar_load;
  logic                                  read_fifo_valid;
  logic            [TRACKER_INDEX_W-1:0] read_fifo_id;
  logic                                  read_fifo_push;
  record_address_t                       read_offset;

  assign ar_load        = open_q && (!ar_valid_q || m_dram_arready);

  // The read of a new tracker goes from T1 straight into the AR register, and
  // waits in the read FIFO only behind a read that the DRAM has not taken
  assign read_fifo_push = track_dram_read_valid && (read_fifo_valid || !ar_load);

  // One entry per tracker or slot, so these FIFOs never fill
  /* verilator lint_off PINCONNECTEMPTY */
  nfm_rcache_fifo #(
      .WIDTH(TRACKER_INDEX_W),
      .DEPTH(TRACKER_COUNT)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_fifo_push),
      .push_data (track_dram_read_id),
      .push_ready(),
      .pop_valid (read_fifo_valid),
      .pop_data  (read_fifo_id),
      .pop_ready (ar_load),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_offset = read_fifo_valid ? track_offset_q[read_fifo_id] : new_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= read_fifo_valid || track_dram_read_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q <= read_fifo_valid ? read_fifo_id : track_dram_read_id;
      ar_addr_q <= record_address(
          read_offset, base_q[ADDR_W-1:LOW_W], base_high_next_q, base_q[OFFSET_W-1:0]
      );
    end
  end

  assign m_dram_arvalid        = ar_valid_q;
  assign m_dram_arid           = DRAM_ID_W'(ar_id_q);
  assign m_dram_araddr         = ar_addr_q;
  assign m_dram_arlen          = 8'd0;
  assign m_dram_arsize         = BEAT_SIZE;
  assign m_dram_arburst        = BURST_INCR;
  assign m_dram_arlock         = 1'b0;
  assign m_dram_arcache        = CACHE_MODIFIABLE;
  assign m_dram_arprot         = 3'd0;

  // ===========================================================================
  // Read data channel
  // ===========================================================================

  // Every tracker owns its fill slot, so read data is always taken
  assign m_dram_rready         = open_q;
  assign dram_track_fill_valid = m_dram_rvalid && open_q;
  assign dram_track_fill_id    = m_dram_rid[TRACKER_INDEX_W-1:0];
  assign dram_track_fill_data  = m_dram_rdata;
  assign dram_read_error       = dram_track_fill_valid && m_dram_rresp[1];

  // ===========================================================================
  // Write-back slots
  // ===========================================================================

  logic [SLOT_COUNT-1:0]              valid_q;
  logic [SLOT_COUNT-1:0][INDEX_W-1:0] record_q;
  logic [SLOT_COUNT-1:0]              keep_q;
  logic [SLOT_COUNT-1:0][ LINE_W-1:0] line_q;
  logic [SLOT_COUNT-1:0]              flush_wait_q;
  logic                               b_take;
  logic [    SLOT_W-1:0]              b_slot;

  always_comb begin
    wb_tag_free_valid = 1'b0;
    wb_tag_free_slot  = '0;
    wb_tag_free_count = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      wb_tag_free_count += (SLOT_W + 1)'(!valid_q[s]);
      if (!valid_q[s]) begin
        wb_tag_free_valid = 1'b1;
        wb_tag_free_slot  = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      flush_wait_q <= '0;
    end else begin
      if (flush_wb_note) begin
        flush_wait_q <= flush_wait_q | valid_q;
      end
      if (b_take) begin
        valid_q[b_slot]      <= 1'b0;
        flush_wait_q[b_slot] <= 1'b0;
      end
      if (tag_wb_alloc_valid) begin
        valid_q[wb_tag_free_slot]      <= 1'b1;
        flush_wait_q[wb_tag_free_slot] <= flush_wb_mark;
      end
    end
  end

  // Slot freed by a B response, for the parked misses
  assign wb_tag_release_valid  = b_take;
  assign wb_tag_release_record = record_q[b_slot];
  assign wb_tag_release_line   = line_q[b_slot];

  always_ff @(posedge clk) begin
    if (tag_wb_alloc_valid) begin
      record_q[wb_tag_free_slot] <= tag_wb_record;
      keep_q[wb_tag_free_slot]   <= tag_wb_keep;
      line_q[wb_tag_free_slot]   <= tag_wb_line;
    end
  end

  // ===========================================================================
  // Write-back addresses
  // ===========================================================================

  // The victim record comes late in T1, so its address is added up one cycle
  // later from registered copies. The data stage pushes the slot into the
  // issue FIFO two cycles after the allocation at the earliest, so the
  // address is written before the AW register can read it.
  logic                             slot_new_valid_q;
  logic            [    SLOT_W-1:0] slot_new_q;
  logic            [   INDEX_W-1:0] slot_new_record_q;
  record_address_t [SLOT_COUNT-1:0] slot_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_new_valid_q <= 1'b0;
    end else begin
      slot_new_valid_q <= tag_wb_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_wb_alloc_valid) begin
      slot_new_q        <= wb_tag_free_slot;
      slot_new_record_q <= tag_wb_record;
    end
    if (slot_new_valid_q) begin
      slot_offset_q[slot_new_q] <= record_offset(base_q[LOW_W-1:OFFSET_W], slot_new_record_q);
    end
  end

  assign m_dram_bready    = open_q;
  assign b_take           = m_dram_bvalid && open_q;
  assign dram_write_error = b_take && m_dram_bresp[1];
  assign b_slot           = m_dram_bid[SLOT_W-1:0];

  assign wb_tag_valid     = valid_q;
  assign wb_tag_record    = record_q;
  assign wb_tag_keep      = keep_q;
  assign wb_tag_line      = line_q;
  assign wb_flush_waiting = |flush_wait_q;

  // ===========================================================================
  // Write address and data channels
  // ===========================================================================

  logic              issue_valid;
  logic [SLOT_W-1:0] issue_slot;
  logic              issue_take;
  logic              aw_pending_q;
  logic              w_pending_q;
  logic [SLOT_W-1:0] aw_slot_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic              out_free;

  // One entry per tracker or slot, so these FIFOs never fill
  /* verilator lint_off PINCONNECTEMPTY */
  nfm_rcache_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOT_COUNT)
  ) u_issue_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_wb_valid),
      .push_data (data_wb_slot),
      .push_ready(),
      .pop_valid (issue_valid),
      .pop_data  (issue_slot),
      .pop_ready (issue_take),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_free   = (!aw_pending_q || m_dram_awready) && (!w_pending_q || m_dram_wready);
  assign issue_take = issue_valid && out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else begin
      if (issue_take) begin
        aw_pending_q <= 1'b1;
        w_pending_q  <= 1'b1;
      end else begin
        if (m_dram_awready) begin
          aw_pending_q <= 1'b0;
        end
        if (m_dram_wready) begin
          w_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_take) begin
      aw_slot_q <= issue_slot;
      aw_addr_q <= record_address(
          slot_offset_q[issue_slot], base_q[ADDR_W-1:LOW_W], base_high_next_q, base_q[OFFSET_W-1:0]
      );
    end
  end

  // The data RAM output register is the W channel register
  nfm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(SLOT_COUNT)
  ) u_wb_ram (
      .clk          (clk),
      .write_enable (data_wb_valid),
      .write_address(data_wb_slot),
      .write_data   (data_wb_data),
      .read_enable  (issue_take),
      .read_address (issue_slot),
      .read_data    (m_dram_wdata)
  );

  assign m_dram_awvalid = aw_pending_q;
  assign m_dram_awid    = WRITE_ID_BASE + DRAM_ID_W'(aw_slot_q);
  assign m_dram_awaddr  = aw_addr_q;
  assign m_dram_awlen   = 8'd0;
  assign m_dram_awsize  = BEAT_SIZE;
  assign m_dram_awburst = BURST_INCR;
  assign m_dram_awlock  = 1'b0;
  assign m_dram_awcache = CACHE_MODIFIABLE;
  assign m_dram_awprot  = 3'd0;
  assign m_dram_wvalid  = w_pending_q;
  assign m_dram_wstrb   = '1;
  assign m_dram_wlast   = 1'b1;
  assign dram_writeback = aw_pending_q && m_dram_awready;

endmodule
