// =============================================================================
// nfm_pbuf_freelist.sv : free cell list of one buffer bank
// =============================================================================

module nfm_pbuf_freelist
  import nfm_pkg::*;
#(
    parameter  int unsigned CELL_COUNT = CELLS,
    localparam int unsigned SLOT_W     = $clog2(CELL_COUNT) - BANK_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    input  logic [SLOT_W-1:0] push_slot,
    input  logic              head_pop,
    output logic              head_valid,
    output logic [SLOT_W-1:0] head_slot
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned LOW_W = SLOT_W / 2;
  localparam int unsigned HIGH_W = SLOT_W - LOW_W;
  localparam int unsigned GROUP_SLOTS = 1 << LOW_W;
  localparam int unsigned GROUPS = 1 << HIGH_W;

  // ===========================================================================
  // State
  // ===========================================================================

  // Cells that were never allocated since reset are handed out from a counter,
  // so the list needs no initialization pass. Freed cells are kept as bits of
  // a map, one per slot, and the lowest one is taken first.
  logic [  SLOT_W:0] fresh_next_q;
  logic [ SLOTS-1:0] free_map_q;
  logic [  SLOT_W:0] stored_count_q;
  logic              head_valid_q;
  logic [SLOT_W-1:0] head_slot_q;
  logic [SLOT_W-1:0] map_first;

  logic              head_needed;
  logic              take_map;
  logic              take_fresh;

  // ===========================================================================
  // Lowest freed slot
  // ===========================================================================

  // Two levels, first the group of slots and then the slot in it
  always_comb begin
    logic [     GROUPS-1:0][GROUP_SLOTS-1:0] groups;
    logic [     GROUPS-1:0]                  group_any;
    logic [     HIGH_W-1:0]                  group_first;
    logic [GROUP_SLOTS-1:0]                  group_bits;
    logic [      LOW_W-1:0]                  slot_first;

    groups = free_map_q;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |groups[group];
    end

    group_first = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        group_first = HIGH_W'(group);
      end
    end

    group_bits = groups[group_first];
    slot_first = '0;
    for (int slot = GROUP_SLOTS - 1; slot >= 0; slot--) begin
      if (group_bits[slot]) begin
        slot_first = LOW_W'(slot);
      end
    end

    map_first = {group_first, slot_first};
  end

  // ===========================================================================
  // Head refill
  // ===========================================================================

  // The pop arrives late, so it only enables loads of values formed from flops
  assign head_needed = !head_valid_q || head_pop;
  assign take_map = head_needed && (stored_count_q != '0);
  assign take_fresh  = head_needed && (stored_count_q == '0) && (fresh_next_q != (SLOT_W + 1)'(SLOTS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_needed) begin
      head_valid_q <= take_map || take_fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (take_map || take_fresh) begin
      head_slot_q <= (stored_count_q != '0) ? map_first : fresh_next_q[SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next_q <= '0;
    end else if (take_fresh) begin
      fresh_next_q <= fresh_next_q + 1'b1;
    end
  end

  // ===========================================================================
  // Freed slots
  // ===========================================================================

  // A pushed slot is neither in the map nor at the head, so a push and a take
  // never meet on one bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push_valid && (push_slot == SLOT_W'(slot))) begin
          free_map_q[slot] <= 1'b1;
        end else if (take_map && (map_first == SLOT_W'(slot))) begin
          free_map_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Both counts are formed ahead and the late pop only picks one
  logic [SLOT_W:0] stored_after_push;
  logic [SLOT_W:0] stored_after_both;

  assign stored_after_push = stored_count_q + (SLOT_W + 1)'(push_valid);
  assign stored_after_both = stored_after_push - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (push_valid || take_map) begin
      stored_count_q <= take_map ? stored_after_both : stored_after_push;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign head_valid = head_valid_q;
  assign head_slot  = head_slot_q;

endmodule
