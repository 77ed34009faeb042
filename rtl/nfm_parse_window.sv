// =============================================================================
// nfm_parse_window.sv : window words kept by one walk stage
// =============================================================================

module nfm_parse_window
  import nfm_parse_pkg::*;
#(
    parameter int unsigned FIRST_WORD = 0
) (
    input  logic          clk,
    input  logic          enable,
    // Words below FIRST_WORD are behind every header this stage can still reach.
    /* verilator lint_off UNUSEDSIGNAL */
    input  window_words_t window_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output window_words_t window_out
);

  logic [WINDOW_WORDS-1:FIRST_WORD][WORD_W-1:0] kept_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      kept_q <= window_in[WINDOW_WORDS-1:FIRST_WORD];
    end
  end

  always_comb begin
    window_out                            = '0;
    window_out[WINDOW_WORDS-1:FIRST_WORD] = kept_q;
  end

endmodule
