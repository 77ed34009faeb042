// =============================================================================
// nfm_out_reserve.sv : entry reservation at a record operation issuer
// =============================================================================

module nfm_out_reserve
  import nfm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operations from the issuer
    input  logic            issue_valid,
    output logic            issue_ready,
    input  record_op_kind_e issue_kind,

    // Operations toward the record arbiter
    output logic pass_valid,
    input  logic pass_ready,

    // Entry reservation in nfm_out
    input  logic reserve_ready,
    output logic reserve_take
);

  logic needs;
  logic held_q;
  logic pass_fire;

  // Only an operation that can export holds an entry
  assign needs = (issue_kind == ROP_EXPORT) || (issue_kind == ROP_EXPORT_RESET)
              || (issue_kind == ROP_TIMEOUT);

  // The reservation is taken when the operation is first offered and kept
  // until it is accepted, so an offer is never withdrawn.
  assign reserve_take = issue_valid && needs && !held_q && reserve_ready;
  assign pass_valid = issue_valid && (!needs || held_q || reserve_ready);
  assign pass_fire = pass_valid && pass_ready;
  assign issue_ready = pass_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= (held_q || reserve_take) && !(pass_fire && needs);
    end
  end

endmodule
