// =============================================================================
// nfm_exact_hash.sv : two-stage H3 hash and way index
// =============================================================================

module nfm_exact_hash
  import nfm_pkg::*;
  import nfm_hash_table::*;
#(
    parameter int unsigned EXACT_WAY_DEPTH = EXACT_WAY_ENTRIES
) (
    input logic clk,

    input logic      stage_advance,
    input flow_key_t item_key_s1,

    output logic [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] hash_index_s3
);

  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNKS = (KEY_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK_W;
  localparam int unsigned PRODUCT_W = EXACT_HASH_W + 3;

  typedef logic [EXACT_WAYS-1:0][EXACT_HASH_W-1:0][PADDED_W-1:0] padded_mask_t;

  function automatic padded_mask_t pad_masks();
    padded_mask_t masks;
    for (int way = 0; way < EXACT_WAYS; way++) begin
      for (int bit_index = 0; bit_index < EXACT_HASH_W; bit_index++) begin
        masks[way][bit_index] = PADDED_W'(H3_MASK[way][bit_index]);
      end
    end
    return masks;
  endfunction

  localparam padded_mask_t MASK_PADDED = pad_masks();

  typedef logic [EXACT_WAYS-1:0][EXACT_HASH_W-1:0] way_hash_t;

  logic      [  PADDED_W-1:0]                    key_padded_s1;
  way_hash_t [    CHUNKS-1:0]                    partial_s1;
  way_hash_t [    CHUNKS-1:0]                    partial_s2_q;
  way_hash_t                                     hash_s2;
  logic      [EXACT_WAYS-1:0][EXACT_INDEX_W-1:0] index_s2;

  // Stage 1: XOR over 64-bit key chunks

  assign key_padded_s1 = PADDED_W'(item_key_s1);

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int way = 0; way < EXACT_WAYS; way++) begin
        for (int bit_index = 0; bit_index < EXACT_HASH_W; bit_index++) begin
          partial_s1[chunk][way][bit_index] = ^(key_padded_s1[chunk*CHUNK_W+:CHUNK_W] &
              MASK_PADDED[way][bit_index][chunk*CHUNK_W+:CHUNK_W]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      partial_s2_q <= partial_s1;
    end
  end

  // Stage 2: combine chunks and scale to the way depth

  always_comb begin
    hash_s2 = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      hash_s2 ^= partial_s2_q[chunk];
    end
  end

  // A full-size way takes (5 * h) >> 3. A reduced way of 2^n slots takes the
  // top n bits of h, so the index rule stays a shift that nfm_cmd can share.
  for (genvar way = 0; way < EXACT_WAYS; way++) begin : g_index
    if (EXACT_WAY_DEPTH == EXACT_WAY_ENTRIES) begin : g_full
      // The low three bits fall away in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PRODUCT_W-1:0] product_s2;
      /* verilator lint_on UNUSEDSIGNAL */

      assign product_s2    = {1'b0, hash_s2[way], 2'b00} + PRODUCT_W'(hash_s2[way]);
      assign index_s2[way] = product_s2[PRODUCT_W-1:3];
    end else begin : g_reduced
      localparam int unsigned WAY_ADDR_W = $clog2(EXACT_WAY_DEPTH);

      assign index_s2[way] = EXACT_INDEX_W'(hash_s2[way][EXACT_HASH_W-1-:WAY_ADDR_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      hash_index_s3 <= index_s2;
    end
  end

endmodule
