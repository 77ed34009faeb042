// =============================================================================
// nfm_cmd_records.sv : record range and flush issue
// =============================================================================

module nfm_cmd_records
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned RECORD_COUNT = RECORDS,
    localparam int unsigned COUNT_W      = $clog2(RECORD_COUNT) + 1
) (
    input logic clk,
    input logic rst_n,

    // Commands handed over by the commit stage
    input  logic                             records_range_start,
    input  logic                             records_flush_start,
    input  logic            [CMD_SLOT_W-1:0] records_slot,
    input  record_op_kind_e                  records_kind,
    input  logic            [  RECORD_W-1:0] records_first,
    input  logic            [   COUNT_W-1:0] records_count,
    output logic                             records_busy,
    output logic                             records_flush_finish,
    output logic            [CMD_SLOT_W-1:0] records_flush_slot,

    output logic       cmd_rcache_op_valid,
    input  logic       cmd_rcache_op_ready,
    output record_op_t cmd_rcache_op,

    output logic cmd_rcache_flush_request,
    input  logic rcache_cmd_flush_done
);

  logic                        range_valid_q;
  record_op_t                  range_op_q;
  logic       [   COUNT_W-1:0] range_left_q;
  logic                        flush_wait_q;
  logic                        flush_request_q;
  logic       [CMD_SLOT_W-1:0] flush_slot_q;
  logic                        range_fire;
  logic                        range_last;
  logic                        range_offer;

  // ===========================================================================
  // Pacing under packet load
  // ===========================================================================

  // An operation on a missing record holds a miss tracker for a DRAM round
  // trip, and at full packet rate the trackers have about one to spare. An
  // operation that waits PACE_WAIT cycles at the record arbiter shows that
  // packet updates are backing up. For PACE_CYCLES after such a wait the range
  // offers one operation per PACE_CYCLES. An offered operation stays
  // valid until taken.
  localparam int unsigned PACE_WAIT = 32;
  localparam int unsigned PACE_CYCLES = 256;
  localparam int unsigned PACE_W = $clog2(PACE_CYCLES + 1);

  logic [PACE_W-1:0] wait_q;
  logic [PACE_W-1:0] quiet_q;
  logic [PACE_W-1:0] spacing_q;
  logic              offer_held_q;
  logic              pace_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q       <= '0;
      quiet_q      <= PACE_W'(PACE_CYCLES);
      spacing_q    <= PACE_W'(PACE_CYCLES);
      offer_held_q <= 1'b0;
    end else begin
      if (!range_offer || cmd_rcache_op_ready) begin
        wait_q <= '0;
      end else if (wait_q != PACE_W'(PACE_WAIT)) begin
        wait_q <= wait_q + 1'b1;
      end

      if (wait_q == PACE_W'(PACE_WAIT)) begin
        quiet_q <= '0;
      end else if (quiet_q != PACE_W'(PACE_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (range_fire) begin
        spacing_q <= '0;
      end else if (spacing_q != PACE_W'(PACE_CYCLES)) begin
        spacing_q <= spacing_q + 1'b1;
      end

      offer_held_q <= range_offer && !cmd_rcache_op_ready;
    end
  end

  assign pace_open   = (quiet_q == PACE_W'(PACE_CYCLES)) || (spacing_q == PACE_W'(PACE_CYCLES));
  assign range_offer = range_valid_q && (pace_open || offer_held_q);

  // ===========================================================================
  // Range, one operation per record in index order
  // ===========================================================================

  assign range_fire  = range_offer && cmd_rcache_op_ready;
  assign range_last  = range_fire && (range_left_q == COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= 1'b0;
    end else if (records_range_start) begin
      range_valid_q <= 1'b1;
    end else if (range_last) begin
      range_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (records_range_start) begin
      range_op_q              <= '0;
      range_op_q.kind         <= records_kind;
      range_op_q.record_index <= records_first;
      range_op_q.cmd_slot     <= records_slot;
      range_left_q            <= records_count;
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
      flush_request_q <= records_flush_start;
      if (records_flush_start) begin
        flush_wait_q <= 1'b1;
      end else if (rcache_cmd_flush_done) begin
        flush_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (records_flush_start) begin
      flush_slot_q <= records_slot;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign records_busy             = range_valid_q || flush_wait_q;
  assign records_flush_finish     = flush_wait_q && rcache_cmd_flush_done;
  assign records_flush_slot       = flush_slot_q;
  assign cmd_rcache_op_valid      = range_offer;
  assign cmd_rcache_op            = range_op_q;
  assign cmd_rcache_flush_request = flush_request_q;

endmodule
