// =============================================================================
// nfm_rcache_park.sv : parked misses beside the tag stage
// =============================================================================

module nfm_rcache_park
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned CACHE_SET_COUNT = CACHE_SETS,
    parameter  int unsigned RECORD_COUNT    = RECORDS,
    parameter  int unsigned ENTRY_COUNT     = PARK_COUNT,
    localparam int unsigned SET_W           = $clog2(CACHE_SET_COUNT),
    localparam int unsigned INDEX_W         = $clog2(RECORD_COUNT),
    localparam int unsigned ENTRY_W         = $clog2(ENTRY_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // T0 compare, registered into T1
    input  logic [    INDEX_W-1:0] tag_park_lookup_record,
    output logic [ENTRY_COUNT-1:0] park_tag_lookup_record_hits,
    output logic [ENTRY_COUNT-1:0] park_tag_lookup_set_hits,
    output logic [ENTRY_COUNT-1:0] park_tag_claim,
    input  logic [ENTRY_COUNT-1:0] tag_park_set_hits,

    // T1 park, return and release
    output logic       [ENTRY_W-1:0] park_tag_free_index,
    output logic                     park_tag_space,
    input  logic                     tag_park_write,
    input  logic                     tag_park_ready,
    input  logic                     tag_park_resource,
    input  logic                     tag_park_alone,
    output logic                     park_tag_resource_wait,
    input  rcache_op_t               tag_park_op,
    input  logic                     tag_park_repark,
    input  logic                     tag_park_way,
    input  logic                     tag_park_release,
    input  logic       [ENTRY_W-1:0] tag_park_index,

    // Retry into T0
    output logic                     park_tag_retry_valid,
    output rcache_op_t               park_tag_retry_op,
    output logic       [ENTRY_W-1:0] park_tag_retry_index,
    input  logic                     tag_park_retry_take,

    // Ways and write-backs that become free
    input logic               track_park_release_valid,
    input logic [  SET_W-1:0] track_park_release_set,
    input logic               wb_park_release_valid,
    input logic [INDEX_W-1:0] wb_park_release_record,
    input logic [  SET_W-1:0] wb_park_release_set
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  localparam int unsigned CLAIM_W = $clog2(PARK_CLAIM_RETRIES + 1);

  logic       [ENTRY_COUNT-1:0]                  valid_q;
  logic       [ENTRY_COUNT-1:0]                  ready_q;
  logic       [ENTRY_COUNT-1:0]                  tried_q;
  logic       [ENTRY_COUNT-1:0]                  resource_q;
  logic       [ENTRY_COUNT-1:0]                  claim_q;
  logic       [ENTRY_COUNT-1:0][    CLAIM_W-1:0] retries_q;
  logic       [ENTRY_COUNT-1:0][ENTRY_COUNT-1:0] behind_q;
  rcache_op_t                                    op_q       [ENTRY_COUNT];
  logic                                          busy_q;
  logic                                          space_q;

  logic       [ENTRY_COUNT-1:0]                  same_set;
  logic       [ENTRY_COUNT-1:0]                  eligible;
  logic       [      ENTRY_W:0]                  free_count;
  // The reserve keeps an entry free for T1, and the bound checker reads this
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    ENTRY_W-1:0]                  free_index;

  // The T1 operation was compared in T0, and the tag stage merged the entry
  // written and the entry released in that cycle.
  always_comb begin
    for (int i = 0; i < ENTRY_COUNT; i++) begin
      park_tag_lookup_record_hits[i] = valid_q[i]
          && (op_q[i].op.record_index[INDEX_W-1:0] == tag_park_lookup_record);
      park_tag_lookup_set_hits[i] = valid_q[i]
          && (op_q[i].op.record_index[SET_W-1:0] == tag_park_lookup_record[SET_W-1:0]);
      eligible[i] = valid_q[i] && ((behind_q[i] & valid_q) == '0);
    end
  end

  assign same_set = tag_park_set_hits & valid_q;

  always_comb begin
    free_count = '0;
    free_valid = 1'b0;
    free_index = '0;
    for (int i = ENTRY_COUNT - 1; i >= 0; i--) begin
      free_count += (ENTRY_W + 1)'(!valid_q[i]);
      if (!valid_q[i]) begin
        free_valid = 1'b1;
        free_index = ENTRY_W'(i);
      end
    end
  end

  assign park_tag_free_index    = free_index;

  // The count is a cycle old. The reserve covers the skid register, T0 and
  // T1, and one more operation taken on the old count.
  assign park_tag_space         = space_q;

  // An entry parked for a tracker, a chain entry or a write-back slot
  assign park_tag_resource_wait = |(valid_q & resource_q);

  // A miss that has retried PARK_CLAIM_RETRIES times without a way holds its
  // set, and new operations on the set park behind it
  assign park_tag_claim         = valid_q & claim_q;

  // ===========================================================================
  // Wake events
  // ===========================================================================

  // Events pass two registers. The tag stage forms its masks one cycle
  // ahead of T1, so a miss parked on a tracker or slot freed in the cycle
  // before its decision is written one cycle after the event, and the event
  // must still find it.
  logic               track_event_q;
  logic [  SET_W-1:0] track_event_set_q;
  logic               wb_event_q;
  logic [  SET_W-1:0] wb_event_set_q;
  logic [INDEX_W-1:0] wb_event_record_q;
  logic               track_late_q;
  logic [  SET_W-1:0] track_late_set_q;
  logic               wb_late_q;
  logic [  SET_W-1:0] wb_late_set_q;
  logic [INDEX_W-1:0] wb_late_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_event_q <= 1'b0;
      wb_event_q    <= 1'b0;
      track_late_q  <= 1'b0;
      wb_late_q     <= 1'b0;
    end else begin
      track_event_q <= track_park_release_valid;
      wb_event_q    <= wb_park_release_valid;
      track_late_q  <= track_event_q;
      wb_late_q     <= wb_event_q;
    end
  end

  always_ff @(posedge clk) begin
    if (track_park_release_valid) begin
      track_event_set_q <= track_park_release_set;
    end
    if (wb_park_release_valid) begin
      wb_event_set_q    <= wb_park_release_set;
      wb_event_record_q <= wb_park_release_record;
    end
    if (track_event_q) begin
      track_late_set_q <= track_event_set_q;
    end
    if (wb_event_q) begin
      wb_late_set_q    <= wb_event_set_q;
      wb_late_record_q <= wb_event_record_q;
    end
  end

  logic [ENTRY_COUNT-1:0] wake;

  always_comb begin
    for (int i = 0; i < ENTRY_COUNT; i++) begin
      wake[i] = valid_q[i] && ((track_late_q
          && (op_q[i].op.record_index[SET_W-1:0] == track_late_set_q)) || (wb_late_q
          && ((op_q[i].op.record_index[SET_W-1:0] == wb_late_set_q)
          || (op_q[i].op.record_index[INDEX_W-1:0] == wb_late_record_q))));
    end
    // The entries behind a retry that leaves may take the way it leaves free
    if (tag_park_release) begin
      wake = wake | same_set;
    end
  end

  // ===========================================================================
  // Retry choice
  // ===========================================================================

  // Each ready entry is tried once before any is tried again, so that a set
  // woken often cannot starve the others.
  logic [ENTRY_COUNT-1:0] candidates;
  logic [ENTRY_COUNT-1:0] untried;
  logic [ENTRY_COUNT-1:0] pick;
  logic [    ENTRY_W-1:0] pick_index;

  assign candidates = eligible & ready_q;
  assign untried    = candidates & ~tried_q;
  assign pick       = (untried != '0) ? untried : candidates;

  always_comb begin
    pick_index = '0;
    for (int i = ENTRY_COUNT - 1; i >= 0; i--) begin
      if (pick[i]) begin
        pick_index = ENTRY_W'(i);
      end
    end
  end

  assign park_tag_retry_valid = !busy_q && (candidates != '0);
  assign park_tag_retry_op    = op_q[pick_index];
  assign park_tag_retry_index = pick_index;

  // ===========================================================================
  // Updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      ready_q    <= '0;
      tried_q    <= '0;
      resource_q <= '0;
      claim_q    <= '0;
      retries_q  <= '0;
      busy_q     <= 1'b0;
      space_q    <= 1'b0;
    end else begin
      space_q <= free_count > (ENTRY_W + 1)'(PARK_RESERVE);

      if (tag_park_retry_take) begin
        busy_q  <= 1'b1;
        tried_q <= ((untried != '0) ? tried_q : '0) | (ENTRY_COUNT'(1) << pick_index);
      end else if (tag_park_release || tag_park_repark) begin
        busy_q <= 1'b0;
      end

      // A wake in the cycle of the take wins, so the retry runs again
      ready_q <= (ready_q & ~(tag_park_retry_take ? ENTRY_COUNT'(1) << pick_index : '0)) | wake;

      if (tag_park_repark) begin
        resource_q[tag_park_index] <= tag_park_resource;
        if (tag_park_ready) begin
          ready_q[tag_park_index] <= 1'b1;
        end
        if (tag_park_way && !claim_q[tag_park_index]) begin
          retries_q[tag_park_index] <= retries_q[tag_park_index] + 1'b1;
          if (retries_q[tag_park_index] == CLAIM_W'(PARK_CLAIM_RETRIES - 1)) begin
            claim_q[tag_park_index] <= 1'b1;
          end
        end
      end
      if (tag_park_release) begin
        valid_q[tag_park_index] <= 1'b0;
      end
      if (tag_park_write) begin
        valid_q[free_index]    <= 1'b1;
        ready_q[free_index]    <= tag_park_ready;
        tried_q[free_index]    <= 1'b0;
        resource_q[free_index] <= tag_park_resource;
        claim_q[free_index]    <= 1'b0;
        retries_q[free_index]  <= '0;
      end
    end
  end

  // An entry waits behind every older entry of its set. A reused entry is
  // younger than all others, so its column is cleared when it is written. A
  // hit or chain join parked for room waits for no other entry, because it
  // had already passed the parked misses of its set. A returning flush step
  // brings the ways it has written.
  always_ff @(posedge clk) begin
    if (tag_park_repark) begin
      op_q[tag_park_index] <= tag_park_op;
    end
    if (tag_park_write) begin
      op_q[free_index] <= tag_park_op;
      for (int i = 0; i < ENTRY_COUNT; i++) begin
        behind_q[i][free_index] <= 1'b0;
      end
      behind_q[free_index] <= tag_park_alone ? '0 : same_set;
    end
  end

endmodule
