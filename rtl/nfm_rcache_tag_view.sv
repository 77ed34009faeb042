// =============================================================================
// nfm_rcache_tag_view.sv : T0 view of the set for the tag decision
// =============================================================================

module nfm_rcache_tag_view
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned CACHE_SET_COUNT = CACHE_SETS,
    parameter  int unsigned CACHE_WAY_COUNT = CACHE_WAYS,
    parameter  int unsigned TRACKER_COUNT   = TRACKERS,
    parameter  int unsigned RECORD_COUNT    = RECORDS,
    localparam int unsigned SET_W           = $clog2(CACHE_SET_COUNT),
    localparam int unsigned WAY_W           = $clog2(CACHE_WAY_COUNT),
    localparam int unsigned INDEX_W         = $clog2(RECORD_COUNT),
    localparam int unsigned TAG_W           = INDEX_W - SET_W,
    localparam int unsigned TRACKER_INDEX_W = $clog2(TRACKER_COUNT),
    localparam int unsigned SLOT_COUNT      = TRACKER_COUNT,
    localparam int unsigned CHAIN_COUNT_W   = $clog2(2 * TRACKER_COUNT) + 1,
    localparam int unsigned PARK_ENTRIES    = park_entries(TRACKER_COUNT),
    localparam int unsigned PARK_INDEX_W    = $clog2(PARK_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Operation in T0 and the decision of T1 in this cycle
    input logic       [        INDEX_W-1:0] tag_view_record,
    input logic                             tag_view_flush_step,
    input logic       [CACHE_WAY_COUNT-1:0] tag_view_flush_done,
    input logic                             tag_view_t1_valid,
    input logic       [        INDEX_W-1:0] tag_view_t1_record,
    input logic                             tag_view_miss,
    input logic                             tag_view_flush_line,
    input logic       [          WAY_W-1:0] tag_view_victim_way,
    input logic       [          WAY_W-1:0] tag_view_flush_way,
    input logic                             tag_view_evict_valid,
    input logic       [          TAG_W-1:0] tag_view_evict_tag,
    input logic                             tag_view_park_write,
    input logic                             tag_view_park_release,
    input logic       [   PARK_INDEX_W-1:0] tag_view_park_free_index,
    input logic       [   PARK_INDEX_W-1:0] tag_view_park_index,
    input logic                             tag_track_alloc_valid,
    input logic                             tag_track_join_valid,
    input logic       [TRACKER_INDEX_W-1:0] tag_track_join_id,
    input logic                             tag_data_valid,
    // Only the way of the line is read
    /* verilator lint_off UNUSEDSIGNAL */
    input data_item_t                       tag_data_item,
    /* verilator lint_on UNUSEDSIGNAL */

    // Miss trackers
    input logic [  TRACKER_COUNT-1:0]                    track_tag_valid,
    input logic [  TRACKER_COUNT-1:0][      INDEX_W-1:0] track_tag_record,
    input logic [  TRACKER_COUNT-1:0][       LINE_W-1:0] track_tag_line,
    input logic [  TRACKER_COUNT-1:0][CHAIN_COUNT_W-1:0] track_tag_count,
    input logic [TRACKER_INDEX_W-1:0]                    track_tag_current_id,
    input logic [TRACKER_INDEX_W-1:0]                    track_tag_free_id,
    input logic                                          track_tag_pop_valid,
    input logic                                          track_tag_release_valid,
    input logic [TRACKER_INDEX_W-1:0]                    track_tag_release_id,
    input logic                                          track_tag_flight_valid,
    // Line bits above the set are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         LINE_W-1:0]                    track_tag_flight_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write-back buffer
    input logic [SLOT_COUNT-1:0]              wb_tag_valid,
    input logic [SLOT_COUNT-1:0][INDEX_W-1:0] wb_tag_record,
    input logic [SLOT_COUNT-1:0]              wb_tag_keep,
    input logic [SLOT_COUNT-1:0][ LINE_W-1:0] wb_tag_line,

    // Lines held between tag check and data write
    input logic [DATA_FLIGHT-1:0]             data_tag_flight_valid,
    input logic [DATA_FLIGHT-1:0][LINE_W-1:0] data_tag_flight_line,
    input logic [EXEC_STAGES-1:0]             exec_tag_flight_valid,
    input logic [EXEC_STAGES-1:0][LINE_W-1:0] exec_tag_flight_line,

    // Dirty marking from nfm_exec, whose line bits above the set are zero at
    // reduced sizes
    input logic              exec_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_W-1:0] exec_write_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              exec_write_dirty,

    // Parked entries
    input logic [PARK_ENTRIES-1:0] park_view_record_hits,
    input logic [PARK_ENTRIES-1:0] park_view_set_hits,
    input logic [PARK_ENTRIES-1:0] park_view_claim,

    // View registered for T1
    output logic [CACHE_WAY_COUNT-1:0] view_tag_set_valid,
    output logic [CACHE_WAY_COUNT-1:0] view_tag_set_dirty,
    output logic [CACHE_WAY_COUNT-1:0] view_tag_avail,
    output logic                       view_tag_victim_any,
    output logic                       view_tag_invalid_any,
    output logic [          WAY_W-1:0] view_tag_invalid_way,
    output logic                       view_tag_flight_only,
    output logic                       view_tag_flush_ready_any,
    output logic                       view_tag_flush_candidates_any,
    output logic [          WAY_W-1:0] view_tag_flush_way,
    output logic                       view_tag_flush_more,
    output logic                       view_tag_flush_more_ready,
    output logic                       view_tag_tracker_match,
    output logic [TRACKER_INDEX_W-1:0] view_tag_tracker_id,
    output logic                       view_tag_count_zero,
    output logic                       view_tag_count_one,
    output logic                       view_tag_wb_match,
    output logic                       view_tag_evict,
    output logic [          TAG_W-1:0] view_tag_evict_tag,
    output logic                       view_tag_park_record,
    output logic                       view_tag_park_set,
    output logic                       view_tag_park_claim,
    output logic [   PARK_ENTRIES-1:0] view_tag_park_set_hits
);

  // ===========================================================================
  // Line state
  // ===========================================================================

  logic [CACHE_SET_COUNT-1:0][CACHE_WAY_COUNT-1:0] valid_q;
  logic [CACHE_SET_COUNT-1:0][CACHE_WAY_COUNT-1:0] dirty_q;
  logic [          SET_W-1:0]                      t1_set;

  assign t1_set = tag_view_t1_record[SET_W-1:0];

  // A clear from the tag stage wins over a set from nfm_exec in one cycle,
  // because the write-back read issued next cycle returns the new data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else begin
      if (exec_write_valid && exec_write_dirty) begin
        dirty_q[exec_write_line[WAY_W+:SET_W]][exec_write_line[WAY_W-1:0]] <= 1'b1;
      end
      if (tag_view_miss) begin
        valid_q[t1_set][tag_view_victim_way] <= 1'b1;
        dirty_q[t1_set][tag_view_victim_way] <= 1'b0;
      end
      if (tag_view_flush_line) begin
        dirty_q[t1_set][tag_view_flush_way] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // T0 view of the set
  // ===========================================================================

  logic [          SET_W-1:0] t0_set;
  logic [        INDEX_W-1:0] t0_index;
  logic                       t0_same_set;
  logic                       t0_same_record;
  logic [CACHE_WAY_COUNT-1:0] victim_mask;
  logic [CACHE_WAY_COUNT-1:0] flush_mask;
  logic [CACHE_WAY_COUNT-1:0] t0_valid;
  logic [CACHE_WAY_COUNT-1:0] t0_dirty;
  logic [CACHE_WAY_COUNT-1:0] t0_held;
  logic [CACHE_WAY_COUNT-1:0] t0_keep;
  logic [CACHE_WAY_COUNT-1:0] t0_flight;
  logic [CACHE_WAY_COUNT-1:0] t0_avail;
  logic [CACHE_WAY_COUNT-1:0] t0_invalid_avail;
  logic [          WAY_W-1:0] t0_invalid_way;
  logic [CACHE_WAY_COUNT-1:0] t0_flush_candidates;
  logic [CACHE_WAY_COUNT-1:0] t0_flush_ready;
  logic [          WAY_W-1:0] t0_flush_way;
  logic [CACHE_WAY_COUNT-1:0] t0_flush_rest;

  assign t0_set         = tag_view_record[SET_W-1:0];
  assign t0_index       = tag_view_record;
  assign t0_same_set    = tag_view_t1_valid && (t0_set == tag_view_t1_record[SET_W-1:0]);
  assign t0_same_record = tag_view_t1_valid && (t0_index == tag_view_t1_record);
  assign victim_mask    = CACHE_WAY_COUNT'(1) << tag_view_victim_way;
  assign flush_mask     = CACHE_WAY_COUNT'(1) << tag_view_flush_way;

  // Valid and dirty bits; a clear from T1 wins over a set from nfm_exec
  always_comb begin
    t0_valid = valid_q[t0_set];
    t0_dirty = dirty_q[t0_set];
    if (exec_write_valid && exec_write_dirty && (exec_write_line[WAY_W+:SET_W] == t0_set)) begin
      t0_dirty[exec_write_line[WAY_W-1:0]] = 1'b1;
    end
    if (t0_same_set && tag_view_miss) begin
      t0_valid = t0_valid | victim_mask;
      t0_dirty = t0_dirty & ~victim_mask;
    end
    if (t0_same_set && tag_view_flush_line) begin
      t0_dirty = t0_dirty & ~flush_mask;
    end
  end

  // Ways that cannot be victims
  always_comb begin
    t0_held   = '0;
    t0_keep   = '0;
    t0_flight = '0;
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      if (track_tag_valid[t] && (track_tag_line[t][WAY_W+:SET_W] == t0_set)) begin
        t0_held[track_tag_line[t][WAY_W-1:0]] = 1'b1;
      end
    end
    if (t0_same_set && tag_track_alloc_valid) begin
      t0_held = t0_held | victim_mask;
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (wb_tag_valid[s] && wb_tag_keep[s] && (wb_tag_line[s][WAY_W+:SET_W] == t0_set)) begin
        t0_keep[wb_tag_line[s][WAY_W-1:0]] = 1'b1;
      end
    end
    if (t0_same_set && tag_view_flush_line) begin
      t0_keep = t0_keep | flush_mask;
    end
    for (int i = 0; i < DATA_FLIGHT; i++) begin
      if (data_tag_flight_valid[i] && (data_tag_flight_line[i][WAY_W+:SET_W] == t0_set)) begin
        t0_flight[data_tag_flight_line[i][WAY_W-1:0]] = 1'b1;
      end
    end
    for (int i = 0; i < EXEC_STAGES; i++) begin
      if (exec_tag_flight_valid[i] && (exec_tag_flight_line[i][WAY_W+:SET_W] == t0_set)) begin
        t0_flight[exec_tag_flight_line[i][WAY_W-1:0]] = 1'b1;
      end
    end
    if (track_tag_flight_valid && (track_tag_flight_line[WAY_W+:SET_W] == t0_set)) begin
      t0_flight[track_tag_flight_line[WAY_W-1:0]] = 1'b1;
    end
    if (t0_same_set && tag_data_valid) begin
      t0_flight[tag_data_item.line[WAY_W-1:0]] = 1'b1;
    end
  end

  assign t0_avail         = ~(t0_held | t0_flight | t0_keep);
  assign t0_invalid_avail = t0_avail & ~t0_valid;

  always_comb begin
    t0_invalid_way = '0;
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      if (t0_invalid_avail[w]) begin
        t0_invalid_way = WAY_W'(w);
      end
    end
  end

  // Flush step: each dirty way once, lines still in flight to DRAM wait
  always_comb begin
    t0_flush_candidates = t0_valid & t0_dirty;
    if (tag_view_flush_step) begin
      t0_flush_candidates = t0_flush_candidates & ~tag_view_flush_done;
    end
    t0_flush_ready = t0_flush_candidates & ~t0_keep;
    t0_flush_way   = '0;
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      if (t0_flush_ready[w]) begin
        t0_flush_way = WAY_W'(w);
      end
    end
    t0_flush_rest = t0_flush_candidates & ~(CACHE_WAY_COUNT'(1) << t0_flush_way);
  end

  // Trackers of the record, without the one released in this cycle
  logic [  TRACKER_COUNT-1:0] t0_tracker_vector;
  logic [TRACKER_INDEX_W-1:0] t0_tracker_id;
  logic [  CHAIN_COUNT_W-1:0] t0_tracker_count;
  logic                       t0_tracker_joined;
  logic                       t0_tracker_popped;
  logic                       t0_count_zero;
  logic                       t0_count_one;

  always_comb begin
    t0_tracker_id    = '0;
    t0_tracker_count = '0;
    for (int t = TRACKER_COUNT - 1; t >= 0; t--) begin
      t0_tracker_vector[t] = track_tag_valid[t] && (track_tag_record[t] == t0_index)
          && !(track_tag_release_valid && (track_tag_release_id == TRACKER_INDEX_W'(t)));
      if (t0_tracker_vector[t]) begin
        t0_tracker_id = TRACKER_INDEX_W'(t);
      end
      t0_tracker_count = t0_tracker_count | (t0_tracker_vector[t] ? track_tag_count[t] : '0);
    end
  end

  // The join and the pop of this cycle come late, so they only select
  // between flags formed on the old count
  assign t0_tracker_joined = tag_track_join_valid && (tag_track_join_id == t0_tracker_id);
  assign t0_tracker_popped = track_tag_pop_valid && (track_tag_current_id == t0_tracker_id);

  always_comb begin
    unique case ({
      t0_tracker_joined, t0_tracker_popped
    })
      2'b01: begin
        t0_count_zero = t0_tracker_count == CHAIN_COUNT_W'(1);
        t0_count_one  = t0_tracker_count == CHAIN_COUNT_W'(2);
      end
      2'b10: begin
        t0_count_zero = 1'b0;
        t0_count_one  = t0_tracker_count == '0;
      end
      default: begin
        t0_count_zero = t0_tracker_count == '0;
        t0_count_one  = t0_tracker_count == CHAIN_COUNT_W'(1);
      end
    endcase
  end

  // Write-back slots of the record
  logic t0_wb_match;

  always_comb begin
    t0_wb_match = 1'b0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      t0_wb_match = t0_wb_match || (wb_tag_valid[s] && (wb_tag_record[s] == t0_index));
    end
  end

  // Parked entries of the record and the set
  logic [PARK_ENTRIES-1:0] park_written;
  logic [PARK_ENTRIES-1:0] park_released;
  logic [PARK_ENTRIES-1:0] t0_park_record_hits;
  logic [PARK_ENTRIES-1:0] t0_park_set_hits;
  logic [PARK_ENTRIES-1:0] t0_park_claim_hits;

  assign park_written = tag_view_park_write ? PARK_ENTRIES'(1) << tag_view_park_free_index : '0;
  assign park_released = tag_view_park_release ? PARK_ENTRIES'(1) << tag_view_park_index : '0;
  assign t0_park_record_hits = (park_view_record_hits & ~park_released)
      | (t0_same_record ? park_written : '0);
  assign t0_park_set_hits = (park_view_set_hits & ~park_released)
      | (t0_same_set ? park_written : '0);
  assign t0_park_claim_hits = park_view_set_hits & park_view_claim & ~park_released;

  // ===========================================================================
  // T1 registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    view_tag_set_valid            <= t0_valid;
    view_tag_set_dirty            <= t0_valid & t0_dirty;
    view_tag_avail                <= t0_avail;
    view_tag_victim_any           <= |t0_avail;
    view_tag_invalid_any          <= |t0_invalid_avail;
    view_tag_invalid_way          <= t0_invalid_way;
    view_tag_flight_only          <= |(t0_flight & ~(t0_held | t0_keep));
    view_tag_flush_ready_any      <= |t0_flush_ready;
    view_tag_flush_candidates_any <= |t0_flush_candidates;
    view_tag_flush_way            <= t0_flush_way;
    view_tag_flush_more           <= |t0_flush_rest;
    view_tag_flush_more_ready     <= |(t0_flush_rest & ~t0_keep);
    view_tag_wb_match             <= t0_wb_match;
    view_tag_evict                <= t0_same_set && tag_view_evict_valid;
    view_tag_evict_tag            <= tag_view_evict_tag;
    view_tag_park_record          <= |t0_park_record_hits;
    view_tag_park_set             <= |t0_park_set_hits;
    view_tag_park_claim           <= |t0_park_claim_hits;
    view_tag_park_set_hits        <= t0_park_set_hits;
    if (tag_track_alloc_valid && t0_same_record) begin
      view_tag_tracker_match <= 1'b1;
      view_tag_tracker_id    <= track_tag_free_id;
      view_tag_count_zero    <= 1'b0;
      view_tag_count_one     <= 1'b1;
    end else begin
      view_tag_tracker_match <= |t0_tracker_vector;
      view_tag_tracker_id    <= t0_tracker_id;
      view_tag_count_zero    <= t0_count_zero;
      view_tag_count_one     <= t0_count_one;
    end
  end

endmodule
