// =============================================================================
// nfm_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module nfm_ram_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Simulation and synthesis model
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        memory[address] <= write_data;
      end else begin
        read_data <= memory[address];
      end
    end
  end

endmodule
