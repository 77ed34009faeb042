// =============================================================================
// nfm_cmd_records.sv : record range and flush issue
// =============================================================================

module nfm_cmd_records
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned RECORD_COUNT = RECORDS,
    localparam int unsigned COUNT_W      = $clog2(RECORD_COUNT) + 1,
    localparam int unsigned QUEUE_DEPTH  = CMD_OVERLAP,
    localparam int unsigned QUEUE_W      = CMD_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Commands handed over by the commit stage
    input  logic                           records_range_start,
    input  logic                           records_flush_start,
    input  logic            [        31:0] records_tag,
    input  record_op_kind_e                records_kind,
    input  logic            [RECORD_W-1:0] records_first,
    input  logic            [ COUNT_W-1:0] records_count,
    output logic                           records_full,
    output logic                           records_empty,

    // Oldest finished command, in hand-over order
    output logic        records_done_valid,
    input  logic        records_done_take,
    output completion_t records_done,

    output logic       cmd_rcache_op_valid,
    input  logic       cmd_rcache_op_ready,
    output record_op_t cmd_rcache_op,

    input logic                  rcache_cmd_done_valid,
    input logic [CMD_SLOT_W-1:0] rcache_cmd_done_slot,
    input logic                  rcache_cmd_done_exported,
    input logic                  rcache_cmd_done_ring_full,

    output logic cmd_rcache_flush_request,
    input  logic rcache_cmd_flush_done,
    input  logic rcache_cmd_packet_ahead
);

  logic                                            range_valid_q;
  record_op_t                                      range_op_q;
  logic            [    COUNT_W-1:0]               range_left_q;
  logic                                            flush_wait_q;
  logic                                            flush_request_q;
  logic                                            range_fire;
  logic                                            range_last;
  logic                                            range_offer;
  logic                                            range_issue;
  logic                                            flush_issue;

  // ===========================================================================
  // Queue
  // ===========================================================================

  // A command leaves its command slot when it is handed over, so the entry
  // keeps what its completion needs. Record operations carry the entry number
  // in their cmd_slot field.
  logic            [QUEUE_DEPTH-1:0]               entry_valid_q;
  logic            [QUEUE_DEPTH-1:0]               entry_flush_q;
  logic            [QUEUE_DEPTH-1:0]               entry_issued_q;
  logic            [QUEUE_DEPTH-1:0][        31:0] entry_tag_q;
  record_op_kind_e [QUEUE_DEPTH-1:0]               entry_kind_q;
  logic            [QUEUE_DEPTH-1:0][RECORD_W-1:0] entry_first_q;
  logic            [QUEUE_DEPTH-1:0][ COUNT_W-1:0] entry_count_q;
  logic            [QUEUE_DEPTH-1:0][ COUNT_W-1:0] entry_remaining_q;
  logic            [QUEUE_DEPTH-1:0][ COUNT_W-1:0] entry_exported_q;
  logic            [QUEUE_DEPTH-1:0]               entry_ring_full_q;

  logic            [    QUEUE_W-1:0]               tail_q;
  logic            [    QUEUE_W-1:0]               issue_q;
  logic            [    QUEUE_W-1:0]               head_q;
  logic                                            issue_active_q;
  logic                                            push;
  logic                                            issue_start;
  logic                                            issue_end;
  logic                                            head_done;

  assign push = records_range_start || records_flush_start;
  assign issue_start = entry_valid_q[issue_q] && !entry_issued_q[issue_q] && !issue_active_q;
  assign issue_end = range_last || (flush_wait_q && rcache_cmd_flush_done);
  assign range_issue = issue_start && !entry_flush_q[issue_q];
  assign flush_issue = issue_start && entry_flush_q[issue_q];
  assign head_done   = entry_valid_q[head_q] && entry_issued_q[head_q]
      && (entry_flush_q[head_q] || entry_remaining_q[head_q] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
      tail_q         <= '0;
      issue_q        <= '0;
      head_q         <= '0;
      issue_active_q <= 1'b0;
    end else begin
      if (push) begin
        entry_valid_q[tail_q]  <= 1'b1;
        entry_issued_q[tail_q] <= 1'b0;
        tail_q                 <= tail_q + 1'b1;
      end

      if (issue_start) begin
        issue_active_q <= 1'b1;
      end else if (issue_end) begin
        issue_active_q          <= 1'b0;
        entry_issued_q[issue_q] <= 1'b1;
        issue_q                 <= issue_q + 1'b1;
      end

      if (records_done_take) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_flush_q[tail_q] <= records_flush_start;
      entry_tag_q[tail_q]   <= records_tag;
      entry_kind_q[tail_q]  <= records_kind;
      entry_first_q[tail_q] <= records_first;
      entry_count_q[tail_q] <= records_count;
    end
  end

  // Done reports, one per issued operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_remaining_q <= '0;
      entry_exported_q  <= '0;
      entry_ring_full_q <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (push && tail_q == QUEUE_W'(e)) begin
          entry_remaining_q[e] <= records_flush_start ? '0 : records_count;
          entry_exported_q[e]  <= '0;
          entry_ring_full_q[e] <= 1'b0;
        end else if (rcache_cmd_done_valid && rcache_cmd_done_slot == QUEUE_W'(e)) begin
          entry_remaining_q[e] <= entry_remaining_q[e] - 1'b1;
          entry_exported_q[e]  <= entry_exported_q[e] + COUNT_W'(rcache_cmd_done_exported);
          entry_ring_full_q[e] <= entry_ring_full_q[e] || rcache_cmd_done_ring_full;
        end
      end
    end
  end

  always_comb begin
    records_done        = '0;
    records_done.tag    = entry_tag_q[head_q];
    records_done.status = entry_ring_full_q[head_q] ? STATUS_RING_FULL : STATUS_DONE;
    if (!entry_flush_q[head_q]) begin
      records_done.info = 64'(entry_exported_q[head_q]);
    end
  end

  assign records_done_valid = head_done;
  assign records_full       = entry_valid_q[tail_q];
  assign records_empty      = entry_valid_q == '0;

  // ===========================================================================
  // Pacing under packet load
  // ===========================================================================

  // An operation on a missing record holds a miss tracker for a DRAM round
  // trip, and at full packet rate the trackers have about one to spare. An
  // operation that waits out the record arbiter's age limit while packet
  // updates are offered beside it shows that they are backing up. A wait with
  // no packet update is the range's own misses holding the trackers, and
  // does not pace. For PACE_CYCLES after a paced wait the range offers one
  // operation per PACE_CYCLES. An offered operation stays valid until taken.
  // Both gaps count down to zero, so that their flops reset to zero.
  localparam int unsigned PACE_WAIT = RECORD_OP_AGE_LIMIT;
  localparam int unsigned PACE_CYCLES = 256;
  localparam int unsigned PACE_W = $clog2(PACE_CYCLES + 1);

  logic [PACE_W-1:0] wait_q;
  logic              wait_packet_q;
  logic [PACE_W-1:0] quiet_left_q;
  logic [PACE_W-1:0] spacing_left_q;
  logic              offer_held_q;
  logic              pace_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q         <= '0;
      wait_packet_q  <= 1'b0;
      quiet_left_q   <= '0;
      spacing_left_q <= '0;
      offer_held_q   <= 1'b0;
    end else begin
      if (!range_offer || cmd_rcache_op_ready) begin
        wait_q        <= '0;
        wait_packet_q <= 1'b0;
      end else begin
        if (wait_q != PACE_W'(PACE_WAIT)) begin
          wait_q <= wait_q + 1'b1;
        end
        if (rcache_cmd_packet_ahead) begin
          wait_packet_q <= 1'b1;
        end
      end

      if ((wait_q == PACE_W'(PACE_WAIT)) && wait_packet_q) begin
        quiet_left_q <= PACE_W'(PACE_CYCLES);
      end else if (quiet_left_q != '0) begin
        quiet_left_q <= quiet_left_q - 1'b1;
      end

      if (range_fire) begin
        spacing_left_q <= PACE_W'(PACE_CYCLES);
      end else if (spacing_left_q != '0) begin
        spacing_left_q <= spacing_left_q - 1'b1;
      end

      offer_held_q <= range_offer && !cmd_rcache_op_ready;
    end
  end

  assign pace_open   = (quiet_left_q == '0) || (spacing_left_q == '0);
  assign range_offer = range_valid_q && (pace_open || offer_held_q);

  // ===========================================================================
  // Range, one operation per record in index order
  // ===========================================================================

  assign range_fire  = range_offer && cmd_rcache_op_ready;
  assign range_last  = range_fire && (range_left_q == COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= 1'b0;
    end else if (range_issue) begin
      range_valid_q <= 1'b1;
    end else if (range_last) begin
      range_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start) begin
      range_op_q              <= '0;
      range_op_q.kind         <= entry_kind_q[issue_q];
      range_op_q.record_index <= entry_first_q[issue_q];
      range_op_q.cmd_slot     <= issue_q;
      range_left_q            <= entry_count_q[issue_q];
    end else if (range_fire) begin
      range_op_q.record_index <= range_op_q.record_index + 1'b1;
      range_left_q            <= range_left_q - 1'b1;
    end
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_request_q <= 1'b0;
      flush_wait_q    <= 1'b0;
    end else begin
      flush_request_q <= flush_issue;
      if (flush_issue) begin
        flush_wait_q <= 1'b1;
      end else if (rcache_cmd_flush_done) begin
        flush_wait_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cmd_rcache_op_valid      = range_offer;
  assign cmd_rcache_op            = range_op_q;
  assign cmd_rcache_flush_request = flush_request_q;

endmodule
