// =============================================================================
// nfm_fakeram_models.v : simulation models of the ASAP7 RAM macros
// =============================================================================

// Read data holds while the port is idle, and a read of the word written in
// the same cycle returns the old word, as the synthesis mapping assumes. The
// models start with unknown contents.

// -----------------------------------------------------------------------------
// One-port macros
// -----------------------------------------------------------------------------

module nfm_fakeram_one_port #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  nfm_fakeram_one_port #(256, 256, 8) model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  nfm_fakeram_one_port #(256, 64, 6) model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);
  nfm_fakeram_one_port #(39, 2048, 11) model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);
  nfm_fakeram_one_port #(32, 256, 8) model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  nfm_fakeram_one_port #(64, 128, 7) model (clk, ce_in, we_in, addr_in, wd_in, rd_out);
endmodule

// -----------------------------------------------------------------------------
// One-read one-write register files
// -----------------------------------------------------------------------------

module nfm_fakeregfile #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out
);
  nfm_fakeregfile #(64, 128, 7) model (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in,
                                       raddr_in, rdata_out);
endmodule

module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out
);
  nfm_fakeregfile #(64, 64, 6) model (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in,
                                      raddr_in, rdata_out);
endmodule

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out
);
  nfm_fakeregfile #(46, 32, 5) model (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in,
                                      raddr_in, rdata_out);
endmodule
