// =============================================================================
// nfm_rcache_tag.sv : tag read, hit and miss decision, victim choice
// =============================================================================

module nfm_rcache_tag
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
    localparam int unsigned TRACKER_INDEX_W = $clog2(TRACKER_COUNT),
    localparam int unsigned SLOT_COUNT      = TRACKER_COUNT,
    localparam int unsigned SLOT_W          = $clog2(SLOT_COUNT),
    localparam int unsigned CHAIN_COUNT_W   = $clog2(2 * TRACKER_COUNT) + 1,
    localparam int unsigned PARK_ENTRIES    = park_entries(TRACKER_COUNT),
    localparam int unsigned PARK_INDEX_W    = $clog2(PARK_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // From the arbiter
    input  logic       arb_tag_valid,
    input  rcache_op_t arb_tag_op,
    output logic       tag_arb_ready,

    // Miss trackers
    input  logic       [  TRACKER_COUNT-1:0]                    track_tag_valid,
    input  logic       [  TRACKER_COUNT-1:0][      INDEX_W-1:0] track_tag_record,
    input  logic       [  TRACKER_COUNT-1:0][       LINE_W-1:0] track_tag_line,
    input  logic       [  TRACKER_COUNT-1:0][CHAIN_COUNT_W-1:0] track_tag_count,
    input  logic                                                track_tag_current_valid,
    input  logic       [TRACKER_INDEX_W-1:0]                    track_tag_current_id,
    input  logic                                                track_tag_free_valid,
    input  logic       [TRACKER_INDEX_W-1:0]                    track_tag_free_id,
    input  logic                                                track_tag_chain_free,
    input  logic                                                track_tag_release_valid,
    // Only the set of a freed tracker line or write-back line is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [         LINE_W-1:0]                    track_tag_release_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                tag_track_alloc_valid,
    output logic                                                tag_track_alloc_victim,
    output logic                                                tag_track_join_valid,
    output logic       [TRACKER_INDEX_W-1:0]                    tag_track_join_id,
    output logic       [         LINE_W-1:0]                    tag_track_line,
    output rcache_op_t                                          tag_track_op,

    // Write-back buffer
    input  logic [SLOT_COUNT-1:0]              wb_tag_valid,
    input  logic [SLOT_COUNT-1:0][INDEX_W-1:0] wb_tag_record,
    input  logic [SLOT_COUNT-1:0]              wb_tag_keep,
    input  logic [SLOT_COUNT-1:0][ LINE_W-1:0] wb_tag_line,
    input  logic                               wb_tag_free_valid,
    input  logic [    SLOT_W-1:0]              wb_tag_free_slot,
    input  logic                               wb_tag_release_valid,
    input  logic [   INDEX_W-1:0]              wb_tag_release_record,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LINE_W-1:0]              wb_tag_release_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               tag_wb_alloc_valid,
    output logic [   INDEX_W-1:0]              tag_wb_record,
    output logic [    LINE_W-1:0]              tag_wb_line,
    output logic                               tag_wb_keep,

    // Lines held between tag check and data write
    input logic [DATA_FLIGHT-1:0]             data_tag_flight_valid,
    input logic [DATA_FLIGHT-1:0][LINE_W-1:0] data_tag_flight_line,
    input logic [EXEC_STAGES-1:0]             exec_tag_flight_valid,
    input logic [EXEC_STAGES-1:0][LINE_W-1:0] exec_tag_flight_line,

    // Toward the data stage
    output logic       tag_data_valid,
    output data_item_t tag_data_item,
    input  logic       data_tag_ready,

    // Dirty marking from nfm_exec, whose line bits above the set are zero at
    // reduced sizes
    input logic              exec_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_W-1:0] exec_write_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              exec_write_dirty,

    // Events
    output logic tag_hit,
    output logic tag_miss,
    output logic tag_flush_step_done
);

  // ===========================================================================
  // Pseudo-LRU
  // ===========================================================================

  localparam int unsigned TAG_W = INDEX_W - SET_W;
  localparam int unsigned PLRU_W = CACHE_WAY_COUNT - 1;
  localparam int unsigned NODE_COUNT = 2 * CACHE_WAY_COUNT - 1;

  typedef struct packed {
    logic [PLRU_W-1:0]                     plru;
    logic [CACHE_WAY_COUNT-1:0][TAG_W-1:0] tag;
  } tag_word_t;

  localparam int unsigned TAG_WORD_W = $bits(tag_word_t);

  // Tree nodes in heap order, each bit pointing at the half that holds the
  // next victim (1 = upper). Leaves follow the PLRU_W inner nodes.
  function automatic logic [WAY_W-1:0] plru_victim(input logic [PLRU_W-1:0] plru,
                                                   input logic [CACHE_WAY_COUNT-1:0] avail);
    logic        [NODE_COUNT-1:0] below;
    logic        [     WAY_W-1:0] way;
    int unsigned                  node;
    for (int n = NODE_COUNT - 1; n >= 0; n--) begin
      if (n >= PLRU_W) begin
        below[n] = avail[n-PLRU_W];
      end else begin
        below[n] = below[2*n+1] || below[2*n+2];
      end
    end
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      way[WAY_W-1-level] = plru[node] ? below[2*node+2] : !below[2*node+1];
      node               = 2 * node + 1 + 32'(way[WAY_W-1-level]);
    end
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] plru,
                                                   input logic [WAY_W-1:0] way);
    logic        [PLRU_W-1:0] next;
    int unsigned              node;
    next = plru;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      next[node] = !way[WAY_W-1-level];
      node       = 2 * node + 1 + 32'(way[WAY_W-1-level]);
    end
    return next;
  endfunction

  // ===========================================================================
  // Line state
  // ===========================================================================

  logic       [CACHE_SET_COUNT-1:0][CACHE_WAY_COUNT-1:0] valid_q;
  logic       [CACHE_SET_COUNT-1:0][CACHE_WAY_COUNT-1:0] dirty_q;
  logic                                                  open_q;

  // ===========================================================================
  // T0: tag read
  // ===========================================================================

  logic                                                  t0_valid_q;
  rcache_op_t                                            t0_op_q;
  logic                                                  t0_advance;
  logic                                                  t0_load;
  logic                                                  skid_valid_q;
  rcache_op_t                                            skid_op_q;
  logic                                                  t1_valid_q;
  logic                                                  t1_advance;
  tag_word_t                                             tag_read_word;
  logic                                                  tag_write;
  tag_word_t                                             tag_write_word;
  logic                                                  arb_take;
  logic                                                  retry_take;
  logic                                                  retry_claim_q;
  logic                                                  t0_retry_q;
  logic       [   PARK_INDEX_W-1:0]                      t0_retry_index_q;
  logic                                                  park_record_match;
  logic                                                  park_set_match;
  logic       [   PARK_ENTRIES-1:0]                      park_lookup_record_hits;
  logic       [   PARK_ENTRIES-1:0]                      park_lookup_set_hits;
  logic       [   PARK_ENTRIES-1:0]                      t1_park_record_hits_q;
  logic       [   PARK_ENTRIES-1:0]                      t1_park_set_hits_q;
  logic       [   PARK_INDEX_W-1:0]                      park_free_index;
  logic       [   PARK_ENTRIES-1:0]                      park_written;
  logic                                                  park_free_valid;
  logic                                                  park_space;
  logic                                                  park_retry_valid;
  rcache_op_t                                            park_retry_op;
  logic       [   PARK_INDEX_W-1:0]                      park_retry_index;

  // The skid register keeps the arbiter ready a flop, so the tag decision
  // does not reach back into the arbiter and the record FIFO. A woken parked
  // operation takes T0 in a cycle without a new operation, or claims the next
  // cycle from the arbiter.
  assign t0_advance    = t0_valid_q && (!t1_valid_q || t1_advance);
  assign t0_load       = !t0_valid_q || t0_advance;
  assign tag_arb_ready = open_q && !skid_valid_q && park_space && !retry_claim_q;
  assign arb_take      = tag_arb_ready && arb_tag_valid;
  assign retry_take    = t0_load && !skid_valid_q && !arb_take && park_retry_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_valid_q    <= 1'b0;
      skid_valid_q  <= 1'b0;
      open_q        <= 1'b0;
      retry_claim_q <= 1'b0;
    end else begin
      open_q        <= 1'b1;
      retry_claim_q <= park_retry_valid && !retry_take;
      if (t0_load) begin
        t0_valid_q   <= skid_valid_q || arb_take || retry_take;
        skid_valid_q <= skid_valid_q && arb_take;
      end else if (arb_take) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t0_load) begin
      t0_op_q          <= skid_valid_q ? skid_op_q : (arb_take ? arb_tag_op : park_retry_op);
      t0_retry_q       <= !skid_valid_q && !arb_take;
      t0_retry_index_q <= park_retry_index;
    end
    if (arb_take && !(t0_load && !skid_valid_q)) begin
      skid_op_q <= arb_tag_op;
    end
  end

  // ===========================================================================
  // T1: decision
  // ===========================================================================

  rcache_op_t                       t1_op_q;
  logic                             t1_retry_q;
  logic       [   PARK_INDEX_W-1:0] t1_retry_index_q;
  logic                             t1_first_q;
  tag_word_t                        t1_word_q;
  logic       [CACHE_WAY_COUNT-1:0] t1_done_mask_q;
  logic                             prev_write_q;
  logic       [          SET_W-1:0] prev_set_q;
  tag_word_t                        prev_word_q;

  logic       [          SET_W-1:0] set;
  logic       [          TAG_W-1:0] tag_value;
  tag_word_t                        word;
  logic       [CACHE_WAY_COUNT-1:0] set_valid;
  logic       [CACHE_WAY_COUNT-1:0] set_dirty;
  logic       [CACHE_WAY_COUNT-1:0] hit_vector;
  logic                             hit;
  logic       [          WAY_W-1:0] hit_way;
  logic                             tracker_match;
  logic       [TRACKER_INDEX_W-1:0] tracker_id;
  logic       [  CHAIN_COUNT_W-1:0] tracker_count;
  logic                             follow;
  logic                             chain_join;
  logic                             wb_match;
  logic       [CACHE_WAY_COUNT-1:0] held;
  logic       [CACHE_WAY_COUNT-1:0] flight_held;
  logic       [CACHE_WAY_COUNT-1:0] keep_mask;
  logic       [CACHE_WAY_COUNT-1:0] avail;
  logic       [CACHE_WAY_COUNT-1:0] invalid_avail;
  logic                             victim_any;
  logic       [          WAY_W-1:0] victim_way;
  logic                             victim_dirty;
  logic       [CACHE_WAY_COUNT-1:0] flush_candidates;
  logic       [CACHE_WAY_COUNT-1:0] flush_ready;
  logic       [          WAY_W-1:0] flush_way;
  logic       [CACHE_WAY_COUNT-1:0] flush_way_mask;

  assign set       = t1_op_q.op.record_index[SET_W-1:0];
  assign tag_value = t1_op_q.op.record_index[INDEX_W-1:SET_W];

  // The op ahead wrote this set in the cycle of the read, which the RAM misses
  always_comb begin
    if (t1_first_q) begin
      word = (prev_write_q && (prev_set_q == set)) ? prev_word_q : tag_read_word;
    end else begin
      word = t1_word_q;
    end
  end

  assign set_valid = valid_q[set];
  assign set_dirty = dirty_q[set];

  // Tag compare
  always_comb begin
    hit_vector = '0;
    hit_way    = '0;
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      hit_vector[w] = set_valid[w] && (word.tag[w] == tag_value);
      if (hit_vector[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end
  assign hit = |hit_vector;

  // Tracker and write-back matches come from T0 and lose entries freed since
  logic [  TRACKER_COUNT-1:0] t1_tracker_vector_q;
  logic [TRACKER_INDEX_W-1:0] t1_tracker_id_q;
  logic [     SLOT_COUNT-1:0] t1_wb_vector_q;

  assign tracker_match = |(t1_tracker_vector_q & track_tag_valid);
  assign tracker_id = t1_tracker_id_q;
  assign tracker_count = track_tag_count[tracker_id];

  // An op meeting the end of a chain follows it as a hit instead of joining
  assign follow = tracker_match && ((tracker_count == '0) || (track_tag_current_valid
      && (track_tag_current_id == tracker_id) && (tracker_count == CHAIN_COUNT_W'(1))));
  assign chain_join = tracker_match && !follow;

  assign wb_match = |(t1_wb_vector_q & wb_tag_valid);

  // Ways that cannot be victims
  always_comb begin
    held        = '0;
    flight_held = '0;
    keep_mask   = '0;
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      if (track_tag_valid[t] && (track_tag_line[t][WAY_W+:SET_W] == set)) begin
        held[track_tag_line[t][WAY_W-1:0]] = 1'b1;
      end
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (wb_tag_valid[s] && wb_tag_keep[s] && (wb_tag_line[s][WAY_W+:SET_W] == set)) begin
        keep_mask[wb_tag_line[s][WAY_W-1:0]] = 1'b1;
      end
    end
    for (int i = 0; i < DATA_FLIGHT; i++) begin
      if (data_tag_flight_valid[i] && (data_tag_flight_line[i][WAY_W+:SET_W] == set)) begin
        flight_held[data_tag_flight_line[i][WAY_W-1:0]] = 1'b1;
      end
    end
    for (int i = 0; i < EXEC_STAGES; i++) begin
      if (exec_tag_flight_valid[i] && (exec_tag_flight_line[i][WAY_W+:SET_W] == set)) begin
        flight_held[exec_tag_flight_line[i][WAY_W-1:0]] = 1'b1;
      end
    end
  end

  assign avail         = ~(held | flight_held | keep_mask);
  assign invalid_avail = avail & ~set_valid;
  assign victim_any    = |avail;

  // Invalid ways go first, then pseudo-LRU among the free ways
  always_comb begin
    victim_way = plru_victim(word.plru, avail);
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      if (invalid_avail[w]) begin
        victim_way = WAY_W'(w);
      end
    end
  end
  assign victim_dirty     = set_valid[victim_way] && set_dirty[victim_way];

  // Flush step: each dirty way once, lines still in flight to DRAM wait
  assign flush_candidates = set_valid & set_dirty & ~t1_done_mask_q;
  assign flush_ready      = flush_candidates & ~keep_mask;

  always_comb begin
    flush_way = '0;
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      if (flush_ready[w]) begin
        flush_way = WAY_W'(w);
      end
    end
  end
  assign flush_way_mask = CACHE_WAY_COUNT'(1) << flush_way;

  // ===========================================================================
  // T1 actions
  // ===========================================================================

  typedef enum logic [2:0] {
    ACTION_WAIT       = 3'd0,
    ACTION_HIT        = 3'd1,
    ACTION_JOIN       = 3'd2,
    ACTION_MISS       = 3'd3,
    ACTION_FLUSH_LINE = 3'd4,
    ACTION_FLUSH_DONE = 3'd5,
    ACTION_PARK       = 3'd6,
    ACTION_REPARK     = 3'd7
  } action_e;

  action_e action;
  logic    miss_no_fetch;
  logic    flush_more;
  logic    set_stalled;
  logic    stall_short;

  assign miss_no_fetch = t1_op_q.op.kind == ROP_INVALIDATE;
  assign flush_more    = |(flush_candidates & ~flush_way_mask);
  assign set_stalled   = wb_match || !victim_any;

  // A way held only between tag check and data write frees within a few
  // cycles and sends no event, so such a miss is ready to retry at once.
  assign stall_short   = !wb_match && |(flight_held & ~(held | keep_mask));

  always_comb begin
    action = ACTION_WAIT;
    if (t1_valid_q) begin
      if (t1_op_q.flush_step) begin
        if (|flush_ready) begin
          if (wb_tag_free_valid && data_tag_ready) begin
            action = ACTION_FLUSH_LINE;
          end
        end else if (!(|flush_candidates)) begin
          action = ACTION_FLUSH_DONE;
        end
      end else if (!t1_retry_q && park_record_match) begin
        if (park_free_valid) begin
          action = ACTION_PARK;
        end
      end else if (follow || (hit && !tracker_match)) begin
        if (data_tag_ready) begin
          action = ACTION_HIT;
        end
      end else if (chain_join) begin
        if (track_tag_chain_free) begin
          action = ACTION_JOIN;
        end
      end else if (!t1_retry_q && (park_set_match || set_stalled)) begin
        if (park_free_valid) begin
          action = ACTION_PARK;
        end
      end else if (set_stalled) begin
        action = ACTION_REPARK;
      end else if ((!victim_dirty || (wb_tag_free_valid && data_tag_ready))
                   && (miss_no_fetch ? data_tag_ready
                                     : (track_tag_free_valid && track_tag_chain_free))) begin
        action = ACTION_MISS;
      end
    end
  end

  assign t1_advance = (action == ACTION_HIT) || (action == ACTION_JOIN) || (action == ACTION_MISS)
      || (action == ACTION_PARK) || (action == ACTION_REPARK) || (action == ACTION_FLUSH_DONE)
      || ((action == ACTION_FLUSH_LINE) && !flush_more);

  // Tag word update
  always_comb begin
    tag_write      = 1'b0;
    tag_write_word = word;
    if (action == ACTION_HIT) begin
      tag_write           = 1'b1;
      tag_write_word.plru = plru_touch(word.plru, hit_way);
    end else if (action == ACTION_MISS) begin
      tag_write                      = 1'b1;
      tag_write_word.plru            = plru_touch(word.plru, victim_way);
      tag_write_word.tag[victim_way] = tag_value;
    end
  end

  // Outputs toward trackers, write-back buffer and data stage
  assign tag_track_alloc_valid = (action == ACTION_MISS) && !miss_no_fetch;
  assign tag_track_alloc_victim = victim_dirty;
  assign tag_track_join_valid = action == ACTION_JOIN;
  assign tag_track_join_id = tracker_id;
  assign tag_track_line = LINE_W'({set, victim_way});
  assign tag_track_op = t1_op_q;

  assign tag_wb_alloc_valid = ((action == ACTION_MISS) && victim_dirty)
      || (action == ACTION_FLUSH_LINE);
  assign tag_wb_keep = action == ACTION_FLUSH_LINE;
  assign tag_wb_record = (action == ACTION_FLUSH_LINE) ? {word.tag[flush_way], set}
                                                       : {word.tag[victim_way], set};
  assign tag_wb_line = (action == ACTION_FLUSH_LINE) ? LINE_W'({set, flush_way}) : LINE_W'({set, victim_way});

  always_comb begin
    tag_data_valid        = 1'b0;
    tag_data_item         = '0;
    tag_data_item.op      = t1_op_q;
    tag_data_item.wb_slot = WB_SLOT_W'(wb_tag_free_slot);
    tag_data_item.line    = LINE_W'({set, victim_way});
    unique case (action)
      ACTION_HIT: begin
        tag_data_valid       = 1'b1;
        tag_data_item.has_op = 1'b1;
        tag_data_item.line   = LINE_W'({set, hit_way});
      end
      ACTION_MISS: begin
        tag_data_valid               = miss_no_fetch || victim_dirty;
        tag_data_item.has_op         = miss_no_fetch;
        tag_data_item.no_fetch       = miss_no_fetch;
        tag_data_item.has_victim     = victim_dirty;
        tag_data_item.victim_of_miss = victim_dirty && !miss_no_fetch;
        tag_data_item.tracker        = TRACKER_W'(track_tag_free_id);
      end
      ACTION_FLUSH_LINE: begin
        tag_data_valid           = 1'b1;
        tag_data_item.has_victim = 1'b1;
        tag_data_item.line       = LINE_W'({set, flush_way});
      end
      default: ;
    endcase
  end

  assign tag_hit             = action == ACTION_HIT;
  assign tag_miss            = (action == ACTION_JOIN) || (action == ACTION_MISS);
  assign tag_flush_step_done = t1_valid_q && t1_op_q.flush_step && t1_advance;

  // ===========================================================================
  // T0 record match
  // ===========================================================================

  // The op in T1 may allocate a tracker or a write-back slot in the cycle of
  // this compare, so its allocation is added when the records agree. The late
  // allocation only selects at the register inputs, after the compares.
  logic [  TRACKER_COUNT-1:0] t0_tracker_vector;
  logic [TRACKER_INDEX_W-1:0] t0_tracker_id;
  logic                       t0_tracker_follow;
  logic [     SLOT_COUNT-1:0] t0_wb_vector;
  logic [        INDEX_W-1:0] t0_index;
  logic                       t0_same_record;
  logic                       t0_same_set;
  logic [CACHE_WAY_COUNT-1:0] t0_way_record;

  assign t0_index          = t0_op_q.op.record_index[INDEX_W-1:0];
  assign t0_same_record    = t0_op_q.op.record_index == t1_op_q.op.record_index;
  assign t0_same_set       = t0_op_q.op.record_index[SET_W-1:0] == set;
  assign t0_tracker_follow = tag_track_alloc_valid && t0_same_record;
  assign park_written      = (action == ACTION_PARK) ? PARK_ENTRIES'(1) << park_free_index : '0;

  always_comb begin
    for (int w = 0; w < CACHE_WAY_COUNT; w++) begin
      t0_way_record[w] = {word.tag[w], set} == t0_index;
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKER_COUNT; t++) begin
      t0_tracker_vector[t] = track_tag_valid[t] && (track_tag_record[t] == t0_index);
    end
    t0_tracker_id = '0;
    for (int t = TRACKER_COUNT - 1; t >= 0; t--) begin
      if (t0_tracker_vector[t]) begin
        t0_tracker_id = TRACKER_INDEX_W'(t);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      t0_wb_vector[s] = wb_tag_valid[s] && (wb_tag_record[s] == t0_index);
    end
    if (tag_wb_alloc_valid && t0_way_record[tag_wb_line[WAY_W-1:0]]) begin
      t0_wb_vector[wb_tag_free_slot] = 1'b1;
    end
  end

  // ===========================================================================
  // T1 registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q     <= 1'b0;
      t1_first_q     <= 1'b0;
      t1_done_mask_q <= '0;
      prev_write_q   <= 1'b0;
    end else begin
      prev_write_q <= tag_write;
      if (!t1_valid_q || t1_advance) begin
        t1_valid_q     <= t0_valid_q;
        t1_first_q     <= t0_valid_q;
        t1_done_mask_q <= '0;
      end else begin
        t1_first_q <= 1'b0;
        if (action == ACTION_FLUSH_LINE) begin
          t1_done_mask_q <= t1_done_mask_q | flush_way_mask;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t0_advance) begin
      t1_op_q               <= t0_op_q;
      t1_retry_q            <= t0_retry_q;
      t1_retry_index_q      <= t0_retry_index_q;
      t1_wb_vector_q        <= t0_wb_vector;
      t1_park_record_hits_q <= park_lookup_record_hits | (t0_same_record ? park_written : '0);
      t1_park_set_hits_q    <= park_lookup_set_hits | (t0_same_set ? park_written : '0);
      if (t0_tracker_follow) begin
        t1_tracker_vector_q <= TRACKER_COUNT'(1) << track_tag_free_id;
        t1_tracker_id_q     <= track_tag_free_id;
      end else begin
        t1_tracker_vector_q <= t0_tracker_vector;
        t1_tracker_id_q     <= t0_tracker_id;
      end
    end
    if (t1_valid_q) begin
      t1_word_q <= word;
    end
    if (tag_write) begin
      prev_set_q  <= set;
      prev_word_q <= tag_write_word;
    end
  end

  // ===========================================================================
  // Valid and dirty bits
  // ===========================================================================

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
      if (action == ACTION_MISS) begin
        valid_q[set][victim_way] <= 1'b1;
        dirty_q[set][victim_way] <= 1'b0;
      end
      if (action == ACTION_FLUSH_LINE) begin
        dirty_q[set][flush_way] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Parked misses
  // ===========================================================================

  // A miss whose set has no way to take, or whose record still waits for the
  // B response of its write-back, is parked so that other sets pass it. Every
  // later operation of a parked record and every later miss of its set parks
  // behind it, which keeps the order of each record.
  nfm_rcache_park #(
      .CACHE_SET_COUNT(CACHE_SET_COUNT),
      .RECORD_COUNT   (RECORD_COUNT),
      .ENTRY_COUNT    (PARK_ENTRIES)
  ) u_park (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tag_park_lookup_record     (t0_op_q.op.record_index[INDEX_W-1:0]),
      .park_tag_lookup_record_hits(park_lookup_record_hits),
      .park_tag_lookup_set_hits   (park_lookup_set_hits),
      .tag_park_record_hits       (t1_park_record_hits_q),
      .tag_park_set_hits          (t1_park_set_hits_q),
      .park_tag_record_match      (park_record_match),
      .park_tag_set_match         (park_set_match),
      .park_tag_free_valid        (park_free_valid),
      .park_tag_free_index        (park_free_index),
      .park_tag_space             (park_space),
      .tag_park_write             (action == ACTION_PARK),
      .tag_park_write_ready       (stall_short && !park_record_match && !park_set_match),
      .tag_park_op                (t1_op_q),
      .tag_park_repark            (action == ACTION_REPARK),
      .tag_park_repark_ready      (stall_short),
      .tag_park_release           (t1_retry_q && t1_advance && (action != ACTION_REPARK)),
      .tag_park_index             (t1_retry_index_q),
      .park_tag_retry_valid       (park_retry_valid),
      .park_tag_retry_op          (park_retry_op),
      .park_tag_retry_index       (park_retry_index),
      .tag_park_retry_take        (retry_take),
      .track_park_release_valid   (track_tag_release_valid),
      .track_park_release_set     (track_tag_release_line[WAY_W+:SET_W]),
      .wb_park_release_valid      (wb_tag_release_valid),
      .wb_park_release_record     (wb_tag_release_record),
      .wb_park_release_set        (wb_tag_release_line[WAY_W+:SET_W])
  );

  // ===========================================================================
  // Tag RAM
  // ===========================================================================

  nfm_ram_1r1w #(
      .WIDTH(TAG_WORD_W),
      .DEPTH(CACHE_SET_COUNT)
  ) u_tag_ram (
      .clk          (clk),
      .write_enable (tag_write),
      .write_address(set),
      .write_data   (tag_write_word),
      .read_enable  (t0_valid_q),
      .read_address (t0_op_q.op.record_index[SET_W-1:0]),
      .read_data    (tag_read_word)
  );

endmodule
