// =============================================================================
// nfm_parse_checker.sv : nfm_parse handshake and walk assertions
// =============================================================================

// The assertions sample rst_n on the clock as well as the flops reset on it.
/* verilator lint_off SYNCASYNCNET */
module nfm_parse_checker
  import nfm_pkg::*;
  import nfm_parse_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              rx_parse_valid,
    input logic              rx_parse_ready,
    input desc_t             rx_parse_desc,
    input logic              parse_exact_valid,
    input logic              parse_exact_ready,
    input parsed_t           parse_exact_parsed,
    input logic              csr_parse_key_ignore_port,
    input logic              csr_parse_key_ignore_vlan,
    input logic              key_ignore_port_q,
    input logic              key_ignore_vlan_q,
    input logic              advance,
    input logic              skid_valid_q,
    input logic              walk_push,
    input logic              valid_s1,
    // Only the walk fields under assertion are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_t             walk_s1,
    input logic              valid_s2,
    input walk_t             walk_s2,
    input logic              valid_s3,
    input walk_t             walk_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [STEPS:0] step_valid,
    input walk_t   [STEPS:0] step_walk
);

  localparam int unsigned DEPTH = STEPS + 3 + 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_out_hold :
  assert property (parse_exact_valid && !parse_exact_ready |=> parse_exact_valid && $stable(
      parse_exact_parsed
  ));

  a_in_hold :
  assert property (rx_parse_valid && !rx_parse_ready |=> rx_parse_valid && $stable(rx_parse_desc));

  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !rx_parse_ready && !parse_exact_valid);

  a_skid_only_behind_output :
  assert property (skid_valid_q |-> parse_exact_valid && !advance && !walk_push);

  a_ready_is_advance :
  assert property (rx_parse_ready |-> advance);

  // ===========================================================================
  // Nothing lost or duplicated
  // ===========================================================================

  logic [COUNT_W-1:0] in_flight_q;
  logic [COUNT_W-1:0] held_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(rx_parse_valid && rx_parse_ready) -
          COUNT_W'(parse_exact_valid && parse_exact_ready);
    end
  end

  always_comb begin
    held_count = COUNT_W'(valid_s1) + COUNT_W'(valid_s2) + COUNT_W'(valid_s3) +
        COUNT_W'(parse_exact_valid) + COUNT_W'(skid_valid_q);
    for (int k = 1; k <= STEPS; k++) begin
      held_count = held_count + COUNT_W'(step_valid[k]);
    end
  end

  a_conservation :
  assert property (in_flight_q == held_count);

  // ===========================================================================
  // Key settings
  // ===========================================================================

  a_key_copy_at_marker :
  assert property (rx_parse_valid && rx_parse_ready && rx_parse_desc.marker &&
                   !rx_parse_desc.rule_mark |=>
                   key_ignore_port_q == $past(
      csr_parse_key_ignore_port
  ) && key_ignore_vlan_q == $past(
      csr_parse_key_ignore_vlan
  ));

  a_key_hold :
  assert property (!(rx_parse_valid && rx_parse_ready && rx_parse_desc.marker &&
                     !rx_parse_desc.rule_mark) |=> $stable(
      key_ignore_port_q
  ) && $stable(
      key_ignore_vlan_q
  ));

  // ===========================================================================
  // Walk
  // ===========================================================================

  a_l2_next :
  assert property (valid_s1 |-> walk_s1.next inside {WALK_DONE, WALK_MPLS, WALK_IPV4, WALK_IPV6});

  a_l2_position :
  assert property (valid_s1 |-> walk_s1.position >= POSITION_W'(L2_FIRST_WORD) &&
                   walk_s1.position <= POSITION_W'(L2_FIRST_WORD + 2));

  a_mpls_next :
  assert property (valid_s2 |-> walk_s2.next inside {WALK_DONE, WALK_NIBBLE, WALK_IPV4, WALK_IPV6});

  a_mpls_count :
  assert property (valid_s2 |-> walk_s2.flags.mpls_count <= 3'(MPLS_MAX));

  a_l3_next :
  assert property (valid_s3 |-> walk_s3.next inside {WALK_DONE, WALK_L4_SELECT, WALK_EXTENSION});

  a_l4_select_position :
  assert property (valid_s3 && walk_s3.next == WALK_L4_SELECT |->
                   walk_s3.position >= POSITION_W'(L4_FIRST_WORD));

  a_extension_position :
  assert property (valid_s3 && walk_s3.next == WALK_EXTENSION |->
                   walk_s3.position >= POSITION_W'(STEP_FIRST_WORD));

  for (genvar k = 1; k < STEPS; k++) begin : g_step
    a_step_next :
    assert property (step_valid[k] |-> step_walk[k].next != WALK_L4_SELECT);

    a_step_position :
    assert property (step_valid[k] && step_walk[k].next == WALK_EXTENSION |->
                     step_walk[k].position >= POSITION_W'(STEP_FIRST_WORD + EXT_MIN_WORDS * k) &&
                     step_walk[k].flags.ext_count == 3'(k));
  end

  // A header start plus the room left is the parse limit, at most the window.
  // A room that wrapped below zero breaks this.
  function automatic logic room_inside(input logic [POSITION_W-1:0] position,
                                       input logic [LIMIT_W-1:0] room);
    return (LIMIT_W + 1)'(start_byte(position)) + (LIMIT_W + 1)'(room) <=
        (LIMIT_W + 1)'(WINDOW_BYTES);
  endfunction

  a_l2_room :
  assert property (valid_s1 && walk_s1.next != WALK_DONE |-> room_inside(
      walk_s1.position, walk_s1.room
  ));

  a_mpls_room :
  assert property (valid_s2 && walk_s2.next != WALK_DONE |-> room_inside(
      walk_s2.position, walk_s2.room
  ));

  for (genvar k = 0; k <= STEPS; k++) begin : g_step_room
    a_step_room :
    assert property (step_valid[k] && step_walk[k].next != WALK_DONE |-> room_inside(
        step_walk[k].position, step_walk[k].room
    ));
  end

  a_walk_ended :
  assert property (step_valid[STEPS] |-> step_walk[STEPS].next inside {WALK_DONE, WALK_L4_DECODE});

  a_ext_count :
  assert property (step_valid[STEPS] |-> step_walk[STEPS].flags.ext_count <= 3'(EXT_MAX));

  // ===========================================================================
  // Output record
  // ===========================================================================

  a_l4_valid_offset :
  assert property (parse_exact_valid && !parse_exact_parsed.marker &&
                   parse_exact_parsed.header.flags.l4_valid |->
                   parse_exact_parsed.header.l4_offset != '0);

  a_key_matches_record :
  assert property (parse_exact_valid |->
                   parse_exact_parsed.key.ip_proto == parse_exact_parsed.header.ip_proto &&
                   parse_exact_parsed.key.src_port == parse_exact_parsed.header.src_port &&
                   parse_exact_parsed.key.dst_port == parse_exact_parsed.header.dst_port &&
                   parse_exact_parsed.key.l3_type == parse_exact_parsed.header.flags.l3_type);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind nfm_parse nfm_parse_checker u_nfm_parse_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_parse_valid           (rx_parse_valid),
    .rx_parse_ready           (rx_parse_ready),
    .rx_parse_desc            (rx_parse_desc),
    .parse_exact_valid        (parse_exact_valid),
    .parse_exact_ready        (parse_exact_ready),
    .parse_exact_parsed       (parse_exact_parsed),
    .csr_parse_key_ignore_port(csr_parse_key_ignore_port),
    .csr_parse_key_ignore_vlan(csr_parse_key_ignore_vlan),
    .key_ignore_port_q        (key_ignore_port_q),
    .key_ignore_vlan_q        (key_ignore_vlan_q),
    .advance                  (advance),
    .skid_valid_q             (skid_valid_q),
    .walk_push                (walk_push),
    .valid_s1                 (valid_s1),
    .walk_s1                  (walk_s1),
    .valid_s2                 (valid_s2),
    .walk_s2                  (walk_s2),
    .valid_s3                 (valid_s3),
    .walk_s3                  (walk_s3),
    .step_valid               (step_valid),
    .step_walk                (step_walk)
);
