// =============================================================================
// nfm_out_fifo.sv : RAM FIFO with a two-entry prefetch stage
// =============================================================================

module nfm_out_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 32,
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PREFETCH = 2;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);

  logic [      ADDR_W:0] write_ptr_q;
  logic [      ADDR_W:0] read_ptr_q;
  logic [   COUNT_W-1:0] count_q;
  logic                  read_pending_q;
  logic                  read_issue;
  logic [      ADDR_W:0] stored;
  logic [     WIDTH-1:0] read_data;
  logic [PREFETCH_W-1:0] prefetch_count;
  logic [  PREFETCH_W:0] prefetch_after;

  // Storage
  nfm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (push_valid),
      .write_address(write_ptr_q[ADDR_W-1:0]),
      .write_data   (push_data),
      .read_enable  (read_issue),
      .read_address (read_ptr_q[ADDR_W-1:0]),
      .read_data    (read_data)
  );

  // Prefetch stage
  nfm_out_regfifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pending_q),
      .push_data (read_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .count     (prefetch_count)
  );

  // Read issue, keeping the prefetch stage from overflowing
  assign stored = write_ptr_q - read_ptr_q;
  assign prefetch_after = {1'b0, prefetch_count} + {{PREFETCH_W{1'b0}}, read_pending_q}
                        - {{PREFETCH_W{1'b0}}, pop};
  assign read_issue = (stored != '0) && (prefetch_after < (PREFETCH_W + 1)'(PREFETCH));
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (push_valid) begin
        write_ptr_q <= write_ptr_q + (ADDR_W + 1)'(1);
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + (ADDR_W + 1)'(1);
      end
      if (push_valid != pop) begin
        count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
      end
    end
  end

endmodule
