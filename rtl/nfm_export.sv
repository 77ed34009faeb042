// =============================================================================
// nfm_export.sv : paced timeout scan over the record range
// =============================================================================

module nfm_export
  import nfm_pkg::*;
#(
    localparam int unsigned INTERVAL_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] ptp_time,

    // Scan settings
    input logic [  RECORD_W-1:0] csr_export_scan_first,
    input logic [    RECORD_W:0] csr_export_scan_count,
    input logic [INTERVAL_W-1:0] csr_export_scan_interval,
    input logic                  csr_export_scan_enable,

    // Entry reservation for a possible timeout export
    input  logic out_export_reserve_ready,
    output logic export_out_reserve,

    // Timeout checks toward the record cache
    output logic       export_rcache_op_valid,
    input  logic       export_rcache_op_ready,
    output record_op_t export_rcache_op
);

  // ===========================================================================
  // Settings and restart
  // ===========================================================================

  // A change of the range or a rising enable restarts the walk at the first
  // record. No check is loaded in the cycle of the change, and a check already
  // offered is not withdrawn.
  logic [RECORD_W-1:0] scan_first_q;
  logic [  RECORD_W:0] scan_count_q;
  logic                scan_enable_q;
  logic                restart_s0;
  logic                walk_active;

  assign restart_s0 = csr_export_scan_first != scan_first_q
      || csr_export_scan_count != scan_count_q || (csr_export_scan_enable && !scan_enable_q);
  assign walk_active = scan_enable_q && csr_export_scan_enable && scan_count_q != '0 && !restart_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_first_q  <= '0;
      scan_count_q  <= '0;
      scan_enable_q <= 1'b0;
    end else begin
      if (restart_s0 || scan_enable_q != csr_export_scan_enable) begin
        scan_first_q  <= csr_export_scan_first;
        scan_count_q  <= csr_export_scan_count;
        scan_enable_q <= csr_export_scan_enable;
      end
    end
  end

  // ===========================================================================
  // Pace
  // ===========================================================================

  // wait_q counts the cycles still to pass before the next offer. It loads at
  // each accepted operation, so a stalled operation delays the ones behind it.
  // A check is loaded only with a queue entry reserved for its export, and
  // without one it waits here, ahead of the record path.
  logic                  op_valid_q;
  logic                  op_accept;
  logic [INTERVAL_W-1:0] wait_q;
  logic                  pace_elapsed_s0;
  logic                  op_load_s0;

  assign op_accept = op_valid_q && export_rcache_op_ready;
  assign pace_elapsed_s0 = op_accept ? csr_export_scan_interval <= INTERVAL_W'(1)
                                     : wait_q <= INTERVAL_W'(1);
  assign op_load_s0 = (!op_valid_q || op_accept) && pace_elapsed_s0 && walk_active
      && out_export_reserve_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      if (op_accept) begin
        wait_q <= csr_export_scan_interval == '0 ? '0 : csr_export_scan_interval - INTERVAL_W'(1);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - INTERVAL_W'(1);
      end
    end
  end

  // ===========================================================================
  // Walk position
  // ===========================================================================

  logic [RECORD_W-1:0] next_index_q;
  logic [  RECORD_W:0] remaining_q;
  logic                pass_end_s0;

  assign pass_end_s0 = remaining_q <= (RECORD_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= '0;
      remaining_q  <= '0;
    end else begin
      if (restart_s0) begin
        next_index_q <= csr_export_scan_first;
        remaining_q  <= csr_export_scan_count;
      end else if (op_load_s0) begin
        next_index_q <= pass_end_s0 ? scan_first_q : next_index_q + RECORD_W'(1);
        remaining_q  <= pass_end_s0 ? scan_count_q : remaining_q - (RECORD_W + 1)'(1);
      end
    end
  end

  // ===========================================================================
  // Operation register
  // ===========================================================================

  record_op_t op_s0;
  record_op_t op_q;

  always_comb begin
    op_s0              = '0;
    op_s0.kind         = ROP_TIMEOUT;
    op_s0.record_index = next_index_q;
    op_s0.timestamp    = ptp_time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      if (op_load_s0 || op_accept) begin
        op_valid_q <= op_load_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_load_s0) begin
      op_q <= op_s0;
    end
  end

  assign export_rcache_op_valid = op_valid_q;
  assign export_rcache_op       = op_q;
  assign export_out_reserve     = op_load_s0;

endmodule
