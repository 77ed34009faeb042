// =============================================================================
// nfm_rcache_flush.sv : flush point, drain, set walk and completion
// =============================================================================

module nfm_rcache_flush
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
#(
    parameter  int unsigned CACHE_SET_COUNT = CACHE_SETS,
    localparam int unsigned SET_W           = $clog2(CACHE_SET_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input  logic cmd_rcache_flush_request,
    output logic rcache_cmd_flush_done,
    output logic rcache_csr_flush_busy,

    // Operations that will write a line, at the arbiter and at the write
    input logic arb_flush_counted_valid,
    input logic exec_flush_counted_valid,
    input logic exec_flush_counted_epoch,

    // Set walk through the arbiter
    output logic             flush_arb_valid,
    output logic [SET_W-1:0] flush_arb_set,
    input  logic             arb_flush_ready,
    output logic             flush_arb_epoch,
    input  logic             tag_flush_step_done,

    // Write-back buffer
    output logic flush_wb_note,
    output logic flush_wb_mark,
    input  logic wb_flush_waiting
);

  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_DRAIN = 2'd1,
    FLUSH_WALK  = 2'd2,
    FLUSH_WAIT  = 2'd3
  } flush_state_e;

  localparam int unsigned STEP_COUNT_W = 4;

  // Steps past the arbiter at once, enough for one step per cycle through T0
  // and T1 while keeping the steps that wait in the park few
  localparam int unsigned STEP_LIMIT = 3;

  flush_state_e                    state_q;
  logic                            epoch_q;
  logic                            request_pending_q;
  logic         [    FLIGHT_W-1:0] flight_q          [2];
  logic         [       SET_W-1:0] set_q;
  logic                            walk_issued_q;
  logic         [STEP_COUNT_W-1:0] steps_q;
  logic                            start;
  logic                            step_take;

  // ===========================================================================
  // Operations in flight per epoch
  // ===========================================================================

  // Every operation past the arbiter carries the epoch of its acceptance, and the flush point
  // flips it. The old count at zero means every earlier operation has written its line.
  logic         [             1:0] flight_up;
  logic         [             1:0] flight_down;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      flight_up[e]   = arb_flush_counted_valid && (epoch_q == 1'(e));
      flight_down[e] = exec_flush_counted_valid && (exec_flush_counted_epoch == 1'(e));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '{default: '0};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (flight_up[e] && !flight_down[e]) begin
          flight_q[e] <= flight_q[e] + 1'b1;
        end else if (flight_down[e] && !flight_up[e]) begin
          flight_q[e] <= flight_q[e] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  assign start     = (state_q == FLUSH_IDLE) && (cmd_rcache_flush_request || request_pending_q);
  assign step_take = flush_arb_valid && arb_flush_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= FLUSH_IDLE;
      epoch_q           <= 1'b0;
      request_pending_q <= 1'b0;
      set_q             <= '0;
      walk_issued_q     <= 1'b0;
      steps_q           <= '0;
    end else begin
      if (cmd_rcache_flush_request && (state_q != FLUSH_IDLE)) begin
        request_pending_q <= 1'b1;
      end else if (start) begin
        request_pending_q <= 1'b0;
      end

      if (step_take != tag_flush_step_done) begin
        steps_q <= step_take ? steps_q + 1'b1 : steps_q - 1'b1;
      end

      unique case (state_q)
        FLUSH_IDLE: begin
          if (start) begin
            epoch_q <= !epoch_q;
            state_q <= FLUSH_DRAIN;
          end
        end
        FLUSH_DRAIN: begin
          if (flight_q[!epoch_q] == '0) begin
            state_q       <= FLUSH_WALK;
            set_q         <= '0;
            walk_issued_q <= 1'b0;
          end
        end
        FLUSH_WALK: begin
          if (step_take) begin
            set_q <= set_q + 1'b1;
            if (set_q == SET_W'(CACHE_SET_COUNT - 1)) begin
              walk_issued_q <= 1'b1;
            end
          end
          if (walk_issued_q && (steps_q == '0)) begin
            state_q <= FLUSH_WAIT;
          end
        end
        default: begin
          if (!wb_flush_waiting) begin
            state_q <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  logic step_room;

  assign step_room             = steps_q < STEP_COUNT_W'(STEP_LIMIT);
  assign flush_arb_valid       = (state_q == FLUSH_WALK) && !walk_issued_q && step_room;
  assign flush_arb_set         = set_q;
  assign flush_arb_epoch       = epoch_q;
  assign flush_wb_note         = start;
  assign flush_wb_mark         = (state_q == FLUSH_DRAIN) || (state_q == FLUSH_WALK) || start;
  assign rcache_cmd_flush_done = (state_q == FLUSH_WAIT) && !wb_flush_waiting;
  assign rcache_csr_flush_busy = (state_q != FLUSH_IDLE) || request_pending_q;

endmodule
