// =============================================================================
// nfm_reset_sync.sv : reset synchronizer wrapper
// =============================================================================

module nfm_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  // Asserts asynchronously, releases after STAGES clock edges
  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = sync_chain_q[STAGES-1];

endmodule
