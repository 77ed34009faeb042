// =============================================================================
// nfm_wrappers_tb.sv : test harness for the wrapper models
// =============================================================================

module nfm_wrappers_tb (
    input  logic        clk,
    input  logic        async_rst_n,
    output logic        sync_rst_n,
    input  logic        level_in,
    output logic        level_out,
    input  logic        ram_write_enable,
    input  logic [ 5:0] ram_write_address,
    input  logic [39:0] ram_write_data,
    input  logic        ram_read_enable,
    input  logic [ 5:0] ram_read_address,
    output logic [39:0] ram_read_data,
    input  logic        single_enable,
    input  logic        single_write_enable,
    input  logic [ 5:0] single_address,
    input  logic [39:0] single_write_data,
    output logic [39:0] single_read_data
);

  nfm_ram_1r1w #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_ram_1r1w (
      .clk          (clk),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (ram_write_data),
      .read_enable  (ram_read_enable),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  nfm_ram_1rw #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_ram_1rw (
      .clk         (clk),
      .enable      (single_enable),
      .write_enable(single_write_enable),
      .address     (single_address),
      .write_data  (single_write_data),
      .read_data   (single_read_data)
  );

  nfm_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  nfm_sync u_sync (
      .clk     (clk),
      .rst_n   (async_rst_n),
      .async_in(level_in),
      .sync_out(level_out)
  );

endmodule
