// =============================================================================
// fakeram_map.v : memory_libmap cells onto ASAP7 RAM macros
// =============================================================================

// -----------------------------------------------------------------------------
// One-port macros
// -----------------------------------------------------------------------------

module \$__NFM_RAM_256X256_ (
    input  wire           PORT_A_CLK,
    input  wire           PORT_A_CLK_EN,
    input  wire           PORT_A_WR_EN,
    input  wire [7:0]     PORT_A_ADDR,
    input  wire [255:0]   PORT_A_WR_DATA,
    output wire [255:0]   PORT_A_RD_DATA
);

  fakeram7_256x256 macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );

endmodule

module \$__NFM_RAM_64X256_ (
    input  wire           PORT_A_CLK,
    input  wire           PORT_A_CLK_EN,
    input  wire           PORT_A_WR_EN,
    input  wire [5:0]     PORT_A_ADDR,
    input  wire [255:0]   PORT_A_WR_DATA,
    output wire [255:0]   PORT_A_RD_DATA
);

  fakeram7_64x256 macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );

endmodule

module \$__NFM_RAM_2048X39_ (
    input  wire           PORT_A_CLK,
    input  wire           PORT_A_CLK_EN,
    input  wire           PORT_A_WR_EN,
    input  wire [10:0]    PORT_A_ADDR,
    input  wire [38:0]    PORT_A_WR_DATA,
    output wire [38:0]    PORT_A_RD_DATA
);

  fakeram7_2048x39 macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );

endmodule

module \$__NFM_RAM_256X32_ (
    input  wire           PORT_A_CLK,
    input  wire           PORT_A_CLK_EN,
    input  wire           PORT_A_WR_EN,
    input  wire [7:0]     PORT_A_ADDR,
    input  wire [31:0]    PORT_A_WR_DATA,
    output wire [31:0]    PORT_A_RD_DATA
);

  fakeram7_256x32 macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );

endmodule

module \$__NFM_RAM_128X64_ (
    input  wire           PORT_A_CLK,
    input  wire           PORT_A_CLK_EN,
    input  wire           PORT_A_WR_EN,
    input  wire [6:0]     PORT_A_ADDR,
    input  wire [63:0]    PORT_A_WR_DATA,
    output wire [63:0]    PORT_A_RD_DATA
);

  fakeram7_128x64 macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );

endmodule

// -----------------------------------------------------------------------------
// One-read one-write register files
// -----------------------------------------------------------------------------

module \$__NFM_RF_128X64_ (
    input  wire           PORT_W_CLK,
    input  wire           PORT_W_CLK_EN,
    input  wire           PORT_W_WR_EN,
    input  wire [6:0]     PORT_W_ADDR,
    input  wire [63:0]    PORT_W_WR_DATA,
    input  wire           PORT_R_CLK,
    input  wire           PORT_R_CLK_EN,
    input  wire [6:0]     PORT_R_ADDR,
    output wire [63:0]    PORT_R_RD_DATA
);

  fakeregfile_128x64 macro (
      .wclk     (PORT_W_CLK),
      .wen_in   (PORT_W_CLK_EN & PORT_W_WR_EN),
      .waddr_in (PORT_W_ADDR),
      .wdata_in (PORT_W_WR_DATA),
      .wmask_in ({64{1'b1}}),
      .rclk     (PORT_R_CLK),
      .ren_in   (PORT_R_CLK_EN),
      .raddr_in (PORT_R_ADDR),
      .rdata_out(PORT_R_RD_DATA)
  );

endmodule

module \$__NFM_RF_64X64_ (
    input  wire           PORT_W_CLK,
    input  wire           PORT_W_CLK_EN,
    input  wire           PORT_W_WR_EN,
    input  wire [5:0]     PORT_W_ADDR,
    input  wire [63:0]    PORT_W_WR_DATA,
    input  wire           PORT_R_CLK,
    input  wire           PORT_R_CLK_EN,
    input  wire [5:0]     PORT_R_ADDR,
    output wire [63:0]    PORT_R_RD_DATA
);

  fakeregfile_64x64 macro (
      .wclk     (PORT_W_CLK),
      .wen_in   (PORT_W_CLK_EN & PORT_W_WR_EN),
      .waddr_in (PORT_W_ADDR),
      .wdata_in (PORT_W_WR_DATA),
      .wmask_in ({64{1'b1}}),
      .rclk     (PORT_R_CLK),
      .ren_in   (PORT_R_CLK_EN),
      .raddr_in (PORT_R_ADDR),
      .rdata_out(PORT_R_RD_DATA)
  );

endmodule

module \$__NFM_RF_32X46_ (
    input  wire           PORT_W_CLK,
    input  wire           PORT_W_CLK_EN,
    input  wire           PORT_W_WR_EN,
    input  wire [4:0]     PORT_W_ADDR,
    input  wire [45:0]    PORT_W_WR_DATA,
    input  wire           PORT_R_CLK,
    input  wire           PORT_R_CLK_EN,
    input  wire [4:0]     PORT_R_ADDR,
    output wire [45:0]    PORT_R_RD_DATA
);

  fakeregfile_32x46 macro (
      .wclk     (PORT_W_CLK),
      .wen_in   (PORT_W_CLK_EN & PORT_W_WR_EN),
      .waddr_in (PORT_W_ADDR),
      .wdata_in (PORT_W_WR_DATA),
      .wmask_in ({46{1'b1}}),
      .rclk     (PORT_R_CLK),
      .ren_in   (PORT_R_CLK_EN),
      .raddr_in (PORT_R_ADDR),
      .rdata_out(PORT_R_RD_DATA)
  );

endmodule
