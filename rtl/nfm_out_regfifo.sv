// =============================================================================
// nfm_out_regfifo.sv : small flop FIFO with registered head
// =============================================================================

module nfm_out_regfifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [COUNT_W-1:0]            count_q;

  assign head_valid = (count_q != '0);
  assign head_data  = slot_q[read_ptr_q];
  assign count      = count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_q[write_ptr_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_valid) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + PTR_W'(1);
      end
      if (push_valid != pop) begin
        count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
      end
    end
  end

endmodule
