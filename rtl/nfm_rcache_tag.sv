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
    localparam int unsigned PARK_INDEX_W    = $clog2(PARK_ENTRIES),
    localparam int unsigned ROOM_COUNT      = arbiter_room(TRACKER_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // From the arbiter
    input  logic       arb_tag_valid,
    input  rcache_op_t arb_tag_op,
    output logic       tag_arb_ready,
    output logic       tag_arb_room,
    output logic       tag_arb_slot_room,

    // Miss trackers
    input  logic       [  TRACKER_COUNT-1:0]                    track_tag_valid,
    input  logic       [  TRACKER_COUNT-1:0][      INDEX_W-1:0] track_tag_record,
    input  logic       [  TRACKER_COUNT-1:0][       LINE_W-1:0] track_tag_line,
    input  logic       [  TRACKER_COUNT-1:0][CHAIN_COUNT_W-1:0] track_tag_count,
    input  logic                                                track_tag_current_valid,
    input  logic       [TRACKER_INDEX_W-1:0]                    track_tag_current_id,
    input  logic       [  TRACKER_COUNT-1:0]                    track_tag_closed,
    input  logic                                                track_tag_free_valid,
    input  logic       [  TRACKER_INDEX_W:0]                    track_tag_free_count,
    input  logic       [TRACKER_INDEX_W-1:0]                    track_tag_free_id,
    input  logic                                                track_tag_chain_free,
    input  logic       [  CHAIN_COUNT_W-1:0]                    track_tag_chain_free_count,
    input  logic                                                track_tag_pop_valid,
    input  logic                                                track_tag_release_valid,
    input  logic       [TRACKER_INDEX_W-1:0]                    track_tag_release_id,
    // Line bits above the set are zero at reduced sizes, and only the set of
    // a freed tracker line or write-back line is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [         LINE_W-1:0]                    track_tag_release_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [         LINE_W-1:0]                    track_tag_flight_line,
    input  logic                                                track_tag_flight_valid,
    output logic                                                tag_track_alloc_valid,
    output logic                                                tag_track_alloc_victim,
    output logic                                                tag_track_join_valid,
    output logic       [TRACKER_INDEX_W-1:0]                    tag_track_join_id,
    output logic       [         LINE_W-1:0]                    tag_track_line,
    output rcache_op_t                                          tag_track_op,

    // Record in T0, whose read address is registered for T1
    output logic [INDEX_W-1:0] tag_dram_record,

    // Write-back buffer
    input  logic [SLOT_COUNT-1:0]              wb_tag_valid,
    input  logic [SLOT_COUNT-1:0][INDEX_W-1:0] wb_tag_record,
    input  logic [SLOT_COUNT-1:0]              wb_tag_keep,
    input  logic [SLOT_COUNT-1:0][ LINE_W-1:0] wb_tag_line,
    input  logic                               wb_tag_free_valid,
    input  logic [      SLOT_W:0]              wb_tag_free_count,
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

    // Dirty marking from nfm_exec
    input logic              exec_write_valid,
    input logic [LINE_W-1:0] exec_write_line,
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

  logic                          open_q;

  // ===========================================================================
  // T0 load
  // ===========================================================================

  logic                          t0_valid_q;
  rcache_op_t                    t0_op_q;
  logic                          t0_retry_q;
  logic       [PARK_INDEX_W-1:0] t0_retry_index_q;
  logic                          t1_valid_q;
  rcache_op_t                    t1_op_q;
  logic                          t1_retry_q;
  logic       [PARK_INDEX_W-1:0] t1_retry_index_q;
  tag_word_t                     tag_read_word;
  logic                          tag_write;
  tag_word_t                     tag_write_word;
  logic                          arb_take;
  logic                          retry_take;
  logic                          retry_claim_q;
  logic       [PARK_ENTRIES-1:0] park_lookup_record_hits;
  logic       [PARK_ENTRIES-1:0] park_lookup_set_hits;
  logic       [PARK_ENTRIES-1:0] park_claim;
  logic       [PARK_INDEX_W-1:0] park_free_index;
  logic                          park_space;
  logic                          park_retry_valid;
  rcache_op_t                    park_retry_op;
  logic       [PARK_INDEX_W-1:0] park_retry_index;

  // T0 and T1 move every cycle. Whatever T1 cannot finish goes to the park,
  // so the arbiter ready and the T0 load come from flops only. A woken
  // parked operation takes T0 in a cycle without a new operation, or claims
  // the next cycle from the arbiter.
  logic                          spare_q;
  logic                          room_q;
  logic                          slot_room_q;

  assign tag_arb_ready = open_q && park_space && data_tag_ready && !retry_claim_q;
  assign arb_take      = tag_arb_ready && arb_tag_valid;
  assign retry_take    = open_q && data_tag_ready && !arb_take && park_retry_valid;

  // Free counts of the next cycle; the allocation of this cycle comes late,
  // so it only selects between two compares
  logic [TRACKER_INDEX_W:0] tracker_next;
  logic [  CHAIN_COUNT_W:0] chain_next;
  logic [         SLOT_W:0] slot_next;
  logic                     tracker_spare;
  logic                     chain_spare;
  logic                     slot_spare;
  logic                     tracker_room;
  logic                     chain_room;
  logic                     slot_room;

  assign tracker_next = track_tag_free_count + (TRACKER_INDEX_W + 1)'(track_tag_release_valid);
  assign chain_next = (CHAIN_COUNT_W + 1)'(track_tag_chain_free_count)
      + (CHAIN_COUNT_W + 1)'(track_tag_pop_valid);
  assign slot_next = wb_tag_free_count + (SLOT_W + 1)'(wb_tag_release_valid);

  // At least two free in the next cycle
  assign tracker_spare = tag_track_alloc_valid ? (tracker_next > (TRACKER_INDEX_W + 1)'(2))
                                               : (tracker_next > (TRACKER_INDEX_W + 1)'(1));
  assign chain_spare = (tag_track_alloc_valid || tag_track_join_valid)
      ? (chain_next > (CHAIN_COUNT_W + 1)'(2)) : (chain_next > (CHAIN_COUNT_W + 1)'(1));
  assign slot_spare = tag_wb_alloc_valid ? (slot_next > (SLOT_W + 1)'(2))
                                         : (slot_next > (SLOT_W + 1)'(1));

  // At least ROOM_COUNT free in the next cycle. Command operations and
  // timeout checks wait for all three at the arbiter and flush steps for the
  // slots, so that packet updates keep what they need at line rate.
  assign tracker_room = tag_track_alloc_valid
      ? (tracker_next > (TRACKER_INDEX_W + 1)'(ROOM_COUNT))
      : (tracker_next > (TRACKER_INDEX_W + 1)'(ROOM_COUNT - 1));
  assign chain_room = (tag_track_alloc_valid || tag_track_join_valid)
      ? (chain_next > (CHAIN_COUNT_W + 1)'(ROOM_COUNT))
      : (chain_next > (CHAIN_COUNT_W + 1)'(ROOM_COUNT - 1));
  assign slot_room = tag_wb_alloc_valid ? (slot_next > (SLOT_W + 1)'(ROOM_COUNT))
                                        : (slot_next > (SLOT_W + 1)'(ROOM_COUNT - 1));

  assign tag_arb_room = room_q;
  assign tag_arb_slot_room = slot_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_valid_q    <= 1'b0;
      t1_valid_q    <= 1'b0;
      open_q        <= 1'b0;
      spare_q       <= 1'b0;
      room_q        <= 1'b0;
      slot_room_q   <= 1'b0;
      retry_claim_q <= 1'b0;
    end else begin
      open_q        <= 1'b1;
      spare_q       <= tracker_spare && chain_spare && slot_spare;
      room_q        <= tracker_room && chain_room && slot_room;
      slot_room_q   <= slot_room;
      retry_claim_q <= park_retry_valid && !retry_take;
      t0_valid_q    <= arb_take || retry_take;
      t1_valid_q    <= t0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    t0_op_q          <= arb_take ? arb_tag_op : park_retry_op;
    t0_retry_q       <= !arb_take;
    t0_retry_index_q <= park_retry_index;
  end

  assign tag_dram_record = t0_op_q.op.record_index[INDEX_W-1:0];

  // ===========================================================================
  // T1 decision
  // ===========================================================================

  typedef enum logic [2:0] {
    ACTION_NONE       = 3'd0,
    ACTION_HIT        = 3'd1,
    ACTION_JOIN       = 3'd2,
    ACTION_MISS       = 3'd3,
    ACTION_FLUSH_LINE = 3'd4,
    ACTION_FLUSH_DONE = 3'd5,
    ACTION_PARK       = 3'd6
  } action_e;

  // Formed in T0 and registered
  logic                            t1_forward_q;
  tag_word_t                       prev_word_q;
  logic      [CACHE_WAY_COUNT-1:0] t1_set_valid_q;
  logic      [CACHE_WAY_COUNT-1:0] t1_set_dirty_q;
  logic      [CACHE_WAY_COUNT-1:0] t1_avail_q;
  logic                            t1_victim_any_q;
  logic                            t1_invalid_any_q;
  logic      [          WAY_W-1:0] t1_invalid_way_q;
  logic                            t1_flight_only_q;
  logic                            t1_flush_ready_any_q;
  logic                            t1_flush_candidates_any_q;
  logic      [          WAY_W-1:0] t1_flush_way_q;
  logic                            t1_flush_more_q;
  logic                            t1_flush_more_ready_q;
  logic                            t1_tracker_match_q;
  logic      [TRACKER_INDEX_W-1:0] t1_tracker_id_q;
  logic                            t1_count_zero_q;
  logic                            t1_count_one_q;
  logic                            t1_wb_match_q;
  logic                            t1_evict_q;
  logic      [          TAG_W-1:0] t1_evict_tag_q;
  logic                            t1_park_record_q;
  logic                            t1_park_set_q;
  logic                            t1_park_claim_q;
  logic      [   PARK_ENTRIES-1:0] t1_park_set_hits_q;

  logic      [          SET_W-1:0] set;
  logic      [          TAG_W-1:0] tag_value;
  tag_word_t                       word;
  logic      [CACHE_WAY_COUNT-1:0] hit_vector;
  logic                            hit;
  logic      [          WAY_W-1:0] hit_way;
  logic                            wb_match;
  logic                            tracker_match;
  logic      [TRACKER_INDEX_W-1:0] tracker_id;
  logic                            follow;
  logic                            chain_join;
  logic                            chain_closed;
  logic                            set_stalled;
  logic                            stall_short;
  logic      [          WAY_W-1:0] victim_way;
  logic                            victim_dirty;
  logic      [CACHE_WAY_COUNT-1:0] flush_done;
  logic      [          WAY_W-1:0] flush_way;
  logic                            miss_no_fetch;
  action_e                         action;
  logic                            requeue;
  logic                            requeue_ready;
  logic                            requeue_resource;
  logic                            requeue_alone;
  logic                            park_resource_wait;
  logic                            park_way;
  logic                            take_resources;

  assign set       = t1_op_q.op.record_index[SET_W-1:0];
  assign tag_value = t1_op_q.op.record_index[INDEX_W-1:SET_W];

  // The op ahead wrote this set in the cycle of the read, which the RAM misses
  assign word      = t1_forward_q ? prev_word_q : tag_read_word;

  // Tag compare
  always_comb begin
    hit_vector = '0;
    hit_way    = '0;
    for (int w = CACHE_WAY_COUNT - 1; w >= 0; w--) begin
      hit_vector[w] = t1_set_valid_q[w] && (word.tag[w] == tag_value);
      if (hit_vector[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end
  assign hit = |hit_vector;

  // The write-back allocated one cycle ago is not in the T0 compare
  assign wb_match = t1_wb_match_q || (t1_evict_q && (t1_evict_tag_q == tag_value));

  // An op meeting the end of a chain follows it as a hit instead of joining
  assign tracker_match = t1_tracker_match_q;
  assign tracker_id = t1_tracker_id_q;
  assign follow = tracker_match && (t1_count_zero_q || (track_tag_current_valid
      && (track_tag_current_id == tracker_id) && t1_count_one_q));
  assign chain_join = tracker_match && !follow;
  assign chain_closed = track_tag_closed[tracker_id];

  assign set_stalled = wb_match || !t1_victim_any_q;

  // A way held only between tag check and data write frees within a few
  // cycles and sends no event, so such a miss is ready to retry at once.
  assign stall_short = !wb_match && t1_flight_only_q;

  // Invalid ways go first, then pseudo-LRU among the free ways
  always_comb begin
    if (t1_invalid_any_q) begin
      victim_way   = t1_invalid_way_q;
      victim_dirty = 1'b0;
    end else begin
      victim_way   = plru_victim(word.plru, t1_avail_q);
      victim_dirty = t1_set_dirty_q[victim_way];
    end
  end

  assign flush_done     = t1_op_q.op.timestamp[CACHE_WAY_COUNT-1:0];
  assign flush_way      = t1_flush_way_q;
  assign miss_no_fetch  = t1_op_q.op.kind == ROP_INVALIDATE;

  // While a parked operation waits for a tracker, a chain entry or a
  // write-back slot, a new operation takes one only if another stays free
  // for the retry. The park retries its ready entries in turn, so none of
  // them can be passed for ever by new misses.
  assign take_resources = t1_retry_q || !park_resource_wait || spare_q;

  // An operation whose resources are busy parks ready to retry, and one
  // that waits for a way or a write-back parks until the event that frees it.
  always_comb begin
    action           = ACTION_NONE;
    requeue_ready    = 1'b0;
    requeue_resource = 1'b0;
    requeue_alone    = 1'b0;
    park_way         = 1'b0;
    if (t1_valid_q) begin
      if (t1_op_q.flush_step) begin
        if (t1_flush_ready_any_q) begin
          if (wb_tag_free_valid && data_tag_ready && take_resources) begin
            action        = ACTION_FLUSH_LINE;
            requeue_ready = t1_flush_more_ready_q;
          end else begin
            action           = ACTION_PARK;
            requeue_ready    = 1'b1;
            requeue_resource = 1'b1;
          end
        end else if (t1_flush_candidates_any_q) begin
          action = ACTION_PARK;
        end else begin
          action = ACTION_FLUSH_DONE;
        end
      end else if (!t1_retry_q && (t1_park_record_q || t1_park_claim_q)) begin
        action = ACTION_PARK;
      end else if (follow || (hit && !tracker_match)) begin
        action        = data_tag_ready ? ACTION_HIT : ACTION_PARK;
        requeue_ready = 1'b1;
        requeue_alone = 1'b1;
      end else if (chain_join && chain_closed) begin
        // Waits for the end of the chain, woken by the freed tracker
        action        = ACTION_PARK;
        requeue_alone = 1'b1;
      end else if (chain_join) begin
        action           = (track_tag_chain_free && take_resources) ? ACTION_JOIN : ACTION_PARK;
        requeue_ready    = 1'b1;
        requeue_resource = 1'b1;
        requeue_alone    = 1'b1;
      end else if (!t1_retry_q && (t1_park_set_q || set_stalled)) begin
        action        = ACTION_PARK;
        requeue_ready = stall_short && !t1_park_set_q;
      end else if (set_stalled) begin
        action        = ACTION_PARK;
        requeue_ready = stall_short;
        park_way      = !wb_match;
      end else if ((!victim_dirty || (wb_tag_free_valid && data_tag_ready))
                   && (miss_no_fetch ? data_tag_ready
                                     : (track_tag_free_valid && track_tag_chain_free))
                   && take_resources) begin
        action = ACTION_MISS;
      end else begin
        action           = ACTION_PARK;
        requeue_ready    = 1'b1;
        requeue_resource = 1'b1;
      end
    end
  end

  assign requeue = (action == ACTION_PARK) || ((action == ACTION_FLUSH_LINE) && t1_flush_more_q);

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

  // ===========================================================================
  // T1 outputs
  // ===========================================================================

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
  assign tag_wb_line = (action == ACTION_FLUSH_LINE) ? LINE_W'({set, flush_way})
                                                     : LINE_W'({set, victim_way});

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
  assign tag_flush_step_done = t1_valid_q && t1_op_q.flush_step && !requeue;

  // A flush step keeps the ways it has written in its low time stamp bits
  // while it waits in the park, so that a line dirtied again is not taken
  // twice and the step ends under traffic.
  rcache_op_t park_op;

  always_comb begin
    park_op = t1_op_q;
    if (action == ACTION_FLUSH_LINE) begin
      park_op.op.timestamp[CACHE_WAY_COUNT-1:0] = flush_done | (CACHE_WAY_COUNT'(1) << flush_way);
    end
  end

  // ===========================================================================
  // T0 view of the set
  // ===========================================================================

  // Every mask is formed in the view from flops, with the update that T1
  // makes in this cycle merged in, so T1 sees the state of its own cycle. A
  // way or a slot freed in this cycle still counts as held, which is safe,
  // and its event reaches the park late enough to wake a miss parked on it.
  logic park_write;
  logic park_release;

  assign park_write   = requeue && !t1_retry_q;
  assign park_release = t1_valid_q && t1_retry_q && !requeue;

  nfm_rcache_tag_view #(
      .CACHE_SET_COUNT(CACHE_SET_COUNT),
      .CACHE_WAY_COUNT(CACHE_WAY_COUNT),
      .TRACKER_COUNT  (TRACKER_COUNT),
      .RECORD_COUNT   (RECORD_COUNT)
  ) u_view (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .tag_view_record              (t0_op_q.op.record_index[INDEX_W-1:0]),
      .tag_view_flush_step          (t0_op_q.flush_step),
      .tag_view_flush_done          (t0_op_q.op.timestamp[CACHE_WAY_COUNT-1:0]),
      .tag_view_t1_valid            (t1_valid_q),
      .tag_view_t1_record           (t1_op_q.op.record_index[INDEX_W-1:0]),
      .tag_view_miss                (action == ACTION_MISS),
      .tag_view_flush_line          (action == ACTION_FLUSH_LINE),
      .tag_view_victim_way          (victim_way),
      .tag_view_flush_way           (flush_way),
      .tag_view_evict_valid         (tag_wb_alloc_valid),
      .tag_view_evict_tag           (tag_wb_record[INDEX_W-1:SET_W]),
      .tag_view_park_write          (park_write),
      .tag_view_park_release        (park_release),
      .tag_view_park_free_index     (park_free_index),
      .tag_view_park_index          (t1_retry_index_q),
      .tag_track_alloc_valid        (tag_track_alloc_valid),
      .tag_track_join_valid         (tag_track_join_valid),
      .tag_track_join_id            (tag_track_join_id),
      .tag_data_valid               (tag_data_valid),
      .tag_data_item                (tag_data_item),
      .track_tag_valid              (track_tag_valid),
      .track_tag_record             (track_tag_record),
      .track_tag_line               (track_tag_line),
      .track_tag_count              (track_tag_count),
      .track_tag_current_id         (track_tag_current_id),
      .track_tag_free_id            (track_tag_free_id),
      .track_tag_pop_valid          (track_tag_pop_valid),
      .track_tag_release_valid      (track_tag_release_valid),
      .track_tag_release_id         (track_tag_release_id),
      .track_tag_flight_valid       (track_tag_flight_valid),
      .track_tag_flight_line        (track_tag_flight_line),
      .wb_tag_valid                 (wb_tag_valid),
      .wb_tag_record                (wb_tag_record),
      .wb_tag_keep                  (wb_tag_keep),
      .wb_tag_line                  (wb_tag_line),
      .data_tag_flight_valid        (data_tag_flight_valid),
      .data_tag_flight_line         (data_tag_flight_line),
      .exec_tag_flight_valid        (exec_tag_flight_valid),
      .exec_tag_flight_line         (exec_tag_flight_line),
      .exec_write_valid             (exec_write_valid),
      .exec_write_line              (exec_write_line),
      .exec_write_dirty             (exec_write_dirty),
      .park_view_record_hits        (park_lookup_record_hits),
      .park_view_set_hits           (park_lookup_set_hits),
      .park_view_claim              (park_claim),
      .view_tag_set_valid           (t1_set_valid_q),
      .view_tag_set_dirty           (t1_set_dirty_q),
      .view_tag_avail               (t1_avail_q),
      .view_tag_victim_any          (t1_victim_any_q),
      .view_tag_invalid_any         (t1_invalid_any_q),
      .view_tag_invalid_way         (t1_invalid_way_q),
      .view_tag_flight_only         (t1_flight_only_q),
      .view_tag_flush_ready_any     (t1_flush_ready_any_q),
      .view_tag_flush_candidates_any(t1_flush_candidates_any_q),
      .view_tag_flush_way           (t1_flush_way_q),
      .view_tag_flush_more          (t1_flush_more_q),
      .view_tag_flush_more_ready    (t1_flush_more_ready_q),
      .view_tag_tracker_match       (t1_tracker_match_q),
      .view_tag_tracker_id          (t1_tracker_id_q),
      .view_tag_count_zero          (t1_count_zero_q),
      .view_tag_count_one           (t1_count_one_q),
      .view_tag_wb_match            (t1_wb_match_q),
      .view_tag_evict               (t1_evict_q),
      .view_tag_evict_tag           (t1_evict_tag_q),
      .view_tag_park_record         (t1_park_record_q),
      .view_tag_park_set            (t1_park_set_q),
      .view_tag_park_claim          (t1_park_claim_q),
      .view_tag_park_set_hits       (t1_park_set_hits_q)
  );

  // ===========================================================================
  // T1 registers
  // ===========================================================================

  // The op ahead wrote this set in the cycle of the read, which the RAM misses
  logic t0_same_set;

  assign t0_same_set = t1_valid_q && (t0_op_q.op.record_index[SET_W-1:0] == set);

  always_ff @(posedge clk) begin
    t1_op_q          <= t0_op_q;
    t1_retry_q       <= t0_retry_q;
    t1_retry_index_q <= t0_retry_index_q;
    t1_forward_q     <= t0_same_set && tag_write;
    prev_word_q      <= tag_write_word;
  end


  // ===========================================================================
  // Parked misses
  // ===========================================================================

  // An operation that cannot finish in T1 is parked so that other sets pass
  // it. Every later operation of a parked record and every later miss of its
  // set parks behind it, which keeps the order of each record.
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
      .park_tag_claim             (park_claim),
      .tag_park_set_hits          (t1_park_set_hits_q),
      .park_tag_free_index        (park_free_index),
      .park_tag_space             (park_space),
      .tag_park_write             (park_write),
      .tag_park_ready             (requeue_ready),
      .tag_park_resource          (requeue_resource),
      .tag_park_alone             (requeue_alone),
      .park_tag_resource_wait     (park_resource_wait),
      .tag_park_op                (park_op),
      .tag_park_repark            (t1_valid_q && t1_retry_q && requeue),
      .tag_park_way               (park_way),
      .tag_park_release           (park_release),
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
