// =============================================================================
// nfm_rcache_order_checker.sv : per-record order into nfm_exec
// =============================================================================

// Every operation that passes the record arbiter is queued with its cycle.
// An operation that reaches nfm_exec must be the oldest queued one of its
// record, and while DRAM is prompt none may wait past the arrival bound.
/* verilator lint_off SYNCASYNCNET */
module nfm_rcache_order_checker
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrival bound and DRAM state, from the record cache checker
    input logic [31:0] arrival_bound,
    input logic        dram_prompt,

    // Arbiter output
    input logic       arb_tag_valid,
    input logic       tag_arb_ready,
    input rcache_op_t arb_tag_op,

    // nfm_exec inputs
    input logic     track_exec_valid,
    input logic     exec_track_ready,
    input exec_op_t track_exec_op,
    input logic     data_exec_valid,
    input logic     exec_data_ready,
    input exec_op_t data_exec_op
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct {
    record_op_t      op;
    longint unsigned cycle;
  } queued_t;

  // ===========================================================================
  // Accepted operations
  // ===========================================================================

  logic            accept;
  logic            arrive;
  record_op_t      arrive_op;
  longint unsigned cycle_q;
  queued_t         queue_q   [$];

  assign accept = arb_tag_valid && tag_arb_ready && !arb_tag_op.flush_step;

  always_comb begin
    arrive    = 1'b0;
    arrive_op = data_exec_op.op.op;
    if (track_exec_valid && exec_track_ready) begin
      arrive    = 1'b1;
      arrive_op = track_exec_op.op.op;
    end else if (data_exec_valid && exec_data_ready) begin
      arrive = 1'b1;
    end
  end

  // Oldest queued operation of the arriving record
  logic arrive_found;
  logic arrive_in_order;
  int   arrive_position;

  always_comb begin
    arrive_found    = 1'b0;
    arrive_in_order = 1'b0;
    arrive_position = 0;
    for (int k = 0; k < queue_q.size(); k++) begin
      if (!arrive_found && queue_q[k].op.record_index == arrive_op.record_index) begin
        arrive_found    = 1'b1;
        arrive_in_order = queue_q[k].op == arrive_op;
        arrive_position = k;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      queue_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (arrive && arrive_found) begin
        queue_q.delete(arrive_position);
      end
      if (accept) begin
        queue_q.push_back('{op: arb_tag_op.op, cycle: cycle_q});
      end
    end
  end

  // ===========================================================================
  // Waits
  // ===========================================================================

  longint unsigned oldest_wait;

  always_comb begin
    oldest_wait = 0;
    if (queue_q.size() != 0) begin
      oldest_wait = cycle_q - queue_q[0].cycle;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_accepted_before :
  assert property (arrive |-> arrive_found)
  else $error("operation reached nfm_exec without being accepted, or twice");

  a_record_order :
  assert property (arrive |-> arrive_in_order)
  else $error("operation reached nfm_exec ahead of an older one on its record");

  a_no_hang :
  assert property (dram_prompt |-> oldest_wait <= longint'(arrival_bound))
  else $error("operation not at nfm_exec within the arrival bound");

endmodule

// The bound and the DRAM state are taken from the record cache checker, so
// that both checkers switch off together when DRAM answers late.
bind nfm_rcache nfm_rcache_order_checker u_nfm_rcache_order_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .arrival_bound   (32'(checker_i.RESPONSE_BOUND)),
    .dram_prompt     (!checker_i.dram_late_q && !checker_i.dram_late),
    .arb_tag_valid   (arb_tag_valid),
    .tag_arb_ready   (tag_arb_ready),
    .arb_tag_op      (arb_tag_op),
    .track_exec_valid(track_exec_valid),
    .exec_track_ready(exec_track_ready),
    .track_exec_op   (track_exec_op),
    .data_exec_valid (data_exec_valid),
    .exec_data_ready (exec_data_ready),
    .data_exec_op    (data_exec_op)
);
