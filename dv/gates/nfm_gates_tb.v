// =============================================================================
// nfm_gates_tb.v : reset of the netlist from unknown state
// =============================================================================

`timescale 1ns / 1ps

module nfm_gates_tb;

  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 600;

  reg        clk = 1'b0;
  reg        rst_n = 1'b0;
  reg        por_n = 1'b0;
  reg [63:0] ptp_time = 64'd0;

  always #1 clk = ~clk;

  // Quiet neighbors
  wire [511:0] zero_data = 512'd0;
  wire [ 63:0] zero_keep = 64'd0;

  wire         rx_mac0_tready;
  wire         rx_mac1_tready;
  wire         s_csr_awready;
  wire         s_csr_wready;
  wire [  1:0] s_csr_bresp;
  wire         s_csr_bvalid;
  wire         s_csr_arready;
  wire [ 31:0] s_csr_rdata;
  wire [  1:0] s_csr_rresp;
  wire         s_csr_rvalid;
  wire [  4:0] m_host_awid;
  wire [ 63:0] m_host_awaddr;
  wire [  7:0] m_host_awlen;
  wire [  2:0] m_host_awsize;
  wire [  1:0] m_host_awburst;
  wire         m_host_awlock;
  wire [  3:0] m_host_awcache;
  wire [  2:0] m_host_awprot;
  wire         m_host_awvalid;
  wire [511:0] m_host_wdata;
  wire [ 63:0] m_host_wstrb;
  wire         m_host_wlast;
  wire         m_host_wvalid;
  wire         m_host_bready;
  wire [  4:0] m_host_arid;
  wire [ 63:0] m_host_araddr;
  wire [  7:0] m_host_arlen;
  wire [  2:0] m_host_arsize;
  wire [  1:0] m_host_arburst;
  wire         m_host_arlock;
  wire [  3:0] m_host_arcache;
  wire [  2:0] m_host_arprot;
  wire         m_host_arvalid;
  wire         m_host_rready;
  wire [  6:0] m_dram_awid;
  wire [ 63:0] m_dram_awaddr;
  wire [  7:0] m_dram_awlen;
  wire [  2:0] m_dram_awsize;
  wire [  1:0] m_dram_awburst;
  wire         m_dram_awlock;
  wire [  3:0] m_dram_awcache;
  wire [  2:0] m_dram_awprot;
  wire         m_dram_awvalid;
  wire [511:0] m_dram_wdata;
  wire [ 63:0] m_dram_wstrb;
  wire         m_dram_wlast;
  wire         m_dram_wvalid;
  wire         m_dram_bready;
  wire [  6:0] m_dram_arid;
  wire [ 63:0] m_dram_araddr;
  wire [  7:0] m_dram_arlen;
  wire [  2:0] m_dram_arsize;
  wire [  1:0] m_dram_arburst;
  wire         m_dram_arlock;
  wire [  3:0] m_dram_arcache;
  wire [  2:0] m_dram_arprot;
  wire         m_dram_arvalid;
  wire         m_dram_rready;
  wire [ 16:0] irq;

  nfm_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .por_n         (por_n),
      .mac0_rx_tdata (zero_data),
      .mac0_rx_tkeep (zero_keep),
      .mac0_rx_tlast (1'b0),
      .mac0_rx_tuser (1'b0),
      .mac0_rx_tvalid(1'b0),
      .rx_mac0_tready(rx_mac0_tready),
      .mac1_rx_tdata (zero_data),
      .mac1_rx_tkeep (zero_keep),
      .mac1_rx_tlast (1'b0),
      .mac1_rx_tuser (1'b0),
      .mac1_rx_tvalid(1'b0),
      .rx_mac1_tready(rx_mac1_tready),
      .ptp_time      (ptp_time),
      .s_csr_awaddr  (16'd0),
      .s_csr_awprot  (3'd0),
      .s_csr_awvalid (1'b0),
      .s_csr_awready (s_csr_awready),
      .s_csr_wdata   (32'd0),
      .s_csr_wstrb   (4'd0),
      .s_csr_wvalid  (1'b0),
      .s_csr_wready  (s_csr_wready),
      .s_csr_bresp   (s_csr_bresp),
      .s_csr_bvalid  (s_csr_bvalid),
      .s_csr_bready  (1'b1),
      .s_csr_araddr  (16'd0),
      .s_csr_arprot  (3'd0),
      .s_csr_arvalid (1'b0),
      .s_csr_arready (s_csr_arready),
      .s_csr_rdata   (s_csr_rdata),
      .s_csr_rresp   (s_csr_rresp),
      .s_csr_rvalid  (s_csr_rvalid),
      .s_csr_rready  (1'b1),
      .m_host_awid   (m_host_awid),
      .m_host_awaddr (m_host_awaddr),
      .m_host_awlen  (m_host_awlen),
      .m_host_awsize (m_host_awsize),
      .m_host_awburst(m_host_awburst),
      .m_host_awlock (m_host_awlock),
      .m_host_awcache(m_host_awcache),
      .m_host_awprot (m_host_awprot),
      .m_host_awvalid(m_host_awvalid),
      .m_host_awready(1'b1),
      .m_host_wdata  (m_host_wdata),
      .m_host_wstrb  (m_host_wstrb),
      .m_host_wlast  (m_host_wlast),
      .m_host_wvalid (m_host_wvalid),
      .m_host_wready (1'b1),
      .m_host_bid    (5'd0),
      .m_host_bresp  (2'd0),
      .m_host_bvalid (1'b0),
      .m_host_bready (m_host_bready),
      .m_host_arid   (m_host_arid),
      .m_host_araddr (m_host_araddr),
      .m_host_arlen  (m_host_arlen),
      .m_host_arsize (m_host_arsize),
      .m_host_arburst(m_host_arburst),
      .m_host_arlock (m_host_arlock),
      .m_host_arcache(m_host_arcache),
      .m_host_arprot (m_host_arprot),
      .m_host_arvalid(m_host_arvalid),
      .m_host_arready(1'b1),
      .m_host_rid    (5'd0),
      .m_host_rdata  (zero_data),
      .m_host_rresp  (2'd0),
      .m_host_rlast  (1'b0),
      .m_host_rvalid (1'b0),
      .m_host_rready (m_host_rready),
      .m_dram_awid   (m_dram_awid),
      .m_dram_awaddr (m_dram_awaddr),
      .m_dram_awlen  (m_dram_awlen),
      .m_dram_awsize (m_dram_awsize),
      .m_dram_awburst(m_dram_awburst),
      .m_dram_awlock (m_dram_awlock),
      .m_dram_awcache(m_dram_awcache),
      .m_dram_awprot (m_dram_awprot),
      .m_dram_awvalid(m_dram_awvalid),
      .m_dram_awready(1'b1),
      .m_dram_wdata  (m_dram_wdata),
      .m_dram_wstrb  (m_dram_wstrb),
      .m_dram_wlast  (m_dram_wlast),
      .m_dram_wvalid (m_dram_wvalid),
      .m_dram_wready (1'b1),
      .m_dram_bid    (7'd0),
      .m_dram_bresp  (2'd0),
      .m_dram_bvalid (1'b0),
      .m_dram_bready (m_dram_bready),
      .m_dram_arid   (m_dram_arid),
      .m_dram_araddr (m_dram_araddr),
      .m_dram_arlen  (m_dram_arlen),
      .m_dram_arsize (m_dram_arsize),
      .m_dram_arburst(m_dram_arburst),
      .m_dram_arlock (m_dram_arlock),
      .m_dram_arcache(m_dram_arcache),
      .m_dram_arprot (m_dram_arprot),
      .m_dram_arvalid(m_dram_arvalid),
      .m_dram_arready(1'b1),
      .m_dram_rid    (7'd0),
      .m_dram_rdata  (zero_data),
      .m_dram_rresp  (2'd0),
      .m_dram_rlast  (1'b0),
      .m_dram_rvalid (1'b0),
      .m_dram_rready (m_dram_rready),
      .irq           (irq)
  );

  // Control outputs
  wire [33:0] control = {
    rx_mac0_tready,
    rx_mac1_tready,
    s_csr_awready,
    s_csr_wready,
    s_csr_bvalid,
    s_csr_arready,
    s_csr_rvalid,
    m_host_awvalid,
    m_host_wvalid,
    m_host_bready,
    m_host_arvalid,
    m_host_rready,
    m_dram_awvalid,
    m_dram_wvalid,
    m_dram_bready,
    m_dram_arvalid,
    m_dram_rready,
    irq
  };

  integer cycle;
  integer reset_unknown_cycles = 0;
  integer unknown_cycles = 0;
  integer ready_cycle = -1;

  always @(posedge clk) begin
    ptp_time <= ptp_time + 64'd2;
  end

  // Both resets are asserted from the first cycle, with every flop and RAM
  // word unknown. An unknown output after release fails the check. Unknown
  // outputs during reset are counted and printed only.
  initial begin
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) begin
        rst_n = 1'b1;
        por_n = 1'b1;
      end
      if (^control === 1'bx) begin
        if (cycle < RESET_CYCLES) begin
          reset_unknown_cycles = reset_unknown_cycles + 1;
        end else begin
          unknown_cycles = unknown_cycles + 1;
        end
        if (reset_unknown_cycles + unknown_cycles <= 8 || unknown_cycles == 1) begin
          $display("cycle %0d: unknown control output %b", cycle - RESET_CYCLES, control);
        end
      end
      if (ready_cycle < 0 && rx_mac0_tready === 1'b1 && rx_mac1_tready === 1'b1) begin
        ready_cycle = cycle - RESET_CYCLES;
      end
    end
    $display("cycles with an unknown control output in reset: %0d of %0d", reset_unknown_cycles,
             RESET_CYCLES);
    $display("cycles with an unknown control output after release: %0d of %0d", unknown_cycles,
             CHECK_CYCLES);
    $display("receive ports ready %0d cycles after reset release", ready_cycle);
    if (unknown_cycles == 0 && ready_cycle >= 0) begin
      $display("GATES RESET PASS");
    end else begin
      $display("GATES RESET FAIL");
    end
    $finish;
  end

endmodule
