// =============================================================================
// nfm_rcache_arb.sv : record operation arbiter with age limit
// =============================================================================

module nfm_rcache_arb
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned CACHE_SET_COUNT = CACHE_SETS,
    localparam int unsigned SET_W           = $clog2(CACHE_SET_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Packet updates and fences from the record FIFO
    input  logic       fifo_arb_valid,
    input  record_op_t fifo_arb_op,
    output logic       arb_fifo_ready,

    // Command operations
    input  logic       cmd_arb_valid,
    input  record_op_t cmd_arb_op,
    output logic       arb_cmd_ready,

    // Timeout checks
    input  logic       scan_arb_valid,
    input  record_op_t scan_arb_op,
    output logic       arb_scan_ready,

    // Flush steps
    input  logic             flush_arb_valid,
    input  logic [SET_W-1:0] flush_arb_set,
    output logic             arb_flush_ready,
    input  logic             flush_arb_epoch,

    // Toward the tag stage
    output logic       arb_tag_valid,
    output rcache_op_t arb_tag_op,
    input  logic       tag_arb_ready,
    input  logic       tag_arb_room,
    input  logic       tag_arb_slot_room,

    // Fence marker passed
    output logic arb_cmd_fence_passed,

    // Packet update offered while a command operation waits
    output logic arb_cmd_packet_ahead
);

  typedef enum logic [1:0] {
    SOURCE_PACKET = 2'd0,
    SOURCE_CMD    = 2'd1,
    SOURCE_SCAN   = 2'd2,
    SOURCE_FLUSH  = 2'd3
  } source_e;

  // ===========================================================================
  // Age counters
  // ===========================================================================

  logic [AGE_W-1:0] cmd_age_q;
  logic [AGE_W-1:0] scan_age_q;
  logic [AGE_W-1:0] flush_age_q;
  logic             cmd_aged;
  logic             scan_aged;
  logic             flush_aged;

  assign cmd_aged   = cmd_age_q >= AGE_W'(AGE_LIMIT);
  assign scan_aged  = scan_age_q >= AGE_W'(AGE_LIMIT);
  assign flush_aged = flush_age_q >= AGE_W'(AGE_LIMIT);

  // ===========================================================================
  // Choice
  // ===========================================================================

  logic                      any_valid;
  logic                      cmd_valid;
  logic                      scan_valid;
  logic                      flush_valid;
  source_e                   source;

  // Sources other than packet updates wait while trackers or write-back
  // slots run short. One aged operation of theirs still passes every
  // ROOM_PASS_INTERVAL cycles, so that their wait has a bound under
  // all-miss traffic at line rate. It parks in T1 if it finds no room.
  logic    [ROOM_PASS_W-1:0] pass_count_q;
  logic                      pass_open;
  logic                      pass_take;

  assign pass_open   = pass_count_q == '1;
  assign cmd_valid   = cmd_arb_valid && (tag_arb_room || (pass_open && cmd_aged));
  assign scan_valid  = scan_arb_valid && (tag_arb_room || (pass_open && scan_aged));
  assign flush_valid = flush_arb_valid && (tag_arb_slot_room || (pass_open && flush_aged));
  assign any_valid   = fifo_arb_valid || cmd_valid || scan_valid || flush_valid;

  always_comb begin
    if (cmd_valid && cmd_aged) begin
      source = SOURCE_CMD;
    end else if (scan_valid && scan_aged) begin
      source = SOURCE_SCAN;
    end else if (flush_valid && flush_aged) begin
      source = SOURCE_FLUSH;
    end else if (fifo_arb_valid) begin
      source = SOURCE_PACKET;
    end else if (cmd_valid) begin
      source = SOURCE_CMD;
    end else if (scan_valid) begin
      source = SOURCE_SCAN;
    end else begin
      source = SOURCE_FLUSH;
    end
  end

  // A fence is consumed here and never reaches the tag stage
  logic take;
  logic fence;

  assign take = any_valid && tag_arb_ready;
  assign fence = (source == SOURCE_PACKET) && (fifo_arb_op.kind == ROP_FENCE);

  assign arb_fifo_ready = take && (source == SOURCE_PACKET);
  assign arb_cmd_ready = take && (source == SOURCE_CMD);
  assign arb_scan_ready = take && (source == SOURCE_SCAN);
  assign arb_flush_ready = take && (source == SOURCE_FLUSH);

  assign arb_tag_valid = any_valid && !fence;
  assign arb_cmd_fence_passed = take && fence;

  assign pass_take = ((arb_cmd_ready || arb_scan_ready) && !tag_arb_room)
      || (arb_flush_ready && !tag_arb_slot_room);

  // Tells the range pacing of the command engine that its operation waits
  // beside packet updates, not only for room. Registered, because the pacing
  // acts on waits of 32 cycles.
  logic packet_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_ahead_q <= 1'b0;
    end else begin
      packet_ahead_q <= cmd_arb_valid && !arb_cmd_ready && fifo_arb_valid
                     && (fifo_arb_op.kind != ROP_FENCE);
    end
  end

  assign arb_cmd_packet_ahead = packet_ahead_q;

  always_comb begin
    arb_tag_op            = '0;
    arb_tag_op.epoch      = flush_arb_epoch;
    arb_tag_op.flush_step = 1'b0;
    unique case (source)
      SOURCE_PACKET: arb_tag_op.op = fifo_arb_op;
      SOURCE_CMD:    arb_tag_op.op = cmd_arb_op;
      SOURCE_SCAN:   arb_tag_op.op = scan_arb_op;
      default: begin
        arb_tag_op.flush_step      = 1'b1;
        arb_tag_op.op.record_index = RECORD_W'(flush_arb_set);
      end
    endcase
  end

  // ===========================================================================
  // Age and room pass update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_age_q    <= '0;
      scan_age_q   <= '0;
      flush_age_q  <= '0;
      pass_count_q <= '0;
    end else begin
      if (pass_take) begin
        pass_count_q <= '0;
      end else if (!pass_open) begin
        pass_count_q <= pass_count_q + 1'b1;
      end
      if (arb_cmd_ready || !cmd_arb_valid) begin
        cmd_age_q <= '0;
      end else if (!cmd_aged) begin
        cmd_age_q <= cmd_age_q + 1'b1;
      end
      if (arb_scan_ready || !scan_arb_valid) begin
        scan_age_q <= '0;
      end else if (!scan_aged) begin
        scan_age_q <= scan_age_q + 1'b1;
      end
      if (arb_flush_ready || !flush_arb_valid) begin
        flush_age_q <= '0;
      end else if (!flush_aged) begin
        flush_age_q <= flush_age_q + 1'b1;
      end
    end
  end

endmodule
