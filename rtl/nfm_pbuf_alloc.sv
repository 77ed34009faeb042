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
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current_bank_q[port] <= '0;
      end else if (offer_valid_q[port]) begin
        current_bank_q[port] <= cell_bank(offer_cell_q[port]);
      end
    end
  end

  // A port also holds the bank of its current cell while the cell is open
  logic [NFM_PORTS-1:0][BANKS-1:0] current_banks;

  always_comb begin
    current_banks = '0;
    for (int port = 0; port < NFM_PORTS; port++) begin
      current_banks[port][current_bank_q[port]] = 1'b1;
    end
  end

  // ===========================================================================
  // Bank choice
  // ===========================================================================

  // Each port searches from the bank after its last choice, so cells spread
  // over the banks, and port 1 skips the bank that port 0 takes. The searches
  // run on flops for every value of the open flags and of the port 0 request,
  // and those inputs only pick the result, to keep them off the search path.
  logic [NFM_PORTS-1:0][BANK_W-1:0] search_start_q;
  logic [   BANK_W-1:0]             search_start_1;
  logic                             found_0;
  logic                             found_1;
  logic [   BANK_W-1:0]             choice_0;
  logic [   BANK_W-1:0]             choice_1;

  // Port 1 holds its start with the top bit inverted, so that its flops reset
  // to 0. An asynchronous set misses removal at WC against the reset port
  // budget, where a reset to 0 meets it.
  localparam logic [BANK_W-1:0] PORT1_START_OFFSET = BANK_W'(BANKS / 2);

  assign search_start_1 = search_start_q[1] ^ PORT1_START_OFFSET;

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

  // Port 0, by the open flag of port 1
  logic [1:0][ BANKS-1:0] candidates_0;
  logic [1:0]             found_0_case;
  logic [1:0][BANK_W-1:0] choice_0_case;
  logic [1:0][ BANKS-1:0] taken_0_case;

  for (genvar open = 0; open < 2; open++) begin : g_search_0
    assign candidates_0[open] = head_valid & ~held_banks[1] & ~((open != 0) ? current_banks[1] : '0);
    assign {found_0_case[open], choice_0_case[open]} = first_from(
        candidates_0[open], search_start_q[0]
    );

    always_comb begin
      taken_0_case[open]                      = '0;
      taken_0_case[open][choice_0_case[open]] = found_0_case[open];
    end
  end

  // Port 1, by its own open flag and by what port 0 takes: nothing, or the
  // choice of port 0 with port 1 shut or open
  logic [1:0][2:0][ BANKS-1:0] candidates_1;
  logic [1:0][2:0]             found_1_case;
  logic [1:0][2:0][BANK_W-1:0] choice_1_case;
  logic [1:0]                  taken_case;

  for (genvar open = 0; open < 2; open++) begin : g_search_1
    for (genvar taken = 0; taken < 3; taken++) begin : g_taken
      assign candidates_1[open][taken] = head_valid & ~held_banks[0]
          & ~((open != 0) ? current_banks[0] : '0)
          & ~((taken != 0) ? taken_0_case[taken-1] : '0);
      assign {found_1_case[open][taken], choice_1_case[open][taken]} = first_from(
          candidates_1[open][taken], search_start_1
      );
    end
  end

  assign taken_case = rx_pbuf_cell_request[0] ? 2'd1 + 2'(rx_pbuf_cell_open[1]) : 2'd0;
  assign found_0    = found_0_case[rx_pbuf_cell_open[1]];
  assign choice_0   = choice_0_case[rx_pbuf_cell_open[1]];
  assign found_1    = found_1_case[rx_pbuf_cell_open[0]][taken_case];
  assign choice_1   = choice_1_case[rx_pbuf_cell_open[0]][taken_case];

  always_comb begin
    head_pop = '0;
    if (rx_pbuf_cell_request[0] && found_0) begin
      head_pop[choice_0] = 1'b1;
    end
    if (rx_pbuf_cell_request[1] && found_1) begin
      head_pop[choice_1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_start_q[0] <= '0;
      search_start_q[1] <= '0;
    end else begin
      if (rx_pbuf_cell_request[0] && found_0) begin
        search_start_q[0] <= choice_0 + 1'b1;
      end
      if (rx_pbuf_cell_request[1] && found_1) begin
        search_start_q[1] <= (choice_1 + 1'b1) ^ PORT1_START_OFFSET;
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
