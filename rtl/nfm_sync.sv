// =============================================================================
// nfm_sync.sv : level synchronizer wrapper
// =============================================================================

module nfm_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  // Synchronizer chain, reset low
  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = sync_chain_q[STAGES-1];

endmodule
