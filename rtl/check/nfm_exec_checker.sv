// =============================================================================
// nfm_exec_checker.sv : record execution assertions
// =============================================================================

module nfm_exec_checker
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          track_exec_valid,
    input logic                                          exec_track_ready,
    input exec_op_t                                      track_exec_op,
    input logic                                          data_exec_valid,
    input logic                                          exec_data_ready,
    input logic                                          exec_out_claim_valid,
    input logic                                          out_exec_claim_grant,
    input logic                                          exec_write_valid,
    input record_op_kind_e                               exec_write_kind,
    input logic                                          exec_out_export_valid,
    input logic                                          exec_out_reserve_return,
    input logic                                          exec_cmd_done_valid,
    input logic                                          exec_cmd_done_exported,
    input logic                                          exec_cmd_done_ring_full,
    input logic                                          e0_valid,
    input logic                                          e0_own,
    input logic            [     LINE_W-1:0]             e0_line,
    input logic            [EXEC_STAGES-1:0]             flight_valid,
    input logic            [EXEC_STAGES-1:0][LINE_W-1:0] flight_line
);

  default clocking @(posedge clk);
  endclocking

  // The first evaluation at time zero sees random initial state before any reset
  default disable iff (!rst_n || $time == 0);

  // ===========================================================================
  // Ports
  // ===========================================================================

  assert property (track_exec_valid && !exec_track_ready |=> track_exec_valid && $stable(
      track_exec_op
  ))
  else $error("replay operation withdrawn or changed");

  assert property (exec_track_ready |-> track_exec_valid)
  else $error("replay taken while not offered");

  assert property (exec_data_ready |-> data_exec_valid && !track_exec_valid)
  else $error("held operation passed the replay port");

  assert property (exec_out_export_valid == $past(exec_out_claim_valid && out_exec_claim_grant))
  else $error("export entry without its credit");

  // ===========================================================================
  // Claims and reservations
  // ===========================================================================

  logic write_reserved;

  assign write_reserved = exec_write_valid
      && (exec_write_kind inside {ROP_EXPORT, ROP_EXPORT_RESET, ROP_TIMEOUT});

  // A claim never holds the pipeline, whatever the credit port answers
  assert property (exec_out_claim_valid |=> exec_write_valid)
  else $error("claim held its operation in nfm_exec");

  assert property (flight_valid[EXEC_STAGES-2] |=> exec_write_valid)
  else $error("operation held in the export stage");

  assert property (write_reserved |-> exec_out_export_valid != exec_out_reserve_return)
  else $error("reserved operation without exactly one export or return");

  assert property (!write_reserved |-> !exec_out_export_valid && !exec_out_reserve_return)
  else $error("export or return without a reserved operation");

  assert property (exec_cmd_done_valid |-> !(exec_cmd_done_exported && exec_cmd_done_ring_full))
  else $error("operation both exported and refused");

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // A chained operation after the first carries no line of its own, so an
  // older operation on its line must still be in the pipeline to forward it.
  logic older_on_line;

  always_comb begin
    older_on_line = 1'b0;
    for (int s = 1; s < EXEC_STAGES; s++) begin
      older_on_line |= flight_valid[s] && (flight_line[s] == e0_line);
    end
  end

  assert property (e0_valid && !e0_own |-> older_on_line)
  else $error("chained operation without a line to forward");

endmodule

bind nfm_exec nfm_exec_checker checker_i (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .track_exec_valid       (track_exec_valid),
    .exec_track_ready       (exec_track_ready),
    .track_exec_op          (track_exec_op),
    .data_exec_valid        (data_exec_valid),
    .exec_data_ready        (exec_data_ready),
    .exec_out_claim_valid   (exec_out_claim_valid),
    .out_exec_claim_grant   (out_exec_claim_grant),
    .exec_write_valid       (exec_write_valid),
    .exec_write_kind        (e4_q.op.op.kind),
    .exec_out_export_valid  (exec_out_export_valid),
    .exec_out_reserve_return(exec_out_reserve_return),
    .exec_cmd_done_valid    (exec_cmd_done_valid),
    .exec_cmd_done_exported (exec_cmd_done_exported),
    .exec_cmd_done_ring_full(exec_cmd_done_ring_full),
    .e0_valid               (e0_valid_q),
    .e0_own                 (e0_own_q),
    .e0_line                (e0_q.line),
    .flight_valid           (exec_tag_flight_valid),
    .flight_line            (exec_tag_flight_line)
);
