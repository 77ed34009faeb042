// =============================================================================
// nfm_cmd_path.sv : one slot's cuckoo path and read sets
// =============================================================================

module nfm_cmd_path
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PATH_W-1:0] path_depth_limit,

    // Read results for this slot: the candidate read starts a new plan
    input  logic                                             path_result,
    input  logic                                             path_result_candidate,
    input  logic                                             path_result_search,
    input  logic         [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] path_result_index,
    input  exact_entry_t [EXACT_WAYS-1:0]                    path_result_entry,
    output logic                                             path_step_continue,
    output logic                                             path_found,
    output flow_key_t                                        path_victim_key,

    // Every candidate set read for the plan, for the stale-read check
    output set_index_t [SEARCH_SETS-1:0] path_set_index,
    output logic       [SET_COUNT_W-1:0] path_set_count,

    // Moves, free end first
    input  logic                             path_move_next,
    output logic         [  EXACT_WAY_W-1:0] path_move_way,
    output logic         [EXACT_INDEX_W-1:0] path_move_index,
    output logic                             path_move_new_rule,
    output exact_entry_t                     path_move_entry,
    output logic                             path_move_last
);

  localparam int unsigned NODE_W = $clog2(CUCKOO_DEPTH_MAX);
  localparam int unsigned WALK_W = EXACT_WAY_W;
  localparam logic [WALK_W-1:0] LAST_WALK = WALK_W'(CUCKOO_WALKS - 1);

  typedef struct packed {
    logic [EXACT_WAY_W-1:0]   way;
    logic [EXACT_INDEX_W-1:0] index;
  } slot_address_t;

  slot_address_t [CUCKOO_DEPTH_MAX-1:0] node_address_q;
  exact_entry_t  [CUCKOO_DEPTH_MAX-1:0] node_entry_q;
  exact_entry_t  [      EXACT_WAYS-1:0] first_entry_q;
  logic          [     EXACT_WAY_W-1:0] first_start_q;
  logic          [          PATH_W-1:0] path_length_q;
  logic          [          WALK_W-1:0] walk_q;
  logic                                 found_q;
  flow_key_t                            victim_key_q;
  set_index_t    [     SEARCH_SETS-1:0] set_index_q;
  logic          [     SET_COUNT_W-1:0] set_count_q;
  slot_address_t                        move_address_q;
  logic          [          PATH_W-1:0] move_left_q;

  // ===========================================================================
  // Search step over one candidate set
  // ===========================================================================

  logic          [      EXACT_WAYS-1:0] on_path;
  logic                                 free_found;
  logic          [     EXACT_WAY_W-1:0] free_way;
  logic                                 victim_found;
  logic          [     EXACT_WAY_W-1:0] victim_way;
  logic          [     EXACT_WAY_W-1:0] victim_start;
  logic                                 step;
  logic          [          PATH_W-1:0] path_length;
  logic                                 extend;
  logic                                 restart;
  logic          [     EXACT_WAY_W-1:0] restart_way;

  // The candidate read of the rule itself starts walk 0 with an empty path
  assign step        = path_result_candidate || path_result_search;
  assign path_length = path_result_search ? path_length_q : '0;

  // A slot already on the path is never taken again
  always_comb begin
    for (int w = 0; w < EXACT_WAYS; w++) begin
      on_path[w] = 1'b0;
      for (int k = 0; k < CUCKOO_DEPTH_MAX; k++) begin
        if (PATH_W'(k) < path_length && node_address_q[k].way == EXACT_WAY_W'(w)
            && node_address_q[k].index == path_result_index[w]) begin
          on_path[w] = 1'b1;
        end
      end
    end
  end

  // Lowest free way. The victim search starts at the way given by the low
  // bits of the way 0 index, so that walks do not all leave through way 0.
  assign victim_start = path_result_index[0][EXACT_WAY_W-1:0];

  always_comb begin
    free_found   = 1'b0;
    free_way     = '0;
    victim_found = 1'b0;
    victim_way   = '0;
    for (int w = EXACT_WAYS - 1; w >= 0; w--) begin
      if (!path_result_entry[w].valid) begin
        free_found = 1'b1;
        free_way   = EXACT_WAY_W'(w);
      end
    end
    for (int j = EXACT_WAYS - 1; j >= 0; j--) begin
      if (path_result_entry[victim_start+EXACT_WAY_W'(j)].valid
          && !on_path[victim_start+EXACT_WAY_W'(j)]) begin
        victim_found = 1'b1;
        victim_way   = victim_start + EXACT_WAY_W'(j);
      end
    end
  end

  // A walk that ends without a free slot starts the next one from the
  // rule's own candidate set, kept from the first read, so walk n leaves
  // through way (start + n) and every first victim is tried once.
  assign extend = step && !free_found && victim_found && (path_length < path_depth_limit);
  assign restart = path_result_search && !free_found && !extend && (walk_q != LAST_WALK);
  assign restart_way = first_start_q + walk_q + 1'b1;
  assign path_step_continue = extend || restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_length_q <= '0;
      walk_q        <= '0;
      found_q       <= 1'b0;
    end else if (path_result) begin
      path_length_q <= restart ? PATH_W'(1) : extend ? path_length + 1'b1 : path_length;
      walk_q        <= !path_result_search ? '0 : restart ? walk_q + 1'b1 : walk_q;
      found_q       <= step && free_found;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < CUCKOO_DEPTH_MAX; k++) begin
      if (restart && k == 0) begin
        node_address_q[k].way   <= restart_way;
        node_address_q[k].index <= set_index_q[0][restart_way];
        node_entry_q[k]         <= first_entry_q[restart_way];
      end else if (extend && path_length == PATH_W'(k)) begin
        node_address_q[k].way   <= victim_way;
        node_address_q[k].index <= path_result_index[victim_way];
        node_entry_q[k]         <= path_result_entry[victim_way];
      end
    end
    if (restart) begin
      victim_key_q <= first_entry_q[restart_way].key;
    end else if (extend) begin
      victim_key_q <= path_result_entry[victim_way].key;
    end
    if (path_result_candidate) begin
      first_entry_q <= path_result_entry;
      first_start_q <= victim_start;
    end
  end

  // ===========================================================================
  // Read sets since the candidate read
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_count_q <= '0;
    end else if (path_result && !path_result_search) begin
      set_count_q <= SET_COUNT_W'(1);
    end else if (path_result_search) begin
      set_count_q <= set_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SEARCH_SETS; k++) begin
      if (path_result && (path_result_search ? set_count_q == SET_COUNT_W'(k) : k == 0)) begin
        set_index_q[k] <= path_result_index;
      end
    end
  end

  // ===========================================================================
  // Moves
  // ===========================================================================

  // Write k carries the rule of node k-1 into the slot freed for it, so every
  // rule sits in its new slot before its old slot is overwritten.
  logic [NODE_W-1:0] move_source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_left_q <= '0;
    end else if (path_result_search && free_found) begin
      move_left_q <= path_length;
    end else if (path_move_next && move_left_q != '0) begin
      move_left_q <= move_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (path_result_search && free_found) begin
      move_address_q.way   <= free_way;
      move_address_q.index <= path_result_index[free_way];
    end else if (path_move_next && move_left_q != '0) begin
      move_address_q <= node_address_q[NODE_W'(move_left_q-1'b1)];
    end
  end

  assign move_source        = NODE_W'(move_left_q - 1'b1);

  assign path_found         = found_q;
  assign path_victim_key    = victim_key_q;
  assign path_set_index     = set_index_q;
  assign path_set_count     = set_count_q;
  assign path_move_way      = move_address_q.way;
  assign path_move_index    = move_address_q.index;
  assign path_move_new_rule = move_left_q == '0;
  assign path_move_entry    = node_entry_q[move_source];
  assign path_move_last     = move_left_q == '0;

endmodule
