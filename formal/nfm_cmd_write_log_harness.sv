// =============================================================================
// nfm_cmd_write_log_harness.sv : sticky touched flag of the write log
// =============================================================================

// One slot reads one set, stores it some cycles later and then keeps it. A
// slot write to the set taken after the read left must set the touched flag
// two cycles later, once the set is stored. Conversely the flag is set only
// by such a write or by a read that more writes passed than the log holds. A
// write is taken in every cycle, a slot write or another kind, so the log is
// refilled within its depth and the proof closes by induction. The log
// treats all ways and index values alike, so a set of index 0 in every way
// and four bits of write index give every case.
module nfm_cmd_write_log_harness
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,

    input logic                     log_write_slot,
    input logic [  EXACT_WAY_W-1:0] log_write_way,
    input logic [EXACT_INDEX_W-1:0] log_write_index,
    input logic                     read_issue,
    input logic                     read_store
);

  localparam int unsigned SLOTS = CMD_OVERLAP;

  // ===========================================================================
  // Reset and the read of slot 0
  // ===========================================================================

  logic                     rst_n;
  logic                     out_q;
  logic                     held_q;
  logic [WRITE_COUNT_W-1:0] since_q;
  logic [WRITE_COUNT_W-1:0] since_next;

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  always_comb begin
    assume (log_write_index < EXACT_INDEX_W'(16));
    assume (!(read_issue && read_store));
    if (!out_q) begin
      assume (!read_store);
    end
  end

  // Writes taken since the read left, saturating past the log depth. A write
  // in the cycle of the issue is ahead of the read.
  assign since_next = since_q + WRITE_COUNT_W'(since_q <= WRITE_COUNT_W'(WRITE_LOG_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q   <= 1'b0;
      held_q  <= 1'b0;
      since_q <= '0;
    end else if (read_issue) begin
      out_q   <= 1'b1;
      held_q  <= 1'b0;
      since_q <= '0;
    end else begin
      since_q <= since_next;
      if (read_store) begin
        out_q  <= 1'b0;
        held_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [SLOTS-1:0]                                                     slot_touched;
  logic [SLOTS-1:0][SEARCH_SETS-1:0][ EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] slot_sets;
  logic [SLOTS-1:0][SEARCH_SETS-1:0]                                    slot_set_valid;

  always_comb begin
    slot_sets         = '0;
    slot_set_valid    = '0;
    slot_set_valid[0] = SEARCH_SETS'(held_q);
  end

  nfm_cmd_write_log u_write_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .log_write_valid   (rst_n),
      .log_write_slot    (log_write_slot),
      .log_write_way     (log_write_way),
      .log_write_index   (log_write_index),
      .slot_clear        (SLOTS'(read_issue)),
      .slot_held         (SLOTS'(held_q)),
      .slot_sets         (slot_sets),
      .slot_set_valid    (slot_set_valid),
      .set_store         (read_store),
      .set_store_slot    ('0),
      .set_store_index   ('0),
      .set_store_writes  (since_next),
      .slot_touched      (slot_touched),
      .newest_pending    (),
      .store_pending     (),
      .store_pending_slot()
  );

  // ===========================================================================
  // Writes seen since the read
  // ===========================================================================

  logic written_q;
  logic written_late_q;
  logic overflow_q;
  logic held_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n || read_issue) begin
      written_q      <= 1'b0;
      written_late_q <= 1'b0;
      overflow_q     <= 1'b0;
      held_late_q    <= 1'b0;
    end else begin
      written_q      <= written_q || (log_write_slot && log_write_index == '0);
      written_late_q <= written_q;
      overflow_q     <= overflow_q || (read_store && since_next > WRITE_COUNT_W'(WRITE_LOG_DEPTH));
      held_late_q    <= held_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      if (held_late_q && written_late_q) begin
        a_write_seen : assert (slot_touched[0]);
      end
      if (slot_touched[0]) begin
        a_write_exact : assert (written_q || overflow_q);
      end
      a_other_slots : assert (slot_touched[SLOTS-1:1] == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_write_while_out : cover (held_late_q && written_late_q && since_q == WRITE_COUNT_W'(8)
                                 && !overflow_q);
      c_overflow : cover (held_q && overflow_q);
      c_not_touched : cover (held_late_q && !slot_touched[0] && since_q > WRITE_COUNT_W'(WRITE_LOG_DEPTH));
    end
  end

endmodule
