// =============================================================================
// nfm_rx_pkg.sv : ingress types
// =============================================================================

package nfm_rx_pkg;

  import nfm_pkg::*;

  // Each build uses only some of these constants.
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned DESC_SLOTS = 32;
  localparam int unsigned DESC_SLOT_W = $clog2(DESC_SLOTS);
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned WINDOW_BEAT_W = $clog2(WINDOW_BEATS);
  localparam int unsigned FRAME_BEAT_W = 8;
  localparam int unsigned LENGTH_W = FRAME_LEN_W + 1;

  // Rule marks. A frame count must tell apart every count within about two
  // FIFO depths of each other, so it is three bits wider than a slot index.
  localparam int unsigned MARK_DELAY = 3;
  localparam int unsigned MARK_PENDING = 2;
  localparam int unsigned MARK_PENDING_W = $clog2(MARK_PENDING + 1);
  localparam int unsigned FRAME_COUNT_W = DESC_SLOT_W + 3;

  // Descriptor fields kept beside the window in the port FIFO
  typedef struct packed {
    logic [TIME_W-1:0]      timestamp;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [CELL_W-1:0]      handle;
  } frame_meta_t;

  // Frame counts of both ports at a rule mark request
  typedef struct packed {
    mark_sequence_t                          mark_sequence;
    logic [NFM_PORTS-1:0][FRAME_COUNT_W-1:0] snapshot;
  } mark_pending_t;

  // Fate of a frame at its last beat, one pulse per counter
  typedef struct packed {
    logic rx_frames;
    logic err_mac;
    logic err_runt;
    logic err_oversize;
    logic err_keep;
    logic err_reset_cut;
    logic overload_no_cell;
    logic overload_fifo;
  } port_counts_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
