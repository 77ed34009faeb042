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

  localparam logic [SLOT_W:0] SLOTS = (SLOT_W + 1)'(CELL_COUNT / BANKS);

  // ===========================================================================
  // State
  // ===========================================================================

  // Cells that were never allocated since reset are handed out from a counter,
  // so the list needs no initialization pass. Freed cells go through the RAM.
  logic [  SLOT_W:0] fresh_next_q;
  logic [SLOT_W-1:0] write_pointer_q;
  logic [SLOT_W-1:0] read_pointer_q;
  logic [  SLOT_W:0] stored_count_q;
  logic              head_valid_q;
  logic              head_from_ram_q;
  logic [SLOT_W-1:0] head_fresh_q;
  logic [SLOT_W-1:0] ram_read_slot;

  logic              head_needed;
  logic              take_ram;
  logic              take_fresh;

  // ===========================================================================
  // Head refill
  // ===========================================================================

  assign head_needed = !head_valid_q || head_pop;
  assign take_ram    = head_needed && (stored_count_q != '0);
  assign take_fresh  = head_needed && (stored_count_q == '0) && (fresh_next_q != SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q    <= 1'b0;
      head_from_ram_q <= 1'b0;
    end else if (head_needed) begin
      head_valid_q    <= take_ram || take_fresh;
      head_from_ram_q <= take_ram;
    end
  end

  always_ff @(posedge clk) begin
    if (take_fresh) begin
      head_fresh_q <= fresh_next_q[SLOT_W-1:0];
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
  // Stored list
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_valid) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (take_ram) begin
      read_pointer_q <= read_pointer_q + 1'b1;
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
    end else if (push_valid || take_ram) begin
      stored_count_q <= take_ram ? stored_after_both : stored_after_push;
    end
  end

  nfm_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(CELL_COUNT / BANKS)
  ) u_list_ram (
      .clk          (clk),
      .write_enable (push_valid),
      .write_address(write_pointer_q),
      .write_data   (push_slot),
      .read_enable  (take_ram),
      .read_address (read_pointer_q),
      .read_data    (ram_read_slot)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign head_valid = head_valid_q;
  assign head_slot  = head_from_ram_q ? ram_read_slot : head_fresh_q;

endmodule
