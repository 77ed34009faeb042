// =============================================================================
// nfm_out_fifo.sv : RAM FIFO with a two-entry prefetch stage
// =============================================================================

module nfm_out_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned LEAD_W  = 0,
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
  // The lead bits of the prefetch copy are not read when LEAD_W is set
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     WIDTH-1:0] prefetch_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PREFETCH_W-1:0] prefetch_count;
  logic [  PREFETCH_W:0] prefetch_held;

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
      .head_data (prefetch_head),
      .count     (prefetch_count)
  );

  // ===========================================================================
  // Lead fields at a fixed head
  // ===========================================================================

  // The top LEAD_W bits of the head also sit in a head register that the
  // prefetch shifts into, so that the consumer's pop decision starts at a
  // flop instead of behind the wide read pointer select. Their copy in the
  // prefetch stage is then unused and removed by synthesis.
  if (LEAD_W > 0) begin : g_lead
    logic [LEAD_W-1:0] lead_head_q;
    logic [LEAD_W-1:0] lead_next_q;
    logic [LEAD_W-1:0] lead_read;

    assign lead_read = read_data[WIDTH-1-:LEAD_W];

    always_ff @(posedge clk) begin
      if (read_pending_q && (pop ? (prefetch_count == PREFETCH_W'(1))
                                 : (prefetch_count == '0))) begin
        lead_head_q <= lead_read;
      end else if (pop) begin
        lead_head_q <= lead_next_q;
      end
      if (read_pending_q) begin
        lead_next_q <= lead_read;
      end
    end

    assign head_data = {lead_head_q, prefetch_head[WIDTH-1-LEAD_W:0]};
  end else begin : g_no_lead
    assign head_data = prefetch_head;
  end

  // ===========================================================================
  // Read issue
  // ===========================================================================

  // The pop selects between two sums of flops, so that it arrives last
  assign stored = write_ptr_q - read_ptr_q;
  assign prefetch_held = {1'b0, prefetch_count} + {{PREFETCH_W{1'b0}}, read_pending_q};
  assign read_issue = (stored != '0)
                   && (pop ? (prefetch_held <= (PREFETCH_W + 1)'(PREFETCH))
                           : (prefetch_held < (PREFETCH_W + 1)'(PREFETCH)));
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
