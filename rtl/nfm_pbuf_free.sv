// =============================================================================
// nfm_pbuf_free.sv : frame free queues and cell chain walker
// =============================================================================

module nfm_pbuf_free
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
#(
    parameter  int unsigned CELL_COUNT     = CELLS,
    parameter  int unsigned RX_QUEUE_DEPTH = 16,
    localparam int unsigned INDEX_W        = $clog2(CELL_COUNT),
    localparam int unsigned SLOT_W         = INDEX_W - BANK_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic       [ NFM_PORTS-1:0]             rx_pbuf_free_valid,
    input  cell_free_t [ NFM_PORTS-1:0]             rx_pbuf_free,
    input  logic                                    exact_pbuf_free_valid,
    output logic                                    exact_pbuf_free_ready,
    input  logic       [    CELL_W-1:0]             exact_pbuf_free_handle,
    input  logic                                    out_pbuf_free_valid,
    output logic                                    out_pbuf_free_ready,
    input  logic       [    CELL_W-1:0]             out_pbuf_free_handle,
    input  logic                                    read_free_valid,
    output logic                                    read_free_ready,
    input  logic       [    CELL_W-1:0]             read_free_handle,
    input  logic       [CELL_COUNT-1:0]             cell_last,
    input  logic                                    link_read_blocked,
    output logic                                    link_read_enable,
    output logic       [   INDEX_W-1:0]             link_read_cell,
    input  logic       [    CELL_W-1:0]             link_read_data,
    output logic       [     BANKS-1:0]             free_push_valid,
    output logic       [     BANKS-1:0][SLOT_W-1:0] free_push_slot
);

  typedef enum logic [1:0] {
    SOURCE_READ  = 2'd0,
    SOURCE_EXACT = 2'd1,
    SOURCE_OUT   = 2'd2
  } source_e;

  // ===========================================================================
  // Ingress drop queues
  // ===========================================================================

  // nfm_rx cannot wait, so its drops are queued here and served first. A single
  // cell frame goes straight back to its bank list, a longer one to the walker.
  // The two kinds have queues of their own, so a run of short drops never
  // waits behind a frame that waits for the walker.
  logic [NFM_PORTS-1:0]             single_request;
  logic [NFM_PORTS-1:0][CELL_W-1:0] single_handle;
  logic [NFM_PORTS-1:0]             single_grant;
  logic [NFM_PORTS-1:0]             chain_request;
  logic [NFM_PORTS-1:0][CELL_W-1:0] chain_handle;
  logic [NFM_PORTS-1:0]             chain_grant;

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_queue
    nfm_pbuf_queue #(
        .DEPTH(RX_QUEUE_DEPTH)
    ) u_single_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_valid (rx_pbuf_free_valid[port] && rx_pbuf_free[port].single),
        .push_handle(rx_pbuf_free[port].handle),
        .head_pop   (single_grant[port]),
        .head_valid (single_request[port]),
        .head_handle(single_handle[port])
    );

    nfm_pbuf_queue #(
        .DEPTH(RX_QUEUE_DEPTH)
    ) u_chain_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_valid (rx_pbuf_free_valid[port] && !rx_pbuf_free[port].single),
        .push_handle(rx_pbuf_free[port].handle),
        .head_pop   (chain_grant[port]),
        .head_valid (chain_request[port]),
        .head_handle(chain_handle[port])
    );
  end

  // ===========================================================================
  // Walker input stage
  // ===========================================================================

  logic                          walk_valid_q;
  logic [CELL_W-1:0]             walk_handle_q;
  logic                          walk_load;
  logic                          walk_consume;
  logic [       1:0]             round_robin_q;
  logic [       2:0]             other_request;
  logic [       2:0]             other_grant;
  logic                          load_valid;
  logic [CELL_W-1:0]             load_handle;

  logic [       2:0][CELL_W-1:0] source_handle;
  logic [       1:0]             source_first;
  logic [       1:0]             source_second;
  logic [       1:0]             source_third;

  assign walk_load     = !walk_valid_q || walk_consume;
  assign other_request = {out_pbuf_free_valid, exact_pbuf_free_valid, read_free_valid};
  assign source_handle = {out_pbuf_free_handle, exact_pbuf_free_handle, read_free_handle};

  // Round robin order, starting at the source after the last one served
  always_comb begin
    case (round_robin_q)
      2'(SOURCE_EXACT): begin
        source_first  = 2'(SOURCE_EXACT);
        source_second = 2'(SOURCE_OUT);
        source_third  = 2'(SOURCE_READ);
      end
      2'(SOURCE_OUT): begin
        source_first  = 2'(SOURCE_OUT);
        source_second = 2'(SOURCE_READ);
        source_third  = 2'(SOURCE_EXACT);
      end
      default: begin
        source_first  = 2'(SOURCE_READ);
        source_second = 2'(SOURCE_EXACT);
        source_third  = 2'(SOURCE_OUT);
      end
    endcase
  end

  // Drop queues first, then the other sources in turn
  always_comb begin
    chain_grant = '0;
    other_grant = '0;
    load_valid  = 1'b0;
    load_handle = '0;
    if (chain_request[0]) begin
      chain_grant[0] = walk_load;
      load_valid     = 1'b1;
      load_handle    = chain_handle[0];
    end else if (chain_request[1]) begin
      chain_grant[1] = walk_load;
      load_valid     = 1'b1;
      load_handle    = chain_handle[1];
    end else begin
      if (other_request[source_first]) begin
        other_grant[source_first] = walk_load;
        load_valid                = 1'b1;
        load_handle               = source_handle[source_first];
      end else if (other_request[source_second]) begin
        other_grant[source_second] = walk_load;
        load_valid                 = 1'b1;
        load_handle                = source_handle[source_second];
      end else if (other_request[source_third]) begin
        other_grant[source_third] = walk_load;
        load_valid                = 1'b1;
        load_handle               = source_handle[source_third];
      end
    end
  end

  assign read_free_ready       = other_grant[SOURCE_READ];
  assign exact_pbuf_free_ready = other_grant[SOURCE_EXACT];
  assign out_pbuf_free_ready   = other_grant[SOURCE_OUT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_q <= '0;
    end else if (other_grant[SOURCE_READ]) begin
      round_robin_q <= 2'(SOURCE_EXACT);
    end else if (other_grant[SOURCE_EXACT]) begin
      round_robin_q <= 2'(SOURCE_OUT);
    end else if (other_grant[SOURCE_OUT]) begin
      round_robin_q <= 2'(SOURCE_READ);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
    end else if (walk_load) begin
      walk_valid_q <= load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load && load_valid) begin
      walk_handle_q <= load_handle;
    end
  end

  // ===========================================================================
  // Chain walk
  // ===========================================================================

  // The link of the cell being freed is read in the same cycle, and the next
  // cycle frees the cell that the link RAM returns.
  logic              chain_q;
  logic              walk_cell_valid;
  logic [CELL_W-1:0] walk_cell;
  logic              walk_stall_bank;
  logic              handle_stall_bank;
  logic              walk_step;
  logic              walk_more;
  logic              walk_hold_valid_q;
  logic [CELL_W-1:0] walk_hold_q;

  assign walk_cell_valid = chain_q || walk_valid_q;
  assign walk_cell = !chain_q ? walk_handle_q : walk_hold_valid_q ? walk_hold_q : link_read_data;
  assign walk_step = walk_cell_valid && !walk_stall_bank;
  assign walk_more = !cell_last[INDEX_W'(walk_cell)];

  // The input stage is consumed by a rule on its own register, so the ready
  // signals of the sources do not wait for the link RAM.
  assign walk_consume = walk_valid_q && !chain_q && !handle_stall_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= 1'b0;
    end else if (walk_step) begin
      chain_q <= walk_more;
    end
  end

  // The reader shares the link RAM and may read it while a walk is stalled,
  // so a link that waits is held here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_hold_valid_q <= 1'b0;
    end else begin
      walk_hold_valid_q <= chain_q && !walk_step;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_q && !walk_step) begin
      walk_hold_q <= walk_cell;
    end
  end

  assign link_read_enable = walk_step && walk_more;
  assign link_read_cell   = INDEX_W'(walk_cell);

  // ===========================================================================
  // Bank list pushes
  // ===========================================================================

  // At most one push per bank and cycle. The ports go first and take turns
  // when their drops meet on one bank, and the walker gets what is left.
  logic                             single_turn_q;
  logic                             single_clash;

  logic [NFM_PORTS-1:0][BANK_W-1:0] single_bank;

  assign single_bank[0] = cell_bank(single_handle[0]);
  assign single_bank[1] = cell_bank(single_handle[1]);
  assign single_clash   = &single_request && (single_bank[0] == single_bank[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_turn_q <= 1'b0;
    end else if (single_clash) begin
      single_turn_q <= !single_turn_q;
    end
  end

  always_comb begin
    free_push_valid   = '0;
    free_push_slot    = '0;
    single_grant      = '0;
    walk_stall_bank   = 1'b0;
    handle_stall_bank = 1'b0;
    for (int turn = 0; turn < NFM_PORTS; turn++) begin
      automatic int port = turn ^ int'(single_turn_q);
      if (single_request[port] && !free_push_valid[single_bank[port]]) begin
        single_grant[port]                 = 1'b1;
        free_push_valid[single_bank[port]] = 1'b1;
        free_push_slot[single_bank[port]]  = SLOT_W'(cell_slot(single_handle[port]));
      end
    end
    // The reader has the link RAM first
    handle_stall_bank = free_push_valid[cell_bank(walk_handle_q)] || link_read_blocked;
    if (walk_cell_valid) begin
      if (free_push_valid[cell_bank(walk_cell)] || link_read_blocked) begin
        walk_stall_bank = 1'b1;
      end else begin
        free_push_valid[cell_bank(walk_cell)] = 1'b1;
        free_push_slot[cell_bank(walk_cell)]  = SLOT_W'(cell_slot(walk_cell));
      end
    end
  end

endmodule
