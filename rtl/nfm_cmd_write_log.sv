// =============================================================================
// nfm_cmd_write_log.sv : table writes against the sets of every plan
// =============================================================================

module nfm_cmd_write_log
  import nfm_pkg::*;
  import nfm_cmd_pkg::*;
#(
    parameter  int unsigned EXACT_WAY_DEPTH = EXACT_WAY_ENTRIES,
    localparam int unsigned INDEX_W         = $clog2(EXACT_WAY_DEPTH),
    localparam int unsigned SLOTS           = CMD_OVERLAP
) (
    input logic clk,
    input logic rst_n,

    // Table writes as the engine's output register takes them
    input logic                   log_write_valid,
    input logic                   log_write_slot,
    input logic [EXACT_WAY_W-1:0] log_write_way,
    input logic [    INDEX_W-1:0] log_write_index,

    // Read sets of every slot
    input logic [SLOTS-1:0]                                               slot_clear,
    input logic [SLOTS-1:0]                                               slot_held,
    input logic [SLOTS-1:0][SEARCH_SETS-1:0][EXACT_WAYS-1:0][INDEX_W-1:0] slot_sets,
    input logic [SLOTS-1:0][SEARCH_SETS-1:0]                              slot_set_valid,

    // Set read stored in this cycle and the writes made since its read left
    input logic                                  set_store,
    input logic [   CMD_SLOT_W-1:0]              set_store_slot,
    input logic [   EXACT_WAYS-1:0][INDEX_W-1:0] set_store_index,
    input logic [WRITE_COUNT_W-1:0]              set_store_writes,

    output logic [     SLOTS-1:0] slot_touched,
    // Compares still to come, read by the bound checker
    output logic                  newest_pending,
    output logic                  store_pending,
    output logic [CMD_SLOT_W-1:0] store_pending_slot
);

  typedef struct packed {
    logic                   slot_write;
    logic [EXACT_WAY_W-1:0] way;
    logic [INDEX_W-1:0]     index;
  } write_log_t;

  // ===========================================================================
  // Log
  // ===========================================================================

  write_log_t [WRITE_LOG_DEPTH-1:0] log_q;
  logic                             newest_valid_q;

  // Newest write in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q          <= '0;
      newest_valid_q <= 1'b0;
    end else begin
      newest_valid_q <= log_write_valid;
      if (log_write_valid) begin
        log_q <= {log_q[WRITE_LOG_DEPTH-2:0], log_write_slot, log_write_way, log_write_index};
      end
    end
  end

  // ===========================================================================
  // Newest write against every stored set
  // ===========================================================================

  // A slot write is compared in the cycle after it is taken. A set stored in
  // that cycle is already in the sets, so it is compared here as well.
  logic [SLOTS-1:0] newest_hit;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      newest_hit[s] = 1'b0;
      for (int k = 0; k < SEARCH_SETS; k++) begin
        if (slot_set_valid[s][k] && slot_sets[s][k][log_q[0].way] == log_q[0].index) begin
          newest_hit[s] = 1'b1;
        end
      end
      newest_hit[s] = newest_hit[s] && newest_valid_q && log_q[0].slot_write && slot_held[s];
    end
  end

  // ===========================================================================
  // Writes made while a set read was out
  // ===========================================================================

  // The log is searched in the cycle after the set is stored. By then the
  // write taken in the store cycle is in entry 0 and in the count.
  logic                                    store_valid_q;
  logic [     CMD_SLOT_W-1:0]              store_slot_q;
  logic [     EXACT_WAYS-1:0][INDEX_W-1:0] store_index_q;
  logic [  WRITE_COUNT_W-1:0]              store_writes_q;
  logic [WRITE_LOG_DEPTH-1:0]              store_entry_hit;
  logic                                    store_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
    end else begin
      store_valid_q <= set_store;
    end
  end

  always_ff @(posedge clk) begin
    if (set_store) begin
      store_slot_q   <= set_store_slot;
      store_index_q  <= set_store_index;
      store_writes_q <= set_store_writes;
    end
  end

  always_comb begin
    for (int e = 0; e < WRITE_LOG_DEPTH; e++) begin
      store_entry_hit[e] = WRITE_COUNT_W'(e) < store_writes_q && log_q[e].slot_write
          && log_q[e].index == store_index_q[log_q[e].way];
    end
  end

  // Writes that no longer fit in the log could have touched the set
  assign store_hit = store_valid_q
      && (store_entry_hit != '0 || store_writes_q > WRITE_COUNT_W'(WRITE_LOG_DEPTH));

  // ===========================================================================
  // Sticky flags
  // ===========================================================================

  // The flag starts again with each candidate read
  logic [SLOTS-1:0] touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_clear[s]) begin
          touched_q[s] <= 1'b0;
        end else begin
          if (newest_hit[s] || (store_hit && store_slot_q == CMD_SLOT_W'(s))) begin
            touched_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  assign slot_touched       = touched_q;
  assign newest_pending     = newest_valid_q;
  assign store_pending      = store_valid_q;
  assign store_pending_slot = store_slot_q;

endmodule
