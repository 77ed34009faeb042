// =============================================================================
// nfm_csr_checker.sv : assertions for the register block
// =============================================================================

module nfm_csr_checker
  import nfm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_csr_awready,
    input logic                       s_csr_wready,
    input logic                       s_csr_bvalid,
    input logic                       s_csr_bready,
    input logic      [           1:0] s_csr_bresp,
    input logic                       s_csr_arready,
    input logic                       s_csr_rvalid,
    input logic                       s_csr_rready,
    input logic      [CSR_DATA_W-1:0] s_csr_rdata,
    input logic      [           1:0] s_csr_rresp,
    input logic                       aw_full_q,
    input logic                       w_full_q,
    input logic                       read_busy,
    input logic      [           1:0] commit_state_q,
    input logic                       commit_held_q,
    input logic                       csr_rx_commit_request,
    input logic                       rx_csr_commit_inserted,
    input logic                       exact_csr_commit_done,
    input settings_t                  csr_settings_snapshot,
    input logic      [     RINGS-1:0] irq,
    input logic      [     RINGS-1:0] irq_enable_q
);

  localparam logic [1:0] COMMIT_IDLE = 2'd0;
  localparam logic [1:0] COMMIT_REQUESTED = 2'd1;
  localparam logic [1:0] COMMIT_INSERTED = 2'd2;

  // ===========================================================================
  // Ports closed in reset
  // ===========================================================================

  // Checked from the edge after reset is sampled, because the state before
  // the first reset edge is random in simulation.
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> !s_csr_awready && !s_csr_wready && !s_csr_arready
      && !s_csr_bvalid && !s_csr_rvalid)
  else $error("csr port open in reset");

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Write response
  // ===========================================================================

  assert property (s_csr_bvalid && !s_csr_bready |=> s_csr_bvalid && $stable(s_csr_bresp))
  else $error("bvalid dropped before bready");

  assert property (s_csr_awready |-> !aw_full_q)
  else $error("awready with an address held");

  assert property (s_csr_wready |-> !w_full_q)
  else $error("wready with data held");

  // ===========================================================================
  // Read response
  // ===========================================================================

  assert property (s_csr_rvalid && !s_csr_rready |=> s_csr_rvalid && $stable(
      s_csr_rdata
  ) && $stable(
      s_csr_rresp
  ))
  else $error("read response changed before rready");

  assert property (s_csr_arready |-> !read_busy)
  else $error("second read accepted while one is in flight");

  // ===========================================================================
  // Commit protocol
  // ===========================================================================

  assert property (csr_rx_commit_request |=> !csr_rx_commit_request)
  else $error("commit request longer than one cycle");

  assert property (rx_csr_commit_inserted |-> commit_state_q == COMMIT_REQUESTED)
  else $error("commit marker inserted with no request");

  assert property (exact_csr_commit_done |-> commit_state_q == COMMIT_INSERTED
      || (commit_state_q == COMMIT_REQUESTED && rx_csr_commit_inserted))
  else $error("commit done with no marker in flight");

  assert property (commit_state_q != COMMIT_IDLE |=> $stable(csr_settings_snapshot))
  else $error("snapshot changed while a commit is in flight");

  assert property (commit_held_q |-> commit_state_q != COMMIT_IDLE || $past(exact_csr_commit_done))
  else $error("held commit not issued");

  assert property (commit_state_q inside {COMMIT_IDLE, COMMIT_REQUESTED, COMMIT_INSERTED})
  else $error("commit state out of range");

  // ===========================================================================
  // Invariants
  // ===========================================================================

  assert property (csr_settings_snapshot.cuckoo_depth inside {[4'd1 : 4'(CUCKOO_DEPTH_MAX)]})
  else $error("committed cuckoo depth outside 1..8");

  // The request is registered, so it follows the enable of the cycle before
  assert property ((irq[RINGS-2:0] & ~$past(irq_enable_q[RINGS-2:0])) == '0)
  else $error("interrupt on a disabled ring");

endmodule

bind nfm_csr nfm_csr_checker checker_i (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_csr_awready         (s_csr_awready),
    .s_csr_wready          (s_csr_wready),
    .s_csr_bvalid          (s_csr_bvalid),
    .s_csr_bready          (s_csr_bready),
    .s_csr_bresp           (s_csr_bresp),
    .s_csr_arready         (s_csr_arready),
    .s_csr_rvalid          (s_csr_rvalid),
    .s_csr_rready          (s_csr_rready),
    .s_csr_rdata           (s_csr_rdata),
    .s_csr_rresp           (s_csr_rresp),
    .aw_full_q             (aw_full_q),
    .w_full_q              (w_full_q),
    .read_busy             (read_busy),
    .commit_state_q        (settings_i.commit_state_q),
    .commit_held_q         (settings_i.commit_held_q),
    .csr_rx_commit_request (csr_rx_commit_request),
    .rx_csr_commit_inserted(rx_csr_commit_inserted),
    .exact_csr_commit_done (exact_csr_commit_done),
    .csr_settings_snapshot (csr_settings_snapshot),
    .irq                   (irq),
    .irq_enable_q          (irq_enable_q)
);
