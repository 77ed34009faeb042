// =============================================================================
// nfm_pbuf_checker.sv : packet buffer assertions
// =============================================================================

module nfm_pbuf_checker
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
#(
    parameter  int unsigned CELL_COUNT = CELLS,
    localparam int unsigned INDEX_W    = $clog2(CELL_COUNT),
    localparam int unsigned SLOT_W     = INDEX_W - BANK_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic        [  NFM_PORTS-1:0]             rx_pbuf_cell_request,
    input logic        [  NFM_PORTS-1:0]             pbuf_rx_cell_valid,
    input logic        [  NFM_PORTS-1:0][CELL_W-1:0] pbuf_rx_cell,
    input logic        [  NFM_PORTS-1:0]             rx_pbuf_write_valid,
    input cell_write_t [  NFM_PORTS-1:0]             rx_pbuf_write,
    input logic        [  NFM_PORTS-1:0]             rx_pbuf_link_valid,
    input cell_link_t  [  NFM_PORTS-1:0]             rx_pbuf_link,
    input logic        [  NFM_PORTS-1:0]             rx_pbuf_free_valid,
    input logic                                      exact_pbuf_free_valid,
    input logic                                      exact_pbuf_free_ready,
    input logic        [     CELL_W-1:0]             exact_pbuf_free_handle,
    input logic                                      out_pbuf_free_valid,
    input logic                                      out_pbuf_free_ready,
    input logic        [     CELL_W-1:0]             out_pbuf_free_handle,
    input logic                                      out_pbuf_read_valid,
    input logic                                      out_pbuf_read_ready,
    input logic        [     CELL_W-1:0]             out_pbuf_read_handle,
    input logic        [FRAME_LEN_W-1:0]             out_pbuf_read_byte_count,
    input logic                                      pbuf_out_data_valid,
    input logic                                      pbuf_out_data_ready,
    input logic        [     DATA_W-1:0]             pbuf_out_data_data,
    input logic        [     KEEP_W-1:0]             pbuf_out_data_keep,
    input logic                                      pbuf_out_data_last,
    input logic        [      BANKS-1:0]             free_push_valid,
    input logic        [      BANKS-1:0][SLOT_W-1:0] free_push_slot,
    input logic                                      link_hold_valid,
    input logic                                      link_write_enable,
    input cell_link_t                                link_write,
    input logic        [  NFM_PORTS-1:0]             rx_pbuf_free_single,
    input logic        [  NFM_PORTS-1:0][       4:0] single_count,
    input logic        [  NFM_PORTS-1:0][       4:0] chain_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_read_request_held :
  assert property (out_pbuf_read_valid && !out_pbuf_read_ready |=> out_pbuf_read_valid && $stable(
      out_pbuf_read_handle
  ) && $stable(
      out_pbuf_read_byte_count
  ));

  a_exact_free_held :
  assert property (exact_pbuf_free_valid && !exact_pbuf_free_ready |=> exact_pbuf_free_valid &&
                   $stable(
      exact_pbuf_free_handle
  ));

  a_out_free_held :
  assert property (out_pbuf_free_valid && !out_pbuf_free_ready |=> out_pbuf_free_valid && $stable(
      out_pbuf_free_handle
  ));

  a_data_held :
  assert property (pbuf_out_data_valid && !pbuf_out_data_ready |=> pbuf_out_data_valid && $stable(
      pbuf_out_data_data
  ) && $stable(
      pbuf_out_data_keep
  ) && $stable(
      pbuf_out_data_last
  ));

  a_data_keep_contiguous :
  assert property (pbuf_out_data_valid |-> pbuf_out_data_keep[0] &&
                   ((pbuf_out_data_keep & (pbuf_out_data_keep + 1'b1)) == '0));

  a_data_keep_full_inside :
  assert property (pbuf_out_data_valid && !pbuf_out_data_last |-> &pbuf_out_data_keep);

  // ===========================================================================
  // Ingress side
  // ===========================================================================

  a_offer_requested :
  assert property (pbuf_rx_cell_valid[0] |-> $past(rx_pbuf_cell_request[0]));

  a_offer_requested_1 :
  assert property (pbuf_rx_cell_valid[1] |-> $past(rx_pbuf_cell_request[1]));

  a_writers_apart :
  assert property (rx_pbuf_write_valid[0] && rx_pbuf_write_valid[1] |-> cell_bank(
      rx_pbuf_write[0].cell_index
  ) != cell_bank(
      rx_pbuf_write[1].cell_index
  ));

  a_link_to_offer :
  assert property (rx_pbuf_link_valid[0] |-> pbuf_rx_cell_valid[0] &&
                   rx_pbuf_link[0].next == pbuf_rx_cell[0]);

  a_link_to_offer_1 :
  assert property (rx_pbuf_link_valid[1] |-> pbuf_rx_cell_valid[1] &&
                   rx_pbuf_link[1].next == pbuf_rx_cell[1]);

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_queue
    a_single_queue_room :
    assert property (rx_pbuf_free_valid[port] && rx_pbuf_free_single[port] |->
                     single_count[port] < 5'd16);

    a_chain_queue_room :
    assert property (rx_pbuf_free_valid[port] && !rx_pbuf_free_single[port] |->
                     chain_count[port] < 5'd16);

    a_offer_taken :
    assert property (pbuf_rx_cell_valid[port] |-> rx_pbuf_write_valid[port] &&
                     rx_pbuf_write[port].cell_index == pbuf_rx_cell[port] &&
                     rx_pbuf_write[port].beat == '0);
  end

  // ===========================================================================
  // Link writes
  // ===========================================================================

  // The link RAM has one write port. Port 0 writes at once, and port 1 is
  // held for a cycle when both ports link together, whatever their banks.
  a_link_written :
  assert property (rx_pbuf_link_valid[0] |-> link_write_enable && link_write == rx_pbuf_link[0]);

  a_link_written_1 :
  assert property (rx_pbuf_link_valid[1] && !rx_pbuf_link_valid[0] |-> link_write_enable &&
                   link_write == rx_pbuf_link[1]);

  a_link_held_written :
  assert property (&rx_pbuf_link_valid |=> link_hold_valid && link_write_enable &&
                   link_write == $past(
      rx_pbuf_link[1]
  ));

  a_link_hold_alone :
  assert property (link_hold_valid |-> rx_pbuf_link_valid == '0);

  a_link_write_source :
  assert property (link_write_enable |-> rx_pbuf_link_valid != '0 || link_hold_valid);

  // ===========================================================================
  // Cell ownership
  // ===========================================================================

  // Shadow of the allocated cells: a cell is never handed out twice and never
  // returned to a list while it is free.
  logic [CELL_COUNT-1:0] allocated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      for (int port = 0; port < NFM_PORTS; port++) begin
        if (pbuf_rx_cell_valid[port]) begin
          allocated_q[INDEX_W'(pbuf_rx_cell[port])] <= 1'b1;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (free_push_valid[bank]) begin
          allocated_q[{free_push_slot[bank], BANK_W'(bank)}] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < NFM_PORTS; port++) begin : g_port
    a_offer_free :
    assert property (pbuf_rx_cell_valid[port] |-> !allocated_q[INDEX_W'(pbuf_rx_cell[port])]);

    a_write_owned :
    assert property (rx_pbuf_write_valid[port] |->
                     allocated_q[INDEX_W'(rx_pbuf_write[port].cell_index)] ||
                     (pbuf_rx_cell_valid[port] &&
                      pbuf_rx_cell[port] == rx_pbuf_write[port].cell_index));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_push_allocated :
    assert property (free_push_valid[bank] |-> allocated_q[{free_push_slot[bank], BANK_W'(bank)}]);
  end

endmodule

bind nfm_pbuf nfm_pbuf_checker #(
    .CELL_COUNT(CELL_COUNT)
) u_nfm_pbuf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rx_pbuf_cell_request(rx_pbuf_cell_request),
    .pbuf_rx_cell_valid(pbuf_rx_cell_valid),
    .pbuf_rx_cell(pbuf_rx_cell),
    .rx_pbuf_write_valid(rx_pbuf_write_valid),
    .rx_pbuf_write(rx_pbuf_write),
    .rx_pbuf_link_valid(rx_pbuf_link_valid),
    .rx_pbuf_link(rx_pbuf_link),
    .rx_pbuf_free_valid(rx_pbuf_free_valid),
    .exact_pbuf_free_valid(exact_pbuf_free_valid),
    .exact_pbuf_free_ready(exact_pbuf_free_ready),
    .exact_pbuf_free_handle(exact_pbuf_free_handle),
    .out_pbuf_free_valid(out_pbuf_free_valid),
    .out_pbuf_free_ready(out_pbuf_free_ready),
    .out_pbuf_free_handle(out_pbuf_free_handle),
    .out_pbuf_read_valid(out_pbuf_read_valid),
    .out_pbuf_read_ready(out_pbuf_read_ready),
    .out_pbuf_read_handle(out_pbuf_read_handle),
    .out_pbuf_read_byte_count(out_pbuf_read_byte_count),
    .pbuf_out_data_valid(pbuf_out_data_valid),
    .pbuf_out_data_ready(pbuf_out_data_ready),
    .pbuf_out_data_data(pbuf_out_data_data),
    .pbuf_out_data_keep(pbuf_out_data_keep),
    .pbuf_out_data_last(pbuf_out_data_last),
    .free_push_valid(free_push_valid),
    .free_push_slot(free_push_slot),
    .link_hold_valid(link_hold_valid_q),
    .link_write_enable(link_write_enable),
    .link_write(link_write),
    .rx_pbuf_free_single({rx_pbuf_free[1].single, rx_pbuf_free[0].single}),
    .single_count({
      u_free.g_queue[1].u_single_queue.count_q, u_free.g_queue[0].u_single_queue.count_q
    }),
    .chain_count({u_free.g_queue[1].u_chain_queue.count_q, u_free.g_queue[0].u_chain_queue.count_q})
);
