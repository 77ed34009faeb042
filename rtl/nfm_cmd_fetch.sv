// =============================================================================
// nfm_cmd_fetch.sv : command ring reader and command FIFO
// =============================================================================

module nfm_cmd_fetch
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  cmd_ring_config_t        csr_cmd_ring,
    output logic             [31:0] cmd_csr_head,
    output logic                    cmd_csr_read_error,

    output logic [HOST_ID_W-1:0] m_host_arid,
    output logic [   ADDR_W-1:0] m_host_araddr,
    output logic [          7:0] m_host_arlen,
    output logic [          2:0] m_host_arsize,
    output logic [          1:0] m_host_arburst,
    output logic                 m_host_arvalid,
    input  logic                 m_host_arready,

    // Only one read ID is used and beats are counted, so rid and rlast are
    // checked by assertions alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [HOST_ID_W-1:0] m_host_rid,
    input  logic                 m_host_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [   DATA_W-1:0] m_host_rdata,
    input  logic [          1:0] m_host_rresp,
    input  logic                 m_host_rvalid,
    output logic                 m_host_rready,

    output logic      fetch_decode_valid,
    input  logic      fetch_decode_ready,
    output cmd_beat_t fetch_decode_beat,

    // Command slots given back, and the end of the table clear
    input  logic [         1:0] engine_fetch_slot_free,
    output logic [CMD_FIFO_W:0] fetch_engine_credits,
    input  logic                exact_cmd_clear_done,

    // Rule-change markers
    output logic           cmd_rx_mark_request,
    output mark_sequence_t cmd_rx_mark_sequence,
    input  mark_sequence_t exact_cmd_mark_sequence
);

  // ===========================================================================
  // Burst planner
  // ===========================================================================

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_PLAN,
    FETCH_ADDRESS,
    FETCH_REQUEST
  } fetch_state_e;

  localparam int unsigned LOW_ADDR_W = RING_INDEX_W + 6;
  localparam int unsigned BEATS_PER_4K = 64;
  localparam logic [2:0] SIZE_64_BYTES = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned MARKS_OUTSTANDING_MAX = 127;
  localparam int unsigned MARK_COUNT_W = MARK_SEQUENCE_WIDTH + 1;
  localparam logic [CMD_FIFO_W:0] CREDITS_RESET = (CMD_FIFO_W + 1)'(CMD_OVERLAP);

  fetch_state_e                      fetch_state_q;
  logic           [RING_INDEX_W-1:0] request_index_q;
  logic           [RING_INDEX_W-1:0] head_index_q;
  logic           [    CMD_FIFO_W:0] credits_xor_q;
  logic           [    CMD_FIFO_W:0] credits;
  logic           [    CMD_FIFO_W:0] outstanding_q;
  logic           [     BURST_W-1:0] burst_beats_q;
  logic           [    LOW_ADDR_W:0] low_sum_q;
  logic           [      ADDR_W-1:0] request_address_q;
  logic                              available_q;
  logic                              clear_done_q;
  logic                              mark_request_q;
  mark_sequence_t                    mark_sequence_q;
  logic                              mark_room_q;

  logic           [RING_INDEX_W-1:0] ring_mask_s0;
  logic           [RING_INDEX_W-1:0] available_s0;
  logic           [  RING_INDEX_W:0] to_end_s0;
  logic           [             5:0] beat_in_page_s0;
  logic           [             6:0] to_page_end_s0;
  logic           [     BURST_W-1:0] burst_beats_s0;
  logic                              fifo_push;
  logic                              fifo_pop;
  logic                              request_fire;
  logic                              beat_fire;

  assign ring_mask_s0    = RING_INDEX_W'((17'(1) << csr_cmd_ring.size_log2) - 17'(1));
  assign available_s0    = (RING_INDEX_W'(csr_cmd_ring.tail) - request_index_q) & ring_mask_s0;
  assign to_end_s0       = {1'b0, ring_mask_s0} - {1'b0, request_index_q} + 1'b1;
  assign beat_in_page_s0 = csr_cmd_ring.base[11:6] + request_index_q[5:0];
  assign to_page_end_s0  = 7'(BEATS_PER_4K) - {1'b0, beat_in_page_s0};

  // Burst length, the least of every limit, each clamped first so that the
  // minimum is a two-level tree of short compares. The ring limits are
  // registered in the idle step, which always comes just before the plan
  // step, so the ring settings reach only these flops and no cycle is added.
  logic [BURST_W-1:0] limit_available_s0;
  logic [BURST_W-1:0] limit_end_s0;
  logic [BURST_W-1:0] limit_page_s0;
  logic [BURST_W-1:0] limit_credits_s0;
  logic [BURST_W-1:0] limit_available_q;
  logic [BURST_W-1:0] limit_end_q;
  logic [BURST_W-1:0] limit_page_q;
  logic [BURST_W-1:0] min_ring_s0;
  logic [BURST_W-1:0] min_room_s0;

  assign limit_available_s0 = (available_s0 > RING_INDEX_W'(MAX_BURST_BEATS))
      ? BURST_W'(MAX_BURST_BEATS) : BURST_W'(available_s0);
  assign limit_end_s0 = (to_end_s0 > (RING_INDEX_W + 1)'(MAX_BURST_BEATS))
      ? BURST_W'(MAX_BURST_BEATS) : BURST_W'(to_end_s0);
  assign limit_page_s0 = (to_page_end_s0 > 7'(MAX_BURST_BEATS))
      ? BURST_W'(MAX_BURST_BEATS) : BURST_W'(to_page_end_s0);
  assign limit_credits_s0 = BURST_W'(credits);

  always_ff @(posedge clk) begin
    if (fetch_state_q == FETCH_IDLE) begin
      limit_available_q <= limit_available_s0;
      limit_end_q       <= limit_end_s0;
      limit_page_q      <= limit_page_s0;
    end
  end

  assign min_ring_s0    = (limit_available_q < limit_end_q) ? limit_available_q : limit_end_q;
  assign min_room_s0    = (limit_page_q < limit_credits_s0) ? limit_page_q : limit_credits_s0;
  assign burst_beats_s0 = (min_ring_s0 < min_room_s0) ? min_ring_s0 : min_room_s0;

  assign request_fire   = m_host_arvalid && m_host_arready;
  assign beat_fire      = m_host_rvalid && m_host_rready;

  // The ring and mark checks are registered to keep the ring settings off the
  // state flops. A check made in the cycle of a request still sees the old
  // request index, so the plan step tests the flags again one cycle later.
  // This costs no cycle after fetch.
  logic [MARK_SEQUENCE_WIDTH-1:0] marks_pending;

  assign marks_pending = mark_sequence_q - exact_cmd_mark_sequence;

  // No command is fetched before the exact table's clear after reset has
  // ended, so that the clear counts in no command's latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q <= 1'b0;
    end else if (exact_cmd_clear_done) begin
      clear_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= 1'b0;
      mark_room_q <= 1'b0;
    end else begin
      available_q <= available_s0 != '0;
      mark_room_q <= MARK_COUNT_W'(marks_pending) + MARK_COUNT_W'(outstanding_q)
          <= MARK_COUNT_W'(MARKS_OUTSTANDING_MAX - MAX_BURST_BEATS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q <= FETCH_IDLE;
    end else begin
      unique case (fetch_state_q)
        FETCH_IDLE: begin
          if (csr_cmd_ring.enable && available_q && clear_done_q) begin
            fetch_state_q <= FETCH_PLAN;
          end
        end
        FETCH_PLAN: begin
          if (csr_cmd_ring.enable && available_q && credits_xor_q != CREDITS_RESET && mark_room_q) begin
            fetch_state_q <= FETCH_ADDRESS;
          end else begin
            fetch_state_q <= FETCH_IDLE;
          end
        end
        // The burst limits and the ring flag come from one idle cycle, so the
        // burst is never empty
        FETCH_ADDRESS: begin
          fetch_state_q <= FETCH_REQUEST;
        end
        FETCH_REQUEST: begin
          if (m_host_arready) begin
            fetch_state_q <= FETCH_IDLE;
          end
        end
        default: begin
          fetch_state_q <= FETCH_IDLE;
        end
      endcase
    end
  end

  // Address in two steps, low sum then carry into the upper bits
  always_ff @(posedge clk) begin
    if (fetch_state_q == FETCH_PLAN) begin
      burst_beats_q <= burst_beats_s0;
      low_sum_q     <= {1'b0, csr_cmd_ring.base[LOW_ADDR_W-1:0]} + {1'b0, request_index_q, 6'b0};
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_state_q == FETCH_ADDRESS) begin
      request_address_q <= {
        csr_cmd_ring.base[ADDR_W-1:LOW_ADDR_W] + (ADDR_W - LOW_ADDR_W)'(low_sum_q[LOW_ADDR_W]),
        low_sum_q[LOW_ADDR_W-1:0]
      };
    end
  end

  // ===========================================================================
  // Ring pointers and FIFO space
  // ===========================================================================

  // Pointers return to entry 0 while the ring is disabled and no read is
  // outstanding, so that software restarts the ring from its base.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_index_q <= '0;
    end else if (!csr_cmd_ring.enable && outstanding_q == '0 && fetch_state_q == FETCH_IDLE) begin
      request_index_q <= '0;
    end else if (request_fire) begin
      request_index_q <= (request_index_q + RING_INDEX_W'(burst_beats_q)) & ring_mask_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index_q <= '0;
    end else if (!csr_cmd_ring.enable && outstanding_q == '0 && fetch_state_q == FETCH_IDLE) begin
      head_index_q <= '0;
    end else if (beat_fire) begin
      head_index_q <= (head_index_q + 1'b1) & ring_mask_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (request_fire || beat_fire) begin
      outstanding_q <= outstanding_q + (request_fire ? (CMD_FIFO_W + 1)'(burst_beats_q) : '0)
          - (CMD_FIFO_W + 1)'(beat_fire);
    end
  end

  // One credit per command slot that no fetched command holds or has been
  // promised, so a fetched command always finds a slot at dispatch. The count
  // is held XOR-ed with its reset value, so that no flop is set by reset and
  // its readers see only inverters.
  assign credits = credits_xor_q ^ CREDITS_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_xor_q <= '0;
    end else if (request_fire || engine_fetch_slot_free != '0) begin
      credits_xor_q <= (credits - (request_fire ? (CMD_FIFO_W + 1)'(burst_beats_q) : '0)
          + (CMD_FIFO_W + 1)'(engine_fetch_slot_free)) ^ CREDITS_RESET;
    end
  end

  assign cmd_csr_head         = 32'(head_index_q);
  assign fetch_engine_credits = credits;

  assign m_host_arid          = HOST_ID_CMD_READ;
  assign m_host_araddr        = request_address_q;
  assign m_host_arlen         = 8'(burst_beats_q - 1'b1);
  assign m_host_arsize        = SIZE_64_BYTES;
  assign m_host_arburst       = BURST_INCR;
  assign m_host_arvalid       = fetch_state_q == FETCH_REQUEST;

  // Slots are reserved at the request, so read data is always taken once
  // out of reset
  logic read_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ready_q <= 1'b0;
    end else begin
      read_ready_q <= 1'b1;
    end
  end

  assign m_host_rready      = read_ready_q;
  assign cmd_csr_read_error = beat_fire && (m_host_rresp != 2'b00);

  // ===========================================================================
  // Mark requests
  // ===========================================================================

  // One request per command beat, in the cycle after it is accepted. The
  // command carries the request's sequence and writes the table only once
  // that marker has passed the lookup read point.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_request_q  <= 1'b0;
      mark_sequence_q <= '0;
    end else begin
      mark_request_q <= beat_fire;
      if (beat_fire) begin
        mark_sequence_q <= mark_sequence_q + 1'b1;
      end
    end
  end

  assign cmd_rx_mark_request  = mark_request_q;
  assign cmd_rx_mark_sequence = mark_sequence_q;

  // ===========================================================================
  // Command FIFO
  // ===========================================================================

  localparam int unsigned BEAT_W = $bits(cmd_beat_t);

  logic      [CMD_FIFO_W-1:0] write_pointer_q;
  logic      [CMD_FIFO_W-1:0] read_pointer_q;
  logic      [  CMD_FIFO_W:0] stored_q;
  logic                       read_pending_q;
  logic                       out_valid_q;
  cmd_beat_t                  out_beat_q;
  cmd_beat_t                  push_beat_q;
  logic      [    BEAT_W-1:0] ram_read_data;
  logic                       ram_read;

  // Read data is registered before the RAM, whose hold time the input port
  // cannot meet at the fast corner.
  logic                       push_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      push_beat_q.mark       <= mark_sequence_q + 1'b1;
      push_beat_q.read_error <= m_host_rresp != 2'b00;
      push_beat_q.data       <= m_host_rdata;
    end
  end

  assign fifo_push = push_valid_q;

  // One read in flight at a time, so the output register is never overrun
  assign ram_read  = (stored_q != '0) && !read_pending_q && (!out_valid_q || fetch_decode_ready);
  assign fifo_pop  = fetch_decode_valid && fetch_decode_ready;

  nfm_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_fifo_ram (
      .clk          (clk),
      .write_enable (fifo_push),
      .write_address(write_pointer_q),
      .write_data   (push_beat_q),
      .read_enable  (ram_read),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (fifo_push) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (ram_read) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (fifo_push || ram_read) begin
      stored_q <= stored_q + (CMD_FIFO_W + 1)'(fifo_push) - (CMD_FIFO_W + 1)'(ram_read);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (read_pending_q) begin
      out_valid_q <= 1'b1;
    end else if (fifo_pop) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      out_beat_q <= ram_read_data;
    end
  end

  assign fetch_decode_valid = out_valid_q;
  assign fetch_decode_beat  = out_beat_q;

endmodule
