// =============================================================================
// nfm_pbuf_queue.sv : small flop queue of cell handles
// =============================================================================

module nfm_pbuf_queue
  import nfm_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    input  logic [CELL_W-1:0] push_handle,
    input  logic              head_pop,
    output logic              head_valid,
    output logic [CELL_W-1:0] head_handle
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = INDEX_W + 1;

  logic [  DEPTH-1:0][CELL_W-1:0] entry_q;
  logic [INDEX_W-1:0]             write_q;
  logic [INDEX_W-1:0]             read_q;
  logic [COUNT_W-1:0]             count_q;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_q[write_q] <= push_handle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else if (push_valid) begin
      write_q <= write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (head_pop) begin
      read_q <= read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_valid || head_pop) begin
      count_q <= count_q + COUNT_W'(push_valid) - COUNT_W'(head_pop);
    end
  end

  assign head_valid  = count_q != '0;
  assign head_handle = entry_q[read_q];

endmodule
