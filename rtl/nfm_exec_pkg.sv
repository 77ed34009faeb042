// =============================================================================
// nfm_exec_pkg.sv : record execution local types and layout
// =============================================================================

package nfm_exec_pkg;

  import nfm_pkg::*;

  // ===========================================================================
  // Record byte offsets
  // ===========================================================================

  localparam int unsigned BYTE_CODE = 0;
  localparam int unsigned BYTE_CHANNEL = 1;
  localparam int unsigned BYTE_SAMPLES = 2;
  localparam int unsigned BYTE_FIRST_TIME = 8;
  localparam int unsigned BYTE_LAST_TIME = 16;
  localparam int unsigned BYTE_PACKETS = 24;
  localparam int unsigned BYTE_BYTES = 32;
  localparam int unsigned BYTE_FLAGS = 40;
  localparam int unsigned BYTE_FIRST_FLAGS = 41;
  localparam int unsigned BYTE_COUNTERS = 32;
  localparam int unsigned BYTE_GAPS = 24;
  localparam int unsigned FIRST_FLAG_COUNT = 5;
  localparam int unsigned GAP_COUNT = 10;
  localparam int unsigned FLAG_COUNT = 8;
  localparam int unsigned HALF_W = 32;
  localparam logic [7:0] CODE_LAST = 8'd4;
  localparam logic [15:0] SAMPLES_MAX = 16'hffff;

  // ===========================================================================
  // Stage results
  // ===========================================================================

  // Carries and compares from the low halves, used by the high halves
  typedef struct packed {
    logic              reinit;
    logic              packets_carry;
    logic              bytes_carry;
    logic              count_low_zero;
    logic              count_low_small;
    logic [2:0]        count_low;
    logic              samples_zero;
    logic              gap_valid;
    logic [3:0]        gap_index;
    logic [HALF_W-1:0] gap_low;
    logic              gap_borrow;
    logic [HALF_W:0]   gap_high_same;
    logic [HALF_W:0]   gap_high_less;
  } low_flags_t;

  typedef struct packed {
    logic inactive_enabled;
    logic inactive_less_low;
    logic inactive_less_high;
    logic inactive_equal_high;
    logic active_enabled;
    logic active_less_low;
    logic active_less_high;
    logic active_equal_high;
  } timeout_flags_t;

  // ===========================================================================
  // Layout helpers
  // ===========================================================================

  function automatic logic [DATA_W-1:0] byte_mask(input int unsigned first,
                                                  input int unsigned count);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < RECORD_BYTES; b++) begin
      if ((b >= first) && (b < first + count)) begin
        mask[8*b+:8] = 8'hff;
      end
    end
    return mask;
  endfunction

  // Bytes that the high-half stage writes, by record code
  function automatic logic [DATA_W-1:0] high_mask(input logic [7:0] code);
    logic [DATA_W-1:0] mask;
    mask = byte_mask(BYTE_FIRST_TIME, 8);
    unique case (code)
      8'd1, 8'd2: begin
        mask = mask | byte_mask(BYTE_PACKETS + 4, 4) | byte_mask(BYTE_BYTES + 4, 4) |
            byte_mask(BYTE_FIRST_FLAGS, FIRST_FLAG_COUNT);
      end
      8'd3:    mask = mask | byte_mask(BYTE_PACKETS + 4, 4);
      8'd4:    mask = mask | byte_mask(BYTE_GAPS, 4 * GAP_COUNT);
      default: mask = '0;
    endcase
    return mask;
  endfunction

  function automatic logic record_empty(input logic [7:0] code);
    return (code == RECORD_CODE_EMPTY) || (code > CODE_LAST);
  endfunction

endpackage
