// =============================================================================
// nfm_pbuf_alloc.sv : bank free lists and cell allocation
// =============================================================================

module nfm_pbuf_alloc
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
#(
    parameter  int unsigned CELL_COUNT = CELLS,
    localparam int unsigned SLOT_W     = $clog2(CELL_COUNT) - BANK_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [NFM_PORTS-1:0]             rx_pbuf_cell_request,
    input  logic [NFM_PORTS-1:0]             rx_pbuf_cell_open,
    output logic [NFM_PORTS-1:0]             pbuf_rx_cell_valid,
    output logic [NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell,
    input  logic [    BANKS-1:0]             free_push_valid,
    input  logic [    BANKS-1:0][SLOT_W-1:0] free_push_slot
);

  // Free lists
  logic [BANKS-1:0]             head_valid;
  logic [BANKS-1:0][SLOT_W-1:0] head_slot;
  logic [BANKS-1:0]             head_pop;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    nfm_pbuf_freelist #(
        .CELL_COUNT(CELL_COUNT)
    ) u_freelist (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(free_push_valid[bank]),
        .push_slot (free_push_slot[bank]),
        .head_pop  (head_pop[bank]),
        .head_valid(head_valid[bank]),
        .head_slot (head_slot[bank])
    );
  end

  // ===========================================================================
  // Banks held by each port
  // ===========================================================================

  // A port holds the banks of its offered and open cells, and the other port avoids them.
  logic [NFM_PORTS-1:0]             offer_valid_q;
  logic [NFM_PORTS-1:0][CELL_W-1:0] offer_cell_q;
  logic [NFM_PORTS-1:0][BANK_W-1:0] current_bank_q;
  logic [NFM_PORTS-1:0][ BANKS-1:0] held_banks;

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_held
    always_comb begin
      held_banks[port] = '0;
      if (offer_valid_q[port]) begin
        held_banks[port][cell_bank(offer_cell_q[port])] = 1'b1;
      end
      if (rx_pbuf_cell_open[port]) begin
        held_banks[port][current_bank_q[port]] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current_bank_q[port] <= '0;
      end else if (offer_valid_q[port]) begin
        current_bank_q[port] <= cell_bank(offer_cell_q[port]);
      end
    end
  end

  // ===========================================================================
  // Bank choice
  // ===========================================================================

  // Each port searches from the bank after its last choice, so cells spread
  // over the banks. Port 1 skips the bank that port 0 takes in the same cycle.
  logic [NFM_PORTS-1:0][BANK_W-1:0] search_start_q;
  logic [    BANKS-1:0]             candidates_0;
  logic [    BANKS-1:0]             candidates_1;
  logic                             found_0;
  logic                             found_1;
  logic [   BANK_W-1:0]             choice_0;
  logic [   BANK_W-1:0]             choice_1;
  logic [    BANKS-1:0]             taken_by_0;

  function automatic logic [BANK_W:0] first_from(input logic [BANKS-1:0] candidates,
                                                 input logic [BANK_W-1:0] start);
    logic [BANKS-1:0] rotated;
    logic [ BANK_W:0] result;
    rotated = BANKS'({candidates, candidates} >> start);
    result  = '0;
    for (int offset = BANKS - 1; offset >= 0; offset--) begin
      if (rotated[offset]) begin
        result = {1'b1, start + BANK_W'(offset)};
      end
    end
    return result;
  endfunction

  assign candidates_0        = head_valid & ~held_banks[1];
  assign {found_0, choice_0} = first_from(candidates_0, search_start_q[0]);

  always_comb begin
    taken_by_0 = '0;
    if (rx_pbuf_cell_request[0] && found_0) begin
      taken_by_0[choice_0] = 1'b1;
    end
  end

  // Port 1 is searched both with and without the bank of port 0, and the
  // request of port 0 only picks the result, to keep it off the search path.
  logic [ BANKS-1:0] candidates_1_apart;
  logic              found_1_apart;
  logic              found_1_alone;
  logic [BANK_W-1:0] choice_1_apart;
  logic [BANK_W-1:0] choice_1_alone;
  logic [ BANKS-1:0] choice_0_onehot;

  always_comb begin
    choice_0_onehot           = '0;
    choice_0_onehot[choice_0] = found_0;
  end

  assign candidates_1 = head_valid & ~held_banks[0];
  assign candidates_1_apart = candidates_1 & ~choice_0_onehot;
  assign {found_1_alone, choice_1_alone} = first_from(candidates_1, search_start_q[1]);
  assign {found_1_apart, choice_1_apart} = first_from(candidates_1_apart, search_start_q[1]);
  assign found_1 = rx_pbuf_cell_request[0] ? found_1_apart : found_1_alone;
  assign choice_1 = rx_pbuf_cell_request[0] ? choice_1_apart : choice_1_alone;

  always_comb begin
    head_pop = taken_by_0;
    if (rx_pbuf_cell_request[1] && found_1) begin
      head_pop[choice_1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_start_q[0] <= '0;
      search_start_q[1] <= BANK_W'(BANKS / 2);
    end else begin
      if (rx_pbuf_cell_request[0] && found_0) begin
        search_start_q[0] <= choice_0 + 1'b1;
      end
      if (rx_pbuf_cell_request[1] && found_1) begin
        search_start_q[1] <= choice_1 + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Offers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
    end else begin
      offer_valid_q[0] <= rx_pbuf_cell_request[0] && found_0;
      offer_valid_q[1] <= rx_pbuf_cell_request[1] && found_1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_pbuf_cell_request[0] && found_0) begin
      offer_cell_q[0] <= CELL_W'({head_slot[choice_0], choice_0});
    end
    if (rx_pbuf_cell_request[1] && found_1) begin
      offer_cell_q[1] <= CELL_W'({head_slot[choice_1], choice_1});
    end
  end

  assign pbuf_rx_cell_valid = offer_valid_q;
  assign pbuf_rx_cell       = offer_cell_q;

endmodule
