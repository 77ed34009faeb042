// =============================================================================
// nfm_exact_fifo.sv : small flop FIFO for dispatch streams
// =============================================================================

module nfm_exact_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned POINT_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             fifo_full,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [POINT_W-1:0]            write_pointer_q;
  logic [POINT_W-1:0]            read_pointer_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          pop_s0;

  assign pop_s0    = pop_valid & pop_ready;
  assign pop_valid = count_q != '0;
  assign pop_data  = entry_q[read_pointer_q];
  assign fifo_full = count_q == COUNT_W'(DEPTH);

  // Storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      entry_q[write_pointer_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push_valid) begin
        write_pointer_q <= write_pointer_q + POINT_W'(1);
      end
      if (pop_s0) begin
        read_pointer_q <= read_pointer_q + POINT_W'(1);
      end
      if (push_valid != pop_s0) begin
        count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
      end
    end
  end

endmodule
