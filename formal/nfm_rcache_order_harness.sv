// =============================================================================
// nfm_rcache_order_harness.sv : per-record order into nfm_exec
// =============================================================================

// Two operations on one symbolic record are marked, in the order in which
// they pass the arbiter, by bits 0 and 1 of their time stamps. Every other
// operation carries zeros there. The export credit is always refused, so the
// dirty bit follows the operation kind and the record data drops out of the
// proof.
module nfm_rcache_order_harness
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned DRAM_FIRST     = 2,
    parameter  int unsigned DRAM_LAST      = 3,
    parameter  int unsigned RESPONSE_BOUND = 26,
    parameter  int unsigned ACCEPT_LAST    = 15,
    localparam int unsigned SET_COUNT      = 2,
    localparam int unsigned WAY_COUNT      = 2,
    localparam int unsigned TRACKER_COUNT  = 2,
    localparam int unsigned RECORD_LIMIT   = 8,
    localparam int unsigned RECORD_USED    = 6,
    localparam int unsigned LIMIT_W        = $clog2(RECORD_LIMIT),
    localparam int unsigned PICK_W         = $clog2(TRACKER_COUNT)
) (
    input logic clk,

    // Sources
    input logic                          packet_valid,
    input record_op_kind_e               packet_kind,
    input logic            [LIMIT_W-1:0] packet_record,
    input logic            [        1:0] packet_mark,
    input logic                          command_valid,
    input record_op_kind_e               command_kind,
    input logic            [LIMIT_W-1:0] command_record,
    input logic            [        1:0] command_mark,
    input logic                          scan_valid,
    input logic            [LIMIT_W-1:0] scan_record,
    input logic            [        1:0] scan_mark,
    input logic                          flush_request,

    // DRAM answers
    input logic              read_respond,
    input logic [PICK_W-1:0] read_pick,
    input logic              write_respond,
    input logic [PICK_W-1:0] write_pick,

    // Symbol, sampled in the reset cycle
    input logic [LIMIT_W-1:0] symbol_record
);

  localparam int unsigned AGE_BITS = 3;

  // ===========================================================================
  // Reset and symbols
  // ===========================================================================

  logic                rst_n;
  logic [RECORD_W-1:0] watch_record;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_record <= RECORD_W'(symbol_record);
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (symbol_record < LIMIT_W'(RECORD_USED));
    end
  end

  // ===========================================================================
  // Cache contents at the start
  // ===========================================================================

  // The script of the proof takes the reset off the valid and dirty bits of
  // the tag stage, and the tag RAM has none, so the proof starts from any
  // cache contents that some earlier run could have left: dirty lines are
  // valid, and the valid lines of a set hold different records.
  localparam int unsigned SET_W = $clog2(SET_COUNT);
  localparam int unsigned TAG_W = LIMIT_W - SET_W;

  function automatic logic [TAG_W-1:0] start_tag(input int unsigned set, input int unsigned way);
    return u_rcache.u_tag.u_tag_ram.memory[set][way*TAG_W+:TAG_W];
  endfunction

  always_comb begin
    if (!rst_n) begin
      for (int s = 0; s < SET_COUNT; s++) begin
        for (int w = 0; w < WAY_COUNT; w++) begin
          if (u_rcache.u_tag.u_view.dirty_q[s][w]) begin
            assume (u_rcache.u_tag.u_view.valid_q[s][w]);
          end
          for (int v = w + 1; v < WAY_COUNT; v++) begin
            if (u_rcache.u_tag.u_view.valid_q[s][w] && u_rcache.u_tag.u_view.valid_q[s][v]) begin
              assume (start_tag(s, w) != start_tag(s, v));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Operations offered
  // ===========================================================================

  // Only the kind, the record and the mark vary, which keeps the wide fields
  // of an operation constant for the solver.
  function automatic record_op_t make_op(input record_op_kind_e kind,
                                         input logic [LIMIT_W-1:0] record, input logic [1:0] mark);
    record_op_t op;
    op              = '0;
    op.kind         = kind;
    op.record_index = RECORD_W'(record);
    op.timestamp    = TIME_W'(mark);
    return op;
  endfunction

  record_op_t packet_op;
  record_op_t command_op;
  record_op_t scan_op;

  assign packet_op  = make_op(packet_kind, packet_record, packet_mark);
  assign command_op = make_op(command_kind, command_record, command_mark);
  assign scan_op    = make_op(ROP_TIMEOUT, scan_record, scan_mark);

  // One new operation per cycle at most, on three records of each set. The
  // arbiter still chooses between the record FIFO and the other sources.
  always_comb begin
    assume ($countones({packet_valid, command_valid, scan_valid}) <= 1);
    assume (packet_record < LIMIT_W'(RECORD_USED) && command_record < LIMIT_W'(RECORD_USED)
            && scan_record < LIMIT_W'(RECORD_USED));
    if (packet_valid) begin
      assume (packet_kind inside {ROP_UPDATE, ROP_FENCE});
      assume (packet_kind != ROP_FENCE || packet_mark == 2'b00);
    end
    if (command_valid) begin
      assume (command_kind inside {ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE});
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [DRAM_ID_W-1:0] m_dram_awid;
  logic                 m_dram_awvalid;
  logic                 m_dram_wvalid;
  logic [DRAM_ID_W-1:0] m_dram_bid;
  logic                 m_dram_bvalid;
  logic [DRAM_ID_W-1:0] m_dram_arid;
  logic                 m_dram_arvalid;
  logic [DRAM_ID_W-1:0] m_dram_rid;
  logic                 m_dram_rvalid;

  /* verilator lint_off PINCONNECTEMPTY */
  nfm_rcache #(
      .CACHE_SET_COUNT(SET_COUNT),
      .CACHE_WAY_COUNT(WAY_COUNT),
      .TRACKER_COUNT  (TRACKER_COUNT),
      .RECORD_COUNT   (RECORD_LIMIT)
  ) u_rcache (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ptp_time                   ('0),
      .csr_rcache_dram_base       ('0),
      .csr_exec_inactive_timeout  ('0),
      .csr_exec_active_timeout    ('0),
      .exact_rcache_op_valid      (rst_n && packet_valid),
      .exact_rcache_op_ready      (),
      .exact_rcache_op            (packet_op),
      .cmd_rcache_op_valid        (rst_n && command_valid),
      .cmd_rcache_op_ready        (),
      .cmd_rcache_op              (command_op),
      .export_rcache_op_valid     (rst_n && scan_valid),
      .export_rcache_op_ready     (),
      .export_rcache_op           (scan_op),
      .rcache_cmd_done_valid      (),
      .rcache_cmd_done_slot       (),
      .rcache_cmd_done_exported   (),
      .rcache_cmd_done_ring_full  (),
      .rcache_cmd_fence_passed    (),
      .rcache_cmd_packet_ahead    (),
      .cmd_rcache_flush_request   (rst_n && flush_request),
      .rcache_cmd_flush_done      (),
      .exec_out_claim_valid       (),
      .exec_out_claim_channel     (),
      .out_exec_claim_grant       (1'b0),
      .exec_out_export_valid      (),
      .exec_out_export            (),
      .rcache_csr_flush_busy      (),
      .rcache_csr_dram_read_error (),
      .rcache_csr_dram_write_error(),
      .rcache_csr_counter_inc     (),
      .m_dram_awid                (m_dram_awid),
      .m_dram_awaddr              (),
      .m_dram_awlen               (),
      .m_dram_awsize              (),
      .m_dram_awburst             (),
      .m_dram_awlock              (),
      .m_dram_awcache             (),
      .m_dram_awprot              (),
      .m_dram_awvalid             (m_dram_awvalid),
      .m_dram_awready             (1'b1),
      .m_dram_wdata               (),
      .m_dram_wstrb               (),
      .m_dram_wlast               (),
      .m_dram_wvalid              (m_dram_wvalid),
      .m_dram_wready              (1'b1),
      .m_dram_bid                 (m_dram_bid),
      .m_dram_bresp               (2'b00),
      .m_dram_bvalid              (m_dram_bvalid),
      .m_dram_bready              (),
      .m_dram_arid                (m_dram_arid),
      .m_dram_araddr              (),
      .m_dram_arlen               (),
      .m_dram_arsize              (),
      .m_dram_arburst             (),
      .m_dram_arlock              (),
      .m_dram_arcache             (),
      .m_dram_arprot              (),
      .m_dram_arvalid             (m_dram_arvalid),
      .m_dram_arready             (1'b1),
      .m_dram_rid                 (m_dram_rid),
      .m_dram_rdata               ('0),
      .m_dram_rresp               (2'b00),
      .m_dram_rlast               (1'b1),
      .m_dram_rvalid              (m_dram_rvalid),
      .m_dram_rready              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // DRAM with bounded latency
  // ===========================================================================

  logic [TRACKER_COUNT-1:0]               read_pending_q;
  logic [TRACKER_COUNT-1:0][AGE_BITS-1:0] read_age_q;
  logic [TRACKER_COUNT-1:0]               write_pending_q;
  logic [TRACKER_COUNT-1:0][AGE_BITS-1:0] write_age_q;
  logic [       PICK_W-1:0]               read_id;
  logic [       PICK_W-1:0]               write_slot;

  assign m_dram_rvalid = rst_n && read_respond;
  assign m_dram_rid    = DRAM_ID_W'(read_pick);
  assign m_dram_bvalid = rst_n && write_respond;
  assign m_dram_bid    = WRITE_ID_BASE + DRAM_ID_W'(write_pick);
  assign read_id       = PICK_W'(m_dram_arid);
  assign write_slot    = PICK_W'(m_dram_awid - WRITE_ID_BASE);

  // Answers only what was asked, DRAM_FIRST to DRAM_LAST cycles after the
  // address was taken
  always_comb begin
    if (rst_n) begin
      if (read_respond) begin
        assume (read_pending_q[read_pick] && read_age_q[read_pick] >= AGE_BITS'(DRAM_FIRST - 1));
      end
      if (write_respond) begin
        assume (write_pending_q[write_pick]
                && write_age_q[write_pick] >= AGE_BITS'(DRAM_FIRST - 1));
      end
      for (int t = 0; t < TRACKER_COUNT; t++) begin
        if (read_pending_q[t] && read_age_q[t] >= AGE_BITS'(DRAM_LAST - 1)) begin
          assume (read_respond && read_pick == PICK_W'(t));
        end
      end
      for (int s = 0; s < TRACKER_COUNT; s++) begin
        if (write_pending_q[s] && write_age_q[s] >= AGE_BITS'(DRAM_LAST - 1)) begin
          assume (write_respond && write_pick == PICK_W'(s));
        end
      end
    end
  end

  // Pending requests and their ages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q  <= '0;
      write_pending_q <= '0;
    end else begin
      for (int t = 0; t < TRACKER_COUNT; t++) begin
        read_age_q[t] <= read_age_q[t] + 1'b1;
      end
      for (int s = 0; s < TRACKER_COUNT; s++) begin
        write_age_q[s] <= write_age_q[s] + 1'b1;
      end
      if (read_respond) begin
        read_pending_q[read_pick] <= 1'b0;
      end
      if (m_dram_arvalid) begin
        read_pending_q[read_id] <= 1'b1;
        read_age_q[read_id]     <= '0;
      end
      if (write_respond) begin
        write_pending_q[write_pick] <= 1'b0;
      end
      if (m_dram_awvalid) begin
        write_pending_q[write_slot] <= 1'b1;
        write_age_q[write_slot]     <= '0;
      end
    end
  end

  // ===========================================================================
  // Marked operations
  // ===========================================================================

  logic             accept;
  rcache_op_t       accept_op;
  logic             arrive;
  exec_op_t         arrive_op;
  logic       [1:0] accept_mark;
  logic       [1:0] arrive_mark;
  logic       [1:0] accepted_q;
  logic       [1:0] arrived_q;

  assign accept      = u_rcache.arb_tag_valid && u_rcache.tag_arb_ready;
  assign accept_op   = u_rcache.arb_tag_op;
  assign accept_mark = (accept && !accept_op.flush_step) ? accept_op.op.timestamp[1:0] : 2'b00;

  // nfm_exec takes the replay port first, so one operation arrives at most
  always_comb begin
    arrive    = 1'b0;
    arrive_op = u_rcache.data_exec_op;
    if (u_rcache.track_exec_valid && u_rcache.exec_track_ready) begin
      arrive    = 1'b1;
      arrive_op = u_rcache.track_exec_op;
    end else if (u_rcache.data_exec_valid && u_rcache.exec_data_ready) begin
      arrive = 1'b1;
    end
  end

  assign arrive_mark = arrive ? arrive_op.op.op.timestamp[1:0] : 2'b00;

  // Each mark is accepted once, on the watched record, the second after the first
  always_comb begin
    if (rst_n && accept_mark != 2'b00) begin
      assume (accept_op.op.record_index == watch_record);
      assume (accept_mark != 2'b11);
      assume ((accept_mark & accepted_q) == 2'b00);
      if (accept_mark[1]) begin
        assume (accepted_q[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
      arrived_q  <= '0;
    end else begin
      accepted_q <= accepted_q | accept_mark;
      arrived_q  <= arrived_q | arrive_mark;
    end
  end

  // The first marked operation misses on a record whose write-back waits for
  // its B response, and parks beside the tag stage. Action code 6 is the
  // tag stage's ACTION_PARK.
  logic wb_waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_waited_q <= 1'b0;
    end else if (u_rcache.u_tag.t1_valid_q && u_rcache.u_tag.action == 3'd6
                 && u_rcache.u_tag.wb_match && !u_rcache.u_tag.t1_op_q.flush_step
                 && u_rcache.u_tag.t1_op_q.op.timestamp[1:0] == 2'b01) begin
      wb_waited_q <= 1'b1;
    end
  end

  // Cycle count from reset, equal to the solver step
  logic [3:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 4'd1;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Within its depth the arrival bound can fail only for a first marked
  // operation taken by step ACCEPT_LAST, so the arrival tasks mark no later one
  always_comb begin
    if (rst_n && accept_mark[0]) begin
      assume (cycle_q <= 4'(ACCEPT_LAST));
    end
  end

  // Cycles since the first marked operation passed the arbiter, while it has
  // not reached nfm_exec
  localparam int unsigned WAIT_W = 8;

  logic              first_waiting;
  logic [WAIT_W-1:0] first_age_q;

  assign first_waiting = accepted_q[0] && !arrived_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_age_q <= '0;
    end else if (accept_mark[0]) begin
      first_age_q <= WAIT_W'(1);
    end else if (first_waiting && first_age_q != '1) begin
      first_age_q <= first_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
`ifndef NFM_RESPONSE
      // Nothing reaches nfm_exec that was not accepted, and nothing twice
      if (arrive_mark[0]) begin
        a_first_once : assert (accepted_q[0] && !arrived_q[0]);
      end
      if (arrive_mark[1]) begin
        a_second_once : assert (accepted_q[1] && !arrived_q[1]);
      end

      // The later of two operations on one record never arrives first
      if (arrive_mark[1]) begin
        a_order : assert (arrived_q[0]);
      end
`endif

`ifdef NFM_RESPONSE
      // With DRAM answering within its latency, an operation reaches
      // nfm_exec at most RESPONSE_BOUND cycles after the arbiter
      if (first_waiting && !arrive_mark[0]) begin
        a_response : assert (first_age_q < WAIT_W'(RESPONSE_BOUND));
      end
`endif
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
`ifdef NFM_COVER_WRITEBACK
      c_first_after_writeback : cover (arrive_mark[0] && wb_waited_q);
`elsif NFM_COVER_RESPONSE
      c_response_bound : cover (arrive_mark[0] && first_age_q == WAIT_W'(RESPONSE_BOUND));
`else
      c_second_hit : cover (arrive_mark[1] && !u_rcache.track_exec_valid);
      c_second_replayed : cover (arrive_mark[1] && u_rcache.track_exec_valid);
      c_both_replayed :
      cover (arrive_mark[1] && u_rcache.track_exec_valid && !u_rcache.track_exec_first);
      c_flush_done : cover (u_rcache.rcache_cmd_flush_done);
      c_writeback_done : cover (write_respond);
      c_parked_behind_writeback : cover (wb_waited_q);
`endif
    end
  end

endmodule
