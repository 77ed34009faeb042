// =============================================================================
// nfm_rcache_fifo.sv : flop FIFO for the record path
// =============================================================================

module nfm_rcache_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  WIDTH-1:0] push_data,
    output logic               push_ready,
    output logic               pop_valid,
    output logic [  WIDTH-1:0] pop_data,
    input  logic               pop_ready,
    output logic [COUNT_W-1:0] count
);

  logic [  WIDTH-1:0] entry_q       [DEPTH];
  logic [INDEX_W-1:0] read_index_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [COUNT_W-1:0] count_q;
  logic               open_q;
  logic               push;
  logic               pop;

  // Ready stays low until the first cycle after reset
  assign push_ready = open_q && (count_q != COUNT_W'(DEPTH));
  assign pop_valid  = count_q != '0;
  assign pop_data   = entry_q[read_index_q];
  assign count      = count_q;
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q  <= '0;
      write_index_q <= '0;
      count_q       <= '0;
      open_q        <= 1'b0;
    end else begin
      open_q <= 1'b1;
      if (push) begin
        write_index_q <= (write_index_q == INDEX_W'(DEPTH - 1)) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == INDEX_W'(DEPTH - 1)) ? '0 : read_index_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_index_q] <= push_data;
    end
  end

endmodule
