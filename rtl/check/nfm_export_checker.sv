// =============================================================================
// nfm_export_checker.sv : assertions for the timeout scan
// =============================================================================

module nfm_export_checker
  import nfm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic       [15:0] csr_export_scan_interval,
    input logic              out_export_reserve_ready,
    input logic              export_out_reserve,
    input logic              export_rcache_op_valid,
    input logic              export_rcache_op_ready,
    input record_op_t        export_rcache_op
);

  localparam int unsigned GAP_W = 17;

  // ===========================================================================
  // Closed in reset
  // ===========================================================================

  // Checked from the edge after reset is sampled, because the state before
  // the first reset edge is random in simulation.
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !export_rcache_op_valid)
  else $error("timeout check offered in reset");

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshake
  // ===========================================================================

  assert property (export_rcache_op_valid && !export_rcache_op_ready |=>
      export_rcache_op_valid && $stable(
      export_rcache_op
  ))
  else $error("timeout check withdrawn or changed before ready");

  assert property (export_rcache_op_valid |-> export_rcache_op.kind == ROP_TIMEOUT)
  else $error("operation other than a timeout check");

  // ===========================================================================
  // Reservation
  // ===========================================================================

  assert property (export_out_reserve |-> out_export_reserve_ready)
  else $error("reservation taken while none was free");

  // Every new offer took its reservation in the cycle it was loaded
  assert property (export_rcache_op_valid && !$past(
      export_rcache_op_valid && !export_rcache_op_ready
  ) |-> $past(
      export_out_reserve
  ))
  else $error("timeout check offered without a reservation");

  assert property (export_out_reserve |=> export_rcache_op_valid)
  else $error("reservation taken without a check to offer");

  // ===========================================================================
  // Pace
  // ===========================================================================

  // Cycles since the last accepted check, against the interval at that accept
  logic             seen_accept_q;
  logic [GAP_W-1:0] gap_q;
  logic [     15:0] interval_q;
  logic             accept;

  assign accept = export_rcache_op_valid && export_rcache_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_accept_q <= 1'b0;
      gap_q         <= '0;
      interval_q    <= '0;
    end else begin
      if (accept) begin
        seen_accept_q <= 1'b1;
        gap_q         <= GAP_W'(1);
        interval_q    <= csr_export_scan_interval;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + GAP_W'(1);
      end
    end
  end

  assert property (accept && seen_accept_q |-> gap_q >= GAP_W'(interval_q))
  else $error("timeout checks closer than the scan interval");

endmodule

bind nfm_export nfm_export_checker checker_i (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .csr_export_scan_interval(csr_export_scan_interval),
    .out_export_reserve_ready(out_export_reserve_ready),
    .export_out_reserve      (export_out_reserve),
    .export_rcache_op_valid  (export_rcache_op_valid),
    .export_rcache_op_ready  (export_rcache_op_ready),
    .export_rcache_op        (export_rcache_op)
);
