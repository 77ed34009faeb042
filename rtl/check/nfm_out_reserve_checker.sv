// =============================================================================
// nfm_out_reserve_checker.sv : assertions of the command reservation hold
// =============================================================================

module nfm_out_reserve_checker
  import nfm_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            issue_valid,
    input logic            issue_ready,
    input record_op_kind_e issue_kind,
    input logic            pass_valid,
    input logic            pass_ready,
    input logic            reserve_ready,
    input logic            reserve_take,
    input logic            held
);

  default clocking @(posedge clk);
  endclocking

  // The first evaluation at time zero sees random initial state before any reset
  default disable iff (!rst_n || $time == 0);

  logic needs;

  assign needs = issue_kind inside {ROP_EXPORT, ROP_EXPORT_RESET, ROP_TIMEOUT};

  // ===========================================================================
  // Reservation
  // ===========================================================================

  assert property (reserve_take |-> reserve_ready && issue_valid && needs && !held)
  else $error("reservation taken without need or room");

  assert property (pass_valid && needs |-> held || reserve_take)
  else $error("export offered to the record arbiter without a reservation");

  assert property (issue_valid && needs && !held && !reserve_ready |-> !pass_valid)
  else $error("issuer not held while no entry was free");

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assert property (pass_valid && !pass_ready |=> pass_valid)
  else $error("offer toward the record arbiter withdrawn");

  assert property (issue_ready == (pass_valid && pass_ready))
  else $error("issuer and arbiter handshakes differ");

endmodule

bind nfm_out_reserve nfm_out_reserve_checker checker_i (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue_valid),
    .issue_ready  (issue_ready),
    .issue_kind   (issue_kind),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .reserve_ready(reserve_ready),
    .reserve_take (reserve_take),
    .held         (held_q)
);
