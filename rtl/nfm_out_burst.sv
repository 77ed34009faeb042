// =============================================================================
// nfm_out_burst.sv : host write bursts, responses and ring tails
// =============================================================================

module nfm_out_burst
  import nfm_pkg::*;
  import nfm_out_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   port_enable,
    // Ring beats from the packer
    input  logic                                   beat_valid,
    input  ring_beat_t                             beat,
    output logic                                   beat_room,
    output logic                                   completion_room,
    // Ring settings
    input  logic       [    RINGS-1:0][ADDR_W-1:0] ring_base,
    input  logic       [    RINGS-1:0][UNIT_W-1:0] ring_unit_mask,
    input  logic       [    RINGS-1:0]             ring_reload,
    input  logic       [    RINGS-1:0][UNIT_W-1:0] ring_reload_pos,
    // Tails and events
    output logic       [    RINGS-1:0][UNIT_W-1:0] ring_tail,
    output logic       [    RINGS-1:0]             ring_tail_advance,
    output logic                                   host_error,
    // Host AXI write channels
    output logic       [HOST_ID_W-1:0]             m_host_awid,
    output logic       [   ADDR_W-1:0]             m_host_awaddr,
    output logic       [          7:0]             m_host_awlen,
    output logic       [          2:0]             m_host_awsize,
    output logic       [          1:0]             m_host_awburst,
    output logic                                   m_host_awvalid,
    input  logic                                   m_host_awready,
    output logic       [   DATA_W-1:0]             m_host_wdata,
    output logic       [   KEEP_W-1:0]             m_host_wstrb,
    output logic                                   m_host_wlast,
    output logic                                   m_host_wvalid,
    input  logic                                   m_host_wready,
    input  logic       [HOST_ID_W-1:0]             m_host_bid,
    input  logic       [          1:0]             m_host_bresp,
    input  logic                                   m_host_bvalid,
    output logic                                   m_host_bready
);

  localparam int unsigned IN_FLIGHT_BEATS = 3;
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BURST_BEATS + 1);

  // ===========================================================================
  // Burst builder
  // ===========================================================================

  logic                              held_valid_q;
  logic [ BEAT_POS_W-1:0]            held_pos_q;
  logic [     DATA_W-1:0]            held_data_q;
  logic [     KEEP_W-1:0]            held_strobe_q;
  logic [     RING_W-1:0]            open_ring_q;
  logic                              open_completion_q;
  logic [ BEAT_POS_W-1:0]            open_start_q;
  logic [BURST_LEN_W-1:0]            open_count_q;
  logic [      SEQ_W-1:0]            open_seq_q;
  logic [      RINGS-1:0][SEQ_W-1:0] issue_seq_q;
  logic                              extend;
  logic                              close;
  logic [      SEQ_W-1:0]            beat_seq;

  assign extend = held_valid_q && beat_valid && (beat.ring == open_ring_q)
               && (beat.pos == held_pos_q + BEAT_POS_W'(1))
               && (open_count_q < BURST_LEN_W'(MAX_BURST_BEATS))
               && (beat.pos[PAGE_BEAT_W-1:0] != '0);
  assign close = held_valid_q && !extend;
  assign beat_seq = extend ? open_seq_q : issue_seq_q[beat.ring];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q      <= 1'b0;
      open_ring_q       <= '0;
      open_completion_q <= 1'b0;
      open_start_q      <= '0;
      open_count_q      <= '0;
      open_seq_q        <= '0;
      issue_seq_q       <= '0;
    end else begin
      held_valid_q <= beat_valid;
      if (beat_valid) begin
        if (extend) begin
          open_count_q <= open_count_q + BURST_LEN_W'(1);
        end else begin
          open_ring_q            <= beat.ring;
          open_completion_q      <= (beat.ring == RING_W'(COMPLETION_RING));
          open_start_q           <= beat.pos;
          open_count_q           <= BURST_LEN_W'(1);
          open_seq_q             <= issue_seq_q[beat.ring];
          issue_seq_q[beat.ring] <= issue_seq_q[beat.ring] + SEQ_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      held_pos_q    <= beat.pos;
      held_data_q   <= beat.data;
      held_strobe_q <= beat.strobe;
    end
  end

  // ===========================================================================
  // Burst and data queues, one pair for the receive and export rings and one
  // for the completion ring
  // ===========================================================================

  burst_t                                    burst_push;
  burst_t                                    burst_head;
  logic                                      burst_head_valid;
  logic                                      burst_pop;
  logic        [          BURST_COUNT_W-1:0] burst_count;
  write_beat_t                               write_push;
  write_beat_t                               write_head;
  logic                                      write_head_valid;
  logic                                      write_pop;
  logic        [          WRITE_COUNT_W-1:0] write_count;
  burst_t                                    completion_burst_head;
  logic                                      completion_burst_head_valid;
  logic                                      completion_burst_pop;
  write_beat_t                               completion_write_head;
  logic                                      completion_write_head_valid;
  logic                                      completion_write_pop;
  logic        [COMPLETION_BEAT_COUNT_W-1:0] completion_write_count;

  // Ring bases are 4 KB aligned and ring offsets stay below 16 MB, so the page sum
  // is taken here and its carry goes into the upper bits when the address loads.
  logic        [                ADDR_W-1:12] open_base;

  assign open_base = ring_base[open_ring_q][ADDR_W-1:12];
  assign burst_push.ring = open_ring_q;
  assign burst_push.len = 8'(open_count_q - BURST_LEN_W'(1));
  assign burst_push.high = open_base[ADDR_W-1:SIZE_LOG2_MAX];
  assign {burst_push.carry, burst_push.page} = (ADDR_MID_W + 1)'(open_base[SIZE_LOG2_MAX-1:12])
                                             + (ADDR_MID_W + 1)'(open_start_q[BEAT_POS_W-1:6]);
  assign burst_push.beat = open_start_q[5:0];

  assign write_push.data = held_data_q;
  assign write_push.strobe = held_strobe_q;
  assign write_push.last = close;

  nfm_out_regfifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(close && !open_completion_q),
      .push_data (burst_push),
      .pop       (burst_pop),
      .head_valid(burst_head_valid),
      .head_data (burst_head),
      .count     (burst_count)
  );

  nfm_out_fifo #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(held_valid_q && !open_completion_q),
      .push_data (write_push),
      .pop       (write_pop),
      .head_valid(write_head_valid),
      .head_data (write_head),
      .count     (write_count)
  );

  // Every queued completion burst still has its beats in the data queue, so
  // the burst queue needs no more entries than the data queue.
  nfm_out_regfifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(COMPLETION_BEATS)
  ) u_completion_burst_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(close && open_completion_q),
      .push_data (burst_push),
      .pop       (completion_burst_pop),
      .head_valid(completion_burst_head_valid),
      .head_data (completion_burst_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  nfm_out_regfifo #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(COMPLETION_BEATS)
  ) u_completion_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(held_valid_q && open_completion_q),
      .push_data (write_push),
      .pop       (completion_write_pop),
      .head_valid(completion_write_head_valid),
      .head_data (completion_write_head),
      .count     (completion_write_count)
  );

  // The packer beat register and the held beat are still ahead of the queues.
  // Queued ring data is kept to about one burst, because a completion can
  // still wait on W behind ring bursts whose addresses went first.
  assign beat_room = port_enable
                  && (write_count <= WRITE_COUNT_W'(QUEUED_BEATS_MAX - IN_FLIGHT_BEATS))
                  && (burst_count <= BURST_COUNT_W'(BURST_DEPTH - IN_FLIGHT_BEATS));

  // Completion room counts the completion beats in the packer register and
  // the held beat exactly, so that two queue entries are enough.
  logic [COMPLETION_BEAT_COUNT_W+1:0] completion_beats;

  assign completion_beats = (COMPLETION_BEAT_COUNT_W + 2)'(completion_write_count)
                          + (COMPLETION_BEAT_COUNT_W + 2)'(held_valid_q && open_completion_q)
                          + (COMPLETION_BEAT_COUNT_W + 2)'(beat_valid
                                                           && (beat.ring == RING_W'(COMPLETION_RING)));
  assign completion_room = port_enable
                        && (completion_beats < (COMPLETION_BEAT_COUNT_W + 2)'(COMPLETION_BEATS));

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic                       aw_valid_q;
  logic                       aw_load;
  logic                       aw_from_completion;
  burst_t                     aw_head;
  logic   [OUTSTANDING_W-1:0] outstanding_q;
  logic                       b_fire;

  // A queued completion burst goes before every queued ring burst
  assign aw_from_completion = completion_burst_head_valid;
  assign aw_head = aw_from_completion ? completion_burst_head : burst_head;
  assign aw_load = (completion_burst_head_valid || burst_head_valid)
                && (!aw_valid_q || m_host_awready)
                && (outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign burst_pop = aw_load && !aw_from_completion;
  assign completion_burst_pop = aw_load && aw_from_completion;
  assign b_fire = m_host_bvalid && m_host_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q    <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
      end else if (m_host_awready) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load != b_fire) begin
        outstanding_q <= aw_load ? outstanding_q + OUTSTANDING_W'(1)
                                 : outstanding_q - OUTSTANDING_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_host_awid <= HOST_ID_W'(aw_head.ring);
      m_host_awlen <= aw_head.len;
      m_host_awaddr <= {
        aw_head.high + ADDR_HIGH_W'(aw_head.carry), aw_head.page, aw_head.beat, 6'b0
      };
    end
  end

  assign m_host_awvalid = aw_valid_q;
  assign m_host_awsize  = 3'($clog2(BEAT_BYTES));
  assign m_host_awburst = AXI_BURST_INCR;

  // ===========================================================================
  // Data channel, released burst by burst behind its address
  // ===========================================================================

  // The source of each released burst is kept in address order, so that data
  // leaves both queues in the order of the addresses.
  logic        [RELEASED_COUNT_W-1:0] released_q;
  logic                               w_from_completion;
  logic                               w_fire;
  logic                               w_last_fire;
  write_beat_t                        w_head;

  nfm_out_regfifo #(
      .WIDTH(1),
      .DEPTH(RELEASED_MAX)
  ) u_release_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_load),
      .push_data (aw_from_completion),
      .pop       (w_last_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_valid(),
      .head_data (w_from_completion),
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_head = w_from_completion ? completion_write_head : write_head;
  assign m_host_wvalid = (released_q != '0)
                      && (w_from_completion ? completion_write_head_valid : write_head_valid);
  assign m_host_wdata = w_head.data;
  assign m_host_wstrb = w_head.strobe;
  assign m_host_wlast = w_head.last;
  assign w_fire = m_host_wvalid && m_host_wready;
  assign write_pop = w_fire && !w_from_completion;
  assign completion_write_pop = w_fire && w_from_completion;
  assign w_last_fire = w_fire && w_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
    end else if (aw_load != w_last_fire) begin
      released_q <= aw_load ? released_q + RELEASED_COUNT_W'(1) : released_q - RELEASED_COUNT_W'(1);
    end
  end

  // ===========================================================================
  // Tail checkpoints and responses
  // ===========================================================================

  logic [ RINGS-1:0][       1:0][$bits(checkpoint_t)-1:0] checkpoint_q;
  logic [ RINGS-1:0][       1:0]                          checkpoint_count_q;
  logic [ RINGS-1:0][ SEQ_W-1:0]                          response_seq_q;
  logic [ RINGS-1:0][UNIT_W-1:0]                          tail_q;
  logic [ RINGS-1:0]                                      tail_advance_q;
  logic                                                   host_error_q;
  logic [UNIT_W-1:0]                                      beat_end_tail;

  assign m_host_bready = port_enable;
  assign beat_end_tail = (UNIT_W'({beat.pos, 2'b00}) + UNIT_W'(beat.end_lanes))
                       & ring_unit_mask[beat.ring];

  logic [RINGS-1:0][       1:0][$bits(checkpoint_t)-1:0] checkpoint_next;
  logic [RINGS-1:0][       1:0]                          checkpoint_count_next;
  logic [RINGS-1:0][ SEQ_W-1:0]                          response_seq_next;
  logic [RINGS-1:0][UNIT_W-1:0]                          tail_next;
  logic [RINGS-1:0]                                      tail_advance_next;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      checkpoint_t [1:0] points;
      logic        [1:0] count;
      points               = checkpoint_q[r];
      count                = checkpoint_count_q[r];
      response_seq_next[r] = response_seq_q[r];
      tail_next[r]         = tail_q[r];
      tail_advance_next[r] = 1'b0;

      // Response of the burst that a checkpoint waits for
      if (b_fire && (m_host_bid == HOST_ID_W'(r))) begin
        response_seq_next[r] = response_seq_q[r] + SEQ_W'(1);
        if ((count != 2'd0) && (points[0].seq == response_seq_q[r])) begin
          tail_next[r]         = points[0].tail;
          tail_advance_next[r] = 1'b1;
          points[0]            = points[1];
          count                = count - 2'd1;
        end
      end

      // Newest entry end, merged into the last checkpoint when the queue is full
      if (beat_valid && beat.end_valid && (beat.ring == RING_W'(r))) begin
        if ((count != 2'd0) && (points[count-2'd1].seq == beat_seq)) begin
          points[count-2'd1].tail = beat_end_tail;
        end else if (count != 2'd2) begin
          points[count[0]].seq  = beat_seq;
          points[count[0]].tail = beat_end_tail;
          count                 = count + 2'd1;
        end else begin
          points[1].seq  = beat_seq;
          points[1].tail = beat_end_tail;
        end
      end

      if (ring_reload[r]) begin
        count        = 2'd0;
        tail_next[r] = ring_reload_pos[r];
      end
      checkpoint_next[r]       = points;
      checkpoint_count_next[r] = count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checkpoint_q       <= '0;
      checkpoint_count_q <= '0;
      response_seq_q     <= '0;
      tail_q             <= '0;
      tail_advance_q     <= '0;
      host_error_q       <= 1'b0;
    end else begin
      checkpoint_q       <= checkpoint_next;
      checkpoint_count_q <= checkpoint_count_next;
      response_seq_q     <= response_seq_next;
      tail_q             <= tail_next;
      tail_advance_q     <= tail_advance_next;
      host_error_q       <= b_fire && (m_host_bresp != AXI_RESP_OKAY);
    end
  end

  assign ring_tail         = tail_q;
  assign ring_tail_advance = tail_advance_q;
  assign host_error        = host_error_q;

endmodule
