// =============================================================================
// nfm_csr_counters.sv : 64-bit event counters in two halves
// =============================================================================

module nfm_csr_counters
  import nfm_pkg::*;
#(
    localparam int unsigned HALF_W = COUNTER_W / 2
) (
    input logic clk,
    input logic rst_n,

    // Increments, one bit per counter from each source
    input logic [COUNTERS-1:0] rx_csr_counter_inc,
    input logic [COUNTERS-1:0] exact_csr_counter_inc,
    input logic [COUNTERS-1:0] cmd_csr_counter_inc,
    input logic [COUNTERS-1:0] rcache_csr_counter_inc,
    input logic [COUNTERS-1:0] out_csr_counter_inc,

    // Counter halves
    output logic [COUNTERS-1:0][HALF_W-1:0] counters_low_q,
    output logic [COUNTERS-1:0][HALF_W-1:0] counters_high_q
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SOURCES = 5;
  localparam int unsigned SUM_W = $clog2(SOURCES + 1);

  // ===========================================================================
  // Stage 1: sum of the increments per counter
  // ===========================================================================

  logic [COUNTERS-1:0][SUM_W-1:0] increment_sum_s0;
  logic [COUNTERS-1:0][SUM_W-1:0] increment_sum_q;

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) begin
      increment_sum_s0[i] = SUM_W'(rx_csr_counter_inc[i]) + SUM_W'(exact_csr_counter_inc[i])
          + SUM_W'(cmd_csr_counter_inc[i]) + SUM_W'(rcache_csr_counter_inc[i])
          + SUM_W'(out_csr_counter_inc[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_sum_q <= '0;
    end else begin
      increment_sum_q <= increment_sum_s0;
    end
  end

  // ===========================================================================
  // Stage 2: low half, carry registered
  // ===========================================================================

  logic [COUNTERS-1:0][HALF_W:0] low_sum_s1;
  logic [COUNTERS-1:0]           low_enable_s1;
  logic [COUNTERS-1:0]           counters_carry_q;

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) begin
      low_sum_s1[i]    = {1'b0, counters_low_q[i]} + (HALF_W + 1)'(increment_sum_q[i]);
      low_enable_s1[i] = increment_sum_q[i] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_low_q   <= '0;
      counters_carry_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (low_enable_s1[i]) begin
          counters_low_q[i] <= low_sum_s1[i][HALF_W-1:0];
        end
        counters_carry_q[i] <= low_enable_s1[i] & low_sum_s1[i][HALF_W];
      end
    end
  end

  // ===========================================================================
  // Stage 3: high half
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_high_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (counters_carry_q[i]) begin
          counters_high_q[i] <= counters_high_q[i] + HALF_W'(1);
        end
      end
    end
  end

endmodule
