// =============================================================================
// nfm_pbuf_pkg.sv : packet buffer cell types
// =============================================================================

package nfm_pbuf_pkg;

  import nfm_pkg::*;

  // Each build uses only some of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Cell index
  // ===========================================================================

  // A cell index is {slot, bank}, so the bank field does not move with the
  // cell count. A bank word address is {slot, beat}.
  localparam int unsigned BEAT_W = $clog2(CELL_BEATS);
  localparam int unsigned FULL_SLOT_W = CELL_W - BANK_W;

  // Each helper returns one field, so the other bits of its argument are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] cell_bank(input logic [CELL_W-1:0] index);
    return index[BANK_W-1:0];
  endfunction

  function automatic logic [FULL_SLOT_W-1:0] cell_slot(input logic [CELL_W-1:0] index);
    return index[CELL_W-1:BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Ingress side
  // ===========================================================================

  // Link of a full cell to the next cell of its frame
  typedef struct packed {
    logic [CELL_W-1:0] cell_index;
    logic [CELL_W-1:0] next;
  } cell_link_t;

  // Frame dropped by nfm_rx, single marks a frame of exactly one cell
  typedef struct packed {
    logic [CELL_W-1:0] handle;
    logic              single;
  } cell_free_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
