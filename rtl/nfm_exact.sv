// =============================================================================
// nfm_exact.sv : exact table lookup, action resolution and dispatch
// =============================================================================

module nfm_exact
  import nfm_pkg::*;
  import nfm_exact_pkg::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH   = EXACT_WAY_ENTRIES,
    parameter int unsigned EXACT_STASH_DEPTH = STASH_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Parsed packets
    input  logic    parse_exact_valid,
    output logic    parse_exact_ready,
    input  parsed_t parse_exact_parsed,

    // Table operations and results
    input  logic          cmd_exact_op_valid,
    output logic          cmd_exact_op_ready,
    input  table_op_t     cmd_exact_op,
    output logic          exact_cmd_result_valid,
    output table_result_t exact_cmd_result,

    // Record path
    output logic       exact_rcache_op_valid,
    input  logic       exact_rcache_op_ready,
    output record_op_t exact_rcache_op,

    // Delivery path
    output logic      exact_out_delivery_valid,
    input  logic      exact_out_delivery_ready,
    output delivery_t exact_out_delivery,

    // Cell free
    output logic              exact_pbuf_free_valid,
    input  logic              exact_pbuf_free_ready,
    output logic [CELL_W-1:0] exact_pbuf_free_handle,

    // Settings and counters
    input  logic [        63:0] csr_exact_default_action,
    output logic                exact_csr_commit_done,
    output logic [COUNTERS-1:0] exact_csr_count,

    // Rule marks and the end of the table clear
    output mark_sequence_t exact_cmd_mark_sequence,
    output logic           exact_cmd_clear_done
);

  localparam int unsigned WAY_ADDR_W = $clog2(EXACT_WAY_DEPTH);
  localparam logic [EXACT_INDEX_W-1:0] CLEAR_LAST = EXACT_INDEX_W'(EXACT_WAY_DEPTH - 1);

  if (EXACT_WAY_DEPTH != EXACT_WAY_ENTRIES && (EXACT_WAY_DEPTH < 2 || EXACT_WAY_DEPTH >= (1 << EXACT_HASH_W)
      || (EXACT_WAY_DEPTH & (EXACT_WAY_DEPTH - 1)) != 0)) begin : g_way_size_check
    $error("EXACT_WAY_DEPTH must be %0d or a smaller power of two", EXACT_WAY_ENTRIES);
  end

  if (EXACT_STASH_DEPTH > STASH_ENTRIES || EXACT_STASH_DEPTH < 2
      || (EXACT_STASH_DEPTH & (EXACT_STASH_DEPTH - 1)) != 0) begin : g_stash_size_check
    $error("EXACT_STASH_DEPTH must be a power of two from 2 to %0d", STASH_ENTRIES);
  end

  if (TABLE_WRITE_W > PACKET_INFO_W) begin : g_write_fit_check
    $error("table_write_t must fit in packet_info_t");
  end

  typedef logic [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] way_index_t;

  logic                                   stage_advance;

  // Table clear after reset
  logic                                   clear_done_q;
  logic                                   clear_active;
  logic           [    EXACT_INDEX_W-1:0] clear_index_q;

  // Stage 0 to 3
  logic                                   item_valid_s0;
  lookup_item_t                           item_s0;
  logic                                   item_valid_s1_q;
  lookup_item_t                           item_s1_q;
  logic                                   item_valid_s2_q;
  lookup_item_t                           item_s2_q;
  logic                                   item_valid_s3_q;
  lookup_item_t                           item_s3_q;
  table_write_t                           write_s3;
  way_index_t                             hash_index_s3;

  // Read point
  logic                                   read_s3;
  logic                                   slot_write_s3;
  logic                                   rule_mark_s3;
  mark_sequence_t                         mark_sequence_q;
  logic                                   stash_write_s3;
  logic                                   wild_write_s3;
  logic           [       EXACT_WAYS-1:0] way_enable_s3;
  logic           [       EXACT_WAYS-1:0] way_write_enable_s3;
  way_index_t                             way_address_s3;
  exact_entry_t                           way_write_data_s3;
  exact_entry_t   [       EXACT_WAYS-1:0] way_read_data_s4;

  logic           [EXACT_STASH_DEPTH-1:0] stash_valid_q;
  flow_key_t      [EXACT_STASH_DEPTH-1:0] stash_key_q;
  action_t        [EXACT_STASH_DEPTH-1:0] stash_action_q;
  logic           [EXACT_STASH_DEPTH-1:0] stash_match_s3;
  stash_result_t                          stash_s3;

  // Stage 4 to 6
  logic                                   item_valid_s4_q;
  lookup_item_t                           item_s4_q;
  way_index_t                             index_s4_q;
  stash_result_t                          stash_s4_q;
  logic                                   table_empty_s4_q;

  logic                                   item_valid_s5_q;
  lookup_item_t                           item_s5_q;
  way_index_t                             index_s5_q;
  stash_result_t                          stash_s5_q;
  exact_entry_t   [       EXACT_WAYS-1:0] entry_s5_q;
  logic           [       EXACT_WAYS-1:0] way_hit_s5;

  logic                                   item_valid_s6_q;
  tail_item_t                             item_s6_q;
  way_index_t                             index_s6_q;
  stash_result_t                          stash_s6_q;
  exact_entry_t   [       EXACT_WAYS-1:0] entry_s6_q;
  logic           [       EXACT_WAYS-1:0] way_hit_s6_q;

  logic                                   wild_hit_s6;
  action_t                                wild_action_s6;
  logic           [         ACTION_W-1:0] default_action_xor_q;
  action_t                                default_action;
  logic                                   exact_hit_s6;
  action_t                                exact_action_s6;
  resolved_item_t                         resolved_s6;

  // ===========================================================================
  // Lookup arbiter
  // ===========================================================================

  nfm_exact_arb u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_advance     (stage_advance),
      .table_ready       (clear_done_q),
      .parse_exact_valid (parse_exact_valid),
      .parse_exact_ready (parse_exact_ready),
      .parse_exact_parsed(parse_exact_parsed),
      .cmd_exact_op_valid(cmd_exact_op_valid),
      .cmd_exact_op_ready(cmd_exact_op_ready),
      .cmd_exact_op      (cmd_exact_op),
      .arb_item_valid_s0 (item_valid_s0),
      .arb_item_s0       (item_s0)
  );

  // ===========================================================================
  // Stages 1 and 2: hash
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s1_q <= 1'b0;
      item_valid_s2_q <= 1'b0;
      item_valid_s3_q <= 1'b0;
    end else if (stage_advance) begin
      item_valid_s1_q <= item_valid_s0;
      item_valid_s2_q <= item_valid_s1_q;
      item_valid_s3_q <= item_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      item_s1_q <= item_s0;
      item_s2_q <= item_s1_q;
      item_s3_q <= item_s2_q;
    end
  end

  nfm_exact_hash #(
      .EXACT_WAY_DEPTH(EXACT_WAY_DEPTH)
  ) u_hash (
      .clk          (clk),
      .stage_advance(stage_advance),
      .item_key_s1  (item_s1_q.key),
      .hash_index_s3(hash_index_s3)
  );

  // ===========================================================================
  // Table clear after reset
  // ===========================================================================

  // The way RAMs hold random words after power-up. All four are cleared in
  // EXACT_WAY_DEPTH cycles; packets miss the ways meanwhile and table
  // operations wait, so the table reads as empty from the first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_done_q  <= 1'b0;
      clear_index_q <= '0;
    end else if (clear_active) begin
      clear_index_q <= clear_index_q + EXACT_INDEX_W'(1);
      if (clear_index_q == CLEAR_LAST) begin
        clear_done_q <= 1'b1;
      end
    end
  end

  assign clear_active = !clear_done_q;

  // ===========================================================================
  // Stage 3: read point
  // ===========================================================================

  assign write_s3 = table_write_t'(item_s3_q.packet[TABLE_WRITE_W-1:0]);

  // Every item reads or writes the ways, the stash and the wildcard rules in
  // this stage, in stream order. The ways are enabled only when the pipeline
  // advances, so their read data stays valid through a stall.
  assign read_s3 = item_valid_s3_q &&
      (item_s3_q.kind == ITEM_PACKET || item_s3_q.kind == ITEM_READ);
  assign slot_write_s3 = item_valid_s3_q && item_s3_q.kind == ITEM_WRITE_SLOT;
  assign stash_write_s3 = stage_advance && item_valid_s3_q && item_s3_q.kind == ITEM_WRITE_STASH;
  assign wild_write_s3 = stage_advance && item_valid_s3_q && item_s3_q.kind == ITEM_WRITE_WILD;

  always_comb begin
    way_write_data_s3.valid  = write_s3.valid;
    way_write_data_s3.key    = item_s3_q.key;
    way_write_data_s3.action = write_s3.action;
    if (clear_active) begin
      way_write_data_s3 = '0;
    end
  end

  for (genvar way = 0; way < EXACT_WAYS; way++) begin : g_way
    logic slot_write_way_s3;

    assign slot_write_way_s3 = slot_write_s3 && write_s3.way == EXACT_WAY_W'(way);
    assign way_write_enable_s3[way] = clear_active || (stage_advance && slot_write_way_s3);
    assign way_enable_s3[way] = clear_active || (stage_advance && (read_s3 || slot_write_way_s3));
    assign way_address_s3[way] = clear_active ? clear_index_q :
        slot_write_way_s3 ? write_s3.index : hash_index_s3[way];

    nfm_ram_1rw #(
        .WIDTH(EXACT_ENTRY_W),
        .DEPTH(EXACT_WAY_DEPTH)
    ) u_way (
        .clk         (clk),
        .enable      (way_enable_s3[way]),
        .write_enable(way_write_enable_s3[way]),
        .address     (WAY_ADDR_W'(way_address_s3[way])),
        .write_data  (way_write_data_s3),
        .read_data   (way_read_data_s4[way])
    );
  end

  // Stash
  for (genvar entry = 0; entry < EXACT_STASH_DEPTH; entry++) begin : g_stash
    logic stash_write_entry_s3;

    assign stash_write_entry_s3  = stash_write_s3 && write_s3.stash_index == STASH_W'(entry);
    assign stash_match_s3[entry] = stash_valid_q[entry] && stash_key_q[entry] == item_s3_q.key;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_valid_q[entry] <= 1'b0;
      end else if (stash_write_entry_s3) begin
        stash_valid_q[entry] <= write_s3.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (stash_write_entry_s3) begin
        stash_key_q[entry]    <= item_s3_q.key;
        stash_action_q[entry] <= write_s3.action;
      end
    end
  end

  // Lowest matching stash entry
  always_comb begin
    logic [EXACT_STASH_DEPTH-1:0] lower_hit;
    logic [EXACT_STASH_DEPTH-1:0] first_hit;
    logic [EXACT_STASH_DEPTH-1:0] free_entries;

    for (int entry = 0; entry < EXACT_STASH_DEPTH; entry++) begin
      lower_hit[entry] = |(stash_match_s3 & EXACT_STASH_DEPTH'((1 << entry) - 1));
    end
    first_hit          = stash_match_s3 & ~lower_hit;

    stash_s3.hit       = |first_hit;
    stash_s3.hit_index = '0;
    stash_s3.action    = '0;
    free_entries       = ~stash_valid_q;
    stash_s3.free      = STASH_ENTRIES'(free_entries);
    for (int entry = 0; entry < EXACT_STASH_DEPTH; entry++) begin
      if (first_hit[entry]) begin
        stash_s3.hit_index |= STASH_W'(entry);
      end
      stash_s3.action |= first_hit[entry] ? stash_action_q[entry] : '0;
    end
  end

  // Wildcard rules, result in stage 6
  nfm_wild u_wild (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .exact_wild_advance    (stage_advance),
      .exact_wild_key_s3     (item_s3_q.key),
      .exact_wild_write_valid(wild_write_s3),
      .exact_wild_write_index(write_s3.wild_index),
      .exact_wild_write_rule ({write_s3.valid, item_s3_q.key, write_s3.mask, write_s3.action}),
      .wild_exact_hit_s6     (wild_hit_s6),
      .wild_exact_action_s6  (wild_action_s6)
  );

  // Rule marks
  // A rule mark ends at the read point. Its sequence tells the command engine
  // that every item ahead of the mark has been looked up.
  assign rule_mark_s3 = item_valid_s3_q && item_s3_q.kind == ITEM_RULE_MARK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sequence_q <= '0;
    end else if (stage_advance && rule_mark_s3) begin
      mark_sequence_q <= mark_sequence_t'(item_s3_q.packet);
    end
  end

  assign exact_cmd_mark_sequence = mark_sequence_q;
  assign exact_cmd_clear_done    = clear_done_q;

  // ===========================================================================
  // Stage 4: way read data
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s4_q <= 1'b0;
      item_valid_s5_q <= 1'b0;
      item_valid_s6_q <= 1'b0;
    end else if (stage_advance) begin
      item_valid_s4_q <= item_valid_s3_q && !rule_mark_s3;
      item_valid_s5_q <= item_valid_s4_q;
      item_valid_s6_q <= item_valid_s5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      item_s4_q        <= item_s3_q;
      index_s4_q       <= hash_index_s3;
      stash_s4_q       <= stash_s3;
      table_empty_s4_q <= clear_active;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      item_s5_q  <= item_s4_q;
      index_s5_q <= index_s4_q;
      stash_s5_q <= stash_s4_q;
      for (int way = 0; way < EXACT_WAYS; way++) begin
        entry_s5_q[way]       <= way_read_data_s4[way];
        entry_s5_q[way].valid <= way_read_data_s4[way].valid && !table_empty_s4_q;
      end
    end
  end

  // ===========================================================================
  // Stage 5: key compare
  // ===========================================================================

  for (genvar way = 0; way < EXACT_WAYS; way++) begin : g_compare
    assign way_hit_s5[way] = entry_s5_q[way].valid && entry_s5_q[way].key == item_s5_q.key;
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      item_s6_q.kind     <= item_s5_q.kind;
      item_s6_q.cmd_slot <= item_s5_q.cmd_slot;
      item_s6_q.walk     <= item_s5_q.walk;
      item_s6_q.packet   <= item_s5_q.packet;
      index_s6_q         <= index_s5_q;
      stash_s6_q         <= stash_s5_q;
      entry_s6_q         <= entry_s5_q;
      way_hit_s6_q       <= way_hit_s5;
    end
  end

  // ===========================================================================
  // Stage 6: action resolution
  // ===========================================================================

  // Way 0 first, the stash last. Two hits only occur for one key in the
  // middle of a cuckoo move, and both copies then hold the same action.
  always_comb begin
    exact_hit_s6    = |way_hit_s6_q || stash_s6_q.hit;
    exact_action_s6 = stash_s6_q.action;
    for (int way = EXACT_WAYS - 1; way >= 0; way--) begin
      if (way_hit_s6_q[way]) begin
        exact_action_s6 = entry_s6_q[way].action;
      end
    end
  end

  always_comb begin
    resolved_s6.kind   = item_s6_q.kind;
    resolved_s6.packet = item_s6_q.packet;
    if (exact_hit_s6) begin
      resolved_s6.action       = exact_action_s6;
      resolved_s6.match_source = MATCH_EXACT;
    end else if (wild_hit_s6) begin
      resolved_s6.action       = wild_action_s6;
      resolved_s6.match_source = MATCH_WILD;
    end else begin
      resolved_s6.action       = default_action;
      resolved_s6.match_source = MATCH_DEFAULT;
    end
    resolved_s6.result.fence           = item_s6_q.kind == ITEM_FENCE;
    resolved_s6.result.cmd_slot        = item_s6_q.cmd_slot;
    resolved_s6.result.walk            = item_s6_q.walk;
    resolved_s6.result.index           = index_s6_q;
    resolved_s6.result.way_entry       = entry_s6_q;
    resolved_s6.result.stash_hit       = stash_s6_q.hit;
    resolved_s6.result.stash_hit_index = stash_s6_q.hit_index;
    resolved_s6.result.stash_free      = stash_s6_q.free;
  end

  // Default action, switched by a commit marker in stream order. It is held
  // XOR-ed with the reset action (drop), so that no flop is set by reset.
  localparam action_t DEFAULT_ACTION_RESET = '{
      kind: ACT_DROP,
      channel: '0,
      trim_len: '0,
      instr: INSTR_NETFLOW,
      record_index: '0
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_action_xor_q <= '0;
    end else if (stage_advance && item_valid_s6_q && item_s6_q.kind == ITEM_MARKER) begin
      default_action_xor_q <= action_from_word(csr_exact_default_action) ^ DEFAULT_ACTION_RESET;
    end
  end

  assign default_action = action_t'(default_action_xor_q ^ DEFAULT_ACTION_RESET);

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  nfm_exact_dispatch u_dispatch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .resolve_dispatch_valid_s6(item_valid_s6_q),
      .resolve_dispatch_item_s6 (resolved_s6),
      .stage_advance            (stage_advance),
      .exact_cmd_result_valid   (exact_cmd_result_valid),
      .exact_cmd_result         (exact_cmd_result),
      .exact_rcache_op_valid    (exact_rcache_op_valid),
      .exact_rcache_op_ready    (exact_rcache_op_ready),
      .exact_rcache_op          (exact_rcache_op),
      .exact_out_delivery_valid (exact_out_delivery_valid),
      .exact_out_delivery_ready (exact_out_delivery_ready),
      .exact_out_delivery       (exact_out_delivery),
      .exact_pbuf_free_valid    (exact_pbuf_free_valid),
      .exact_pbuf_free_ready    (exact_pbuf_free_ready),
      .exact_pbuf_free_handle   (exact_pbuf_free_handle),
      .exact_csr_commit_done    (exact_csr_commit_done),
      .exact_csr_count          (exact_csr_count)
  );

endmodule
