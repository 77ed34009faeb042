// =============================================================================
// nfm_pbuf_read.sv : frame read port with trimming
// =============================================================================

module nfm_pbuf_read
  import nfm_pkg::*;
  import nfm_pbuf_pkg::*;
#(
    parameter  int unsigned CELL_COUNT = CELLS,
    parameter  int unsigned OUT_DEPTH  = 4,
    localparam int unsigned INDEX_W    = $clog2(CELL_COUNT),
    localparam int unsigned SLOT_W     = INDEX_W - BANK_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 out_pbuf_read_valid,
    output logic                                 out_pbuf_read_ready,
    input  logic [       CELL_W-1:0]             out_pbuf_read_handle,
    input  logic [  FRAME_LEN_W-1:0]             out_pbuf_read_byte_count,
    output logic                                 pbuf_out_data_valid,
    input  logic                                 pbuf_out_data_ready,
    output logic [       DATA_W-1:0]             pbuf_out_data_data,
    output logic [       KEEP_W-1:0]             pbuf_out_data_keep,
    output logic                                 pbuf_out_data_last,
    output logic [        BANKS-1:0]             data_read_enable,
    output logic [SLOT_W+BEAT_W-1:0]             data_read_address,
    input  logic [        BANKS-1:0][DATA_W-1:0] data_read_data,
    output logic                                 link_read_enable,
    output logic [      INDEX_W-1:0]             link_read_cell,
    input  logic [       CELL_W-1:0]             link_read_data,
    output logic                                 read_free_valid,
    input  logic                                 read_free_ready,
    output logic [       CELL_W-1:0]             read_free_handle
);

  localparam int unsigned BEATS_W = FRAME_LEN_W - $clog2(BEAT_BYTES) + 1;
  localparam int unsigned BYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned FREE_DEPTH = 2;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } out_beat_t;

  // ===========================================================================
  // Request stage
  // ===========================================================================

  logic               request_valid_q;
  logic [ CELL_W-1:0] request_handle_q;
  logic [BEATS_W-1:0] request_beats_q;
  logic [BYTES_W-1:0] request_last_bytes_q;
  logic               request_take;
  logic [BEATS_W-1:0] rounded_beats;

  assign out_pbuf_read_ready = !request_valid_q || request_take;
  assign rounded_beats = BEATS_W'(((FRAME_LEN_W + 1)'(out_pbuf_read_byte_count)
                                   + (FRAME_LEN_W + 1)'(BEAT_BYTES - 1)) >> LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (out_pbuf_read_ready) begin
      request_valid_q <= out_pbuf_read_valid;
    end
  end

  // A byte count of zero frees the frame without returning a beat.
  always_ff @(posedge clk) begin
    if (out_pbuf_read_ready && out_pbuf_read_valid) begin
      request_handle_q <= out_pbuf_read_handle;
      request_beats_q <= rounded_beats;
      request_last_bytes_q <= (out_pbuf_read_byte_count[LANE_W-1:0] == '0) ?
          BYTES_W'(BEAT_BYTES) : BYTES_W'(out_pbuf_read_byte_count[LANE_W-1:0]);
    end
  end

  // ===========================================================================
  // Active frame
  // ===========================================================================

  logic                              active_valid_q;
  logic [    CELL_W-1:0]             active_cell_q;
  logic [    BEAT_W-1:0]             active_beat_q;
  logic [   BEATS_W-1:0]             active_left_q;
  logic [   BYTES_W-1:0]             active_last_bytes_q;
  logic [    CELL_W-1:0]             active_handle_q;
  logic                              free_space;
  logic                              credit_ok;
  logic                              issue;
  logic                              issue_last;
  logic                              active_done;
  logic                              active_load;
  logic                              request_empty;
  logic                              link_pending_q;
  logic [    CELL_W-1:0]             link_next_q;

  logic [       OUT_W:0]             out_count_q;
  logic                              pipe_valid_q;

  logic [FREE_DEPTH-1:0][CELL_W-1:0] free_entry_q;
  logic                              free_write_q;
  logic                              free_read_q;
  logic [           1:0]             free_count_q;
  logic                              free_pop;

  assign free_space = free_count_q != 2'(FREE_DEPTH);
  assign credit_ok = (out_count_q + (OUT_W + 1)'(pipe_valid_q)) < (OUT_W + 1)'(OUT_DEPTH);
  assign issue_last = active_left_q == BEATS_W'(1);
  assign issue = active_valid_q && credit_ok && (!issue_last || free_space);
  assign active_done = issue && issue_last;
  assign active_load = !active_valid_q || active_done;
  assign request_empty = request_valid_q && (request_beats_q == '0);

  // The empty request only needs the free slot, and a finishing frame has it first.
  assign request_take  = request_valid_q && (request_empty ? (free_space && !active_done) :
      active_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
    end else if (active_load) begin
      active_valid_q <= request_valid_q && !request_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (active_load && request_valid_q && !request_empty) begin
      active_cell_q       <= request_handle_q;
      active_beat_q       <= '0;
      active_left_q       <= request_beats_q;
      active_last_bytes_q <= request_last_bytes_q;
      active_handle_q     <= request_handle_q;
    end else if (issue) begin
      active_beat_q <= active_beat_q + 1'b1;
      active_left_q <= active_left_q - 1'b1;
      if (active_beat_q == '1) begin
        active_cell_q <= link_next_q;
      end
    end
  end

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  // The link of a cell is read with its first beat, three cycles before the
  // reader moves on. The free walker shares the link RAM, so the link is
  // captured in the cycle after the read, and it is read only when the frame
  // goes on past this cell.
  always_comb begin
    data_read_enable = '0;
    if (issue) begin
      data_read_enable[cell_bank(active_cell_q)] = 1'b1;
    end
  end

  assign data_read_address = {SLOT_W'(cell_slot(active_cell_q)), active_beat_q};
  assign link_read_enable  = issue && (active_beat_q == '0) &&
      (active_left_q > BEATS_W'(CELL_BEATS));
  assign link_read_cell = INDEX_W'(active_cell_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pending_q <= 1'b0;
    end else begin
      link_pending_q <= link_read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (link_pending_q) begin
      link_next_q <= link_read_data;
    end
  end

  // ===========================================================================
  // Frame free
  // ===========================================================================

  // Two entries, so the space check uses only the stored count and the walker
  // grant stays off the read issue path.
  logic              free_push;
  logic [CELL_W-1:0] free_push_handle;

  assign free_push        = active_done || (request_take && request_empty);
  assign free_push_handle = active_done ? active_handle_q : request_handle_q;
  assign free_pop         = read_free_valid && read_free_ready;

  always_ff @(posedge clk) begin
    if (free_push) begin
      free_entry_q[free_write_q] <= free_push_handle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_write_q <= 1'b0;
      free_read_q  <= 1'b0;
      free_count_q <= '0;
    end else begin
      if (free_push) begin
        free_write_q <= !free_write_q;
      end
      if (free_pop) begin
        free_read_q <= !free_read_q;
      end
      if (free_push || free_pop) begin
        free_count_q <= free_count_q + 2'(free_push) - 2'(free_pop);
      end
    end
  end

  assign read_free_valid  = free_count_q != '0;
  assign read_free_handle = free_entry_q[free_read_q];

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  logic [BANK_W-1:0] pipe_bank_q;
  logic [KEEP_W-1:0] pipe_keep_q;
  logic              pipe_last_q;
  logic [KEEP_W-1:0] issue_keep;
  logic [DATA_W-1:0] pipe_data;

  always_comb begin
    issue_keep = '1;
    if (issue_last) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        issue_keep[lane] = BYTES_W'(lane) < active_last_bytes_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pipe_bank_q <= cell_bank(active_cell_q);
      pipe_keep_q <= issue_keep;
      pipe_last_q <= issue_last;
    end
  end

  // Bytes past the requested count are returned as zero.
  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      pipe_data[8*lane+:8] = pipe_keep_q[lane] ? data_read_data[pipe_bank_q][8*lane+:8] : 8'h00;
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  out_beat_t [OUT_DEPTH-1:0] out_entry_q;
  logic      [    OUT_W-1:0] out_write_q;
  logic      [    OUT_W-1:0] out_read_q;
  logic                      out_pop;

  assign out_pop = pbuf_out_data_valid && pbuf_out_data_ready;

  always_ff @(posedge clk) begin
    if (pipe_valid_q) begin
      out_entry_q[out_write_q] <= '{data: pipe_data, keep: pipe_keep_q, last: pipe_last_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= '0;
    end else if (pipe_valid_q) begin
      out_write_q <= out_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q <= '0;
    end else if (out_pop) begin
      out_read_q <= out_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (pipe_valid_q || out_pop) begin
      out_count_q <= out_count_q + (OUT_W + 1)'(pipe_valid_q) - (OUT_W + 1)'(out_pop);
    end
  end

  assign pbuf_out_data_valid = out_count_q != '0;
  assign pbuf_out_data_data  = out_entry_q[out_read_q].data;
  assign pbuf_out_data_keep  = out_entry_q[out_read_q].keep;
  assign pbuf_out_data_last  = out_entry_q[out_read_q].last;

endmodule
