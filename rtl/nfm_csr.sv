// =============================================================================
// nfm_csr.sv : AXI4-Lite registers, settings commit and interrupts
// =============================================================================

module nfm_csr
  import nfm_pkg::*;
#(
    parameter int unsigned READY_UNITS = 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic [             2:0] s_csr_awprot,
    input  logic                    s_csr_awvalid,
    output logic                    s_csr_awready,
    input  logic [  CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input  logic                    s_csr_wvalid,
    output logic                    s_csr_wready,
    output logic [             1:0] s_csr_bresp,
    output logic                    s_csr_bvalid,
    input  logic                    s_csr_bready,
    input  logic [  CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic [             2:0] s_csr_arprot,
    input  logic                    s_csr_arvalid,
    output logic                    s_csr_arready,
    output logic [  CSR_DATA_W-1:0] s_csr_rdata,
    output logic [             1:0] s_csr_rresp,
    output logic                    s_csr_rvalid,
    input  logic                    s_csr_rready,

    // Settings and commit
    output settings_t csr_settings_snapshot,
    output settings_t csr_settings_inserted,
    output settings_t csr_settings_active,
    output logic      csr_rx_commit_request,
    input  logic      rx_csr_commit_inserted,
    input  logic      exact_csr_commit_done,

    // Rings
    output ring_config_t     [RINGS-1:0]       csr_ring_config,
    input  logic             [RINGS-1:0][31:0] out_csr_ring_tail,
    input  logic             [RINGS-1:0]       out_csr_ring_irq,
    output cmd_ring_config_t                   csr_cmd_ring,
    input  logic             [     31:0]       cmd_csr_head,

    // Counter increments
    input logic [COUNTERS-1:0] rx_csr_counter_inc,
    input logic [COUNTERS-1:0] exact_csr_counter_inc,
    input logic [COUNTERS-1:0] cmd_csr_counter_inc,
    input logic [COUNTERS-1:0] rcache_csr_counter_inc,
    input logic [COUNTERS-1:0] out_csr_counter_inc,

    // Errors and status
    input logic                   rcache_csr_dram_read_error,
    input logic                   rcache_csr_dram_write_error,
    input logic                   out_csr_host_write_error,
    input logic                   cmd_csr_read_error,
    input logic                   rcache_csr_flush_busy,
    input logic [READY_UNITS-1:0] units_csr_ready,

    // Interrupt requests, one per ring
    output logic [RINGS-1:0] irq
);

  // ===========================================================================
  // Sizes and register fields
  // ===========================================================================

  localparam int unsigned WORD_W = CSR_DATA_W;
  localparam int unsigned STROBE_W = CSR_DATA_W / 8;
  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned ERRORS = 4;
  localparam int unsigned SETTING_WORDS = 16;
  localparam int unsigned BLOCK_WORDS = 6;
  localparam int unsigned BLOCK_WORD_W = $clog2(BLOCK_WORDS);
  localparam int unsigned RING_INDEX_W = 6;
  localparam int unsigned SIZE_LOG2_W = 5;
  localparam int unsigned RING_HEAD_W = 20;
  localparam int unsigned CMD_TAIL_W = 16;
  localparam int unsigned RING_ALIGN_W = 12;
  localparam int unsigned CMD_ALIGN_W = 6;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Status bits
  localparam int unsigned STATUS_READY = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_FLUSH_BUSY = 2;

  // Error bits
  localparam int unsigned ERR_DRAM_READ = 0;
  localparam int unsigned ERR_DRAM_WRITE = 1;
  localparam int unsigned ERR_HOST_WRITE = 2;
  localparam int unsigned ERR_HOST_READ = 3;

  // Word index inside a ring or command-ring block
  localparam int unsigned BLOCK_BASE_LO = 0;
  localparam int unsigned BLOCK_BASE_HI = 1;
  localparam int unsigned BLOCK_SIZE = 2;
  localparam int unsigned BLOCK_HEAD = 3;
  localparam int unsigned BLOCK_TAIL = 4;
  localparam int unsigned BLOCK_CTRL = 5;

  typedef logic [SETTING_WORDS-1:0][WORD_W-1:0] setting_words_t;
  typedef logic [BLOCK_WORDS-1:0][WORD_W-1:0] block_words_t;

  typedef enum logic [2:0] {
    READ_NONE         = 3'd0,
    READ_WORD         = 3'd1,
    READ_COUNTER_LOW  = 3'd2,
    READ_COUNTER_HIGH = 3'd3
  } read_kind_e;

  // ===========================================================================
  // Ring and command-ring layout
  // ===========================================================================

  function automatic block_words_t ring_write_mask();
    block_words_t mask;
    mask                = '0;
    mask[BLOCK_BASE_LO] = {{(WORD_W - RING_ALIGN_W) {1'b1}}, RING_ALIGN_W'(0)};
    mask[BLOCK_BASE_HI] = '1;
    mask[BLOCK_SIZE]    = WORD_W'({SIZE_LOG2_W{1'b1}});
    mask[BLOCK_HEAD]    = WORD_W'({RING_HEAD_W{1'b1}});
    mask[BLOCK_CTRL]    = WORD_W'(1);
    return mask;
  endfunction

  function automatic block_words_t cmd_write_mask();
    block_words_t mask;
    mask                = '0;
    mask[BLOCK_BASE_LO] = {{(WORD_W - CMD_ALIGN_W) {1'b1}}, CMD_ALIGN_W'(0)};
    mask[BLOCK_BASE_HI] = '1;
    mask[BLOCK_SIZE]    = WORD_W'({SIZE_LOG2_W{1'b1}});
    mask[BLOCK_TAIL]    = WORD_W'({CMD_TAIL_W{1'b1}});
    mask[BLOCK_CTRL]    = WORD_W'(1);
    return mask;
  endfunction

  localparam block_words_t RING_WRITE_MASK = ring_write_mask();
  localparam block_words_t CMD_WRITE_MASK = cmd_write_mask();

  function automatic logic [WORD_W-1:0] masked_write(input logic [WORD_W-1:0] old_word,
                                                     input logic [WORD_W-1:0] new_word,
                                                     input logic [WORD_W-1:0] enable);
    return (old_word & ~enable) | (new_word & enable);
  endfunction

  // ===========================================================================
  // Port live after reset
  // ===========================================================================

  logic csr_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_live_q <= 1'b0;
    end else begin
      csr_live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================

  logic                  aw_full_q;
  logic [CSR_ADDR_W-1:2] aw_addr_q;
  logic                  w_full_q;
  logic [    WORD_W-1:0] w_data_q;
  logic [  STROBE_W-1:0] w_strobe_q;
  logic                  b_valid_q;
  logic                  aw_accept;
  logic                  w_accept;
  logic                  write_fire;

  assign s_csr_awready = csr_live_q & ~aw_full_q;
  assign s_csr_wready  = csr_live_q & ~w_full_q;
  assign s_csr_bvalid  = b_valid_q;
  assign s_csr_bresp   = RESP_OKAY;

  assign aw_accept     = s_csr_awvalid & s_csr_awready;
  assign w_accept      = s_csr_wvalid & s_csr_wready;
  // A write waits for the previous response to leave, which keeps bready off the
  // enables of every register.
  assign write_fire    = aw_full_q & w_full_q & ~b_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_accept || write_fire) begin
        aw_full_q <= aw_accept;
      end
      if (w_accept || write_fire) begin
        w_full_q <= w_accept;
      end
      if (write_fire || s_csr_bready) begin
        b_valid_q <= write_fire;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      aw_addr_q <= s_csr_awaddr[CSR_ADDR_W-1:2];
    end
    if (w_accept) begin
      w_data_q   <= s_csr_wdata;
      w_strobe_q <= s_csr_wstrb;
    end
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic                                              write_control;
  logic                                              write_settings;
  logic                                              write_cmd;
  logic                                              write_ring;
  logic [         RING_INDEX_W-1:0]                  write_ring_index;
  logic [                      4:0]                  write_control_offset;
  logic [$clog2(SETTING_WORDS)-1:0]                  write_setting_index;
  logic [         BLOCK_WORD_W-1:0]                  write_block_index;
  logic [        SETTING_WORDS-1:0]                  setting_write_hit;
  logic [          BLOCK_WORDS-1:0]                  cmd_write_hit;
  logic [                RINGS-1:0][BLOCK_WORDS-1:0] ring_write_hit;
  logic                                              commit_write;
  logic                                              irq_enable_write;
  logic                                              err_enable_write;
  logic [                RINGS-1:0]                  clear_bits;
  logic [               WORD_W-1:0]                  write_bits;

  assign write_control        = write_fire && aw_addr_q[15:5] == REG_ID[15:5];
  assign write_settings       = write_fire && aw_addr_q[15:6] == REG_MAX_FRAME[15:6];
  assign write_cmd            = write_fire && aw_addr_q[15:5] == REG_CMD_BASE_LO[15:5];
  assign write_ring           = write_fire && aw_addr_q[15:11] == REG_RING_BASE[15:11];
  assign write_ring_index     = aw_addr_q[10:5];
  assign write_control_offset = {aw_addr_q[4:2], 2'b00};
  assign write_setting_index  = aw_addr_q[5:2];
  assign write_block_index    = aw_addr_q[4:2];

  always_comb begin
    for (int k = 0; k < SETTING_WORDS; k++) begin
      setting_write_hit[k] = write_settings &&
          write_setting_index == $bits(write_setting_index)'(k);
    end
    for (int k = 0; k < BLOCK_WORDS; k++) begin
      cmd_write_hit[k] = write_cmd && write_block_index == BLOCK_WORD_W'(k);
    end
    for (int r = 0; r < RINGS; r++) begin
      for (int k = 0; k < BLOCK_WORDS; k++) begin
        ring_write_hit[r][k] = write_ring && write_ring_index == RING_INDEX_W'(r)
            && write_block_index == BLOCK_WORD_W'(k);
      end
    end
  end

  assign commit_write = write_control && write_control_offset == REG_COMMIT[4:0]
      && w_strobe_q[0] && w_data_q[0];
  assign irq_enable_write = write_control && write_control_offset == REG_IRQ_ENABLE[4:0];
  assign err_enable_write = write_control && write_control_offset == REG_ERR_ENABLE[4:0];

  always_comb begin
    for (int b = 0; b < STROBE_W; b++) begin
      write_bits[8*b+:8] = {8{w_strobe_q[b]}};
    end
  end

  assign clear_bits = w_data_q[RINGS-1:0] & write_bits[RINGS-1:0];

  // ===========================================================================
  // Settings and commit
  // ===========================================================================

  setting_words_t shadow_words;
  setting_words_t active_words;
  logic           commit_pending;

  nfm_csr_settings settings_i (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .setting_write_hit     (setting_write_hit),
      .w_data_q              (w_data_q),
      .write_bits            (write_bits),
      .commit_write          (commit_write),
      .shadow_words          (shadow_words),
      .active_words          (active_words),
      .commit_pending        (commit_pending),
      .csr_settings_snapshot (csr_settings_snapshot),
      .csr_settings_inserted (csr_settings_inserted),
      .csr_settings_active   (csr_settings_active),
      .csr_rx_commit_request (csr_rx_commit_request),
      .rx_csr_commit_inserted(rx_csr_commit_inserted),
      .exact_csr_commit_done (exact_csr_commit_done)
  );

  // ===========================================================================
  // Command ring and host rings
  // ===========================================================================

  block_words_t             cmd_words_q;
  block_words_t [RINGS-1:0] ring_words_q;
  logic         [RINGS-1:0] ring_restart_q;

  // A BASE or SIZE write asks nfm_out to restart the ring at its head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_restart_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        ring_restart_q[r] <= ring_write_hit[r][BLOCK_BASE_LO] || ring_write_hit[r][BLOCK_BASE_HI]
            || ring_write_hit[r][BLOCK_SIZE];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_words_q  <= '0;
      ring_words_q <= '0;
    end else begin
      for (int k = 0; k < BLOCK_WORDS; k++) begin
        if (cmd_write_hit[k]) begin
          cmd_words_q[k] <= masked_write(cmd_words_q[k], w_data_q, write_bits & CMD_WRITE_MASK[k]);
        end
      end
      for (int r = 0; r < RINGS; r++) begin
        for (int k = 0; k < BLOCK_WORDS; k++) begin
          if (ring_write_hit[r][k]) begin
            ring_words_q[r][k] <=
                masked_write(ring_words_q[r][k], w_data_q, write_bits & RING_WRITE_MASK[k]);
          end
        end
      end
    end
  end

  always_comb begin
    csr_cmd_ring.base      = {cmd_words_q[BLOCK_BASE_HI], cmd_words_q[BLOCK_BASE_LO]};
    csr_cmd_ring.size_log2 = cmd_words_q[BLOCK_SIZE][SIZE_LOG2_W-1:0];
    csr_cmd_ring.tail      = 32'(cmd_words_q[BLOCK_TAIL][CMD_TAIL_W-1:0]);
    csr_cmd_ring.enable    = cmd_words_q[BLOCK_CTRL][0];
    for (int r = 0; r < RINGS; r++) begin
      csr_ring_config[r].base = {ring_words_q[r][BLOCK_BASE_HI], ring_words_q[r][BLOCK_BASE_LO]};
      csr_ring_config[r].size_log2 = ring_words_q[r][BLOCK_SIZE][SIZE_LOG2_W-1:0];
      csr_ring_config[r].head = 32'(ring_words_q[r][BLOCK_HEAD][RING_HEAD_W-1:0]);
      csr_ring_config[r].enable = ring_words_q[r][BLOCK_CTRL][0];
      csr_ring_config[r].restart = ring_restart_q[r];
    end
  end

  // ===========================================================================
  // Interrupts, errors and status
  // ===========================================================================

  logic [ RINGS-1:0] irq_status_q;
  logic [ RINGS-1:0] irq_enable_q;
  logic [ERRORS-1:0] err_status_q;
  logic [ERRORS-1:0] err_enable_q;
  logic [ERRORS-1:0] err_pulse;
  logic              err_asserted;
  logic [ RINGS-1:0] irq_status_view;
  logic [ RINGS-1:0] irq_q;
  logic              status_ready_q;
  logic              status_flush_busy_q;
  logic              irq_status_clear;
  logic              err_status_clear;

  assign err_pulse[ERR_DRAM_READ]  = rcache_csr_dram_read_error;
  assign err_pulse[ERR_DRAM_WRITE] = rcache_csr_dram_write_error;
  assign err_pulse[ERR_HOST_WRITE] = out_csr_host_write_error;
  assign err_pulse[ERR_HOST_READ]  = cmd_csr_read_error;

  assign irq_status_clear          = write_control && write_control_offset == REG_IRQ_STATUS[4:0];
  assign err_status_clear          = write_control && write_control_offset == REG_ERR_STATUS[4:0];

  // A status bit set in the cycle of its clear stays set, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      err_status_q <= '0;
    end else begin
      if (irq_status_clear || |out_csr_ring_irq) begin
        irq_status_q <= (irq_status_q & ~(irq_status_clear ? clear_bits : '0)) | out_csr_ring_irq;
      end
      if (err_status_clear || |err_pulse) begin
        err_status_q <= (err_status_q & ~(err_status_clear ? clear_bits[ERRORS-1:0] : '0))
            | err_pulse;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      err_enable_q <= '0;
    end else begin
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~write_bits[RINGS-1:0]) | clear_bits;
      end
      if (err_enable_write) begin
        err_enable_q <= (err_enable_q & ~write_bits[ERRORS-1:0]) | clear_bits[ERRORS-1:0];
      end
    end
  end

  assign err_asserted    = |(err_status_q & err_enable_q);
  assign irq_status_view = irq_status_q | {err_asserted, {(RINGS - 1) {1'b0}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q               <= '0;
      status_ready_q      <= 1'b0;
      status_flush_busy_q <= 1'b0;
    end else begin
      irq_q               <= (irq_status_q & irq_enable_q) | {err_asserted, {(RINGS - 1) {1'b0}}};
      status_ready_q      <= &units_csr_ready;
      status_flush_busy_q <= rcache_csr_flush_busy;
    end
  end

  assign irq = irq_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0][HALF_W-1:0] counters_low_q;
  logic [COUNTERS-1:0][HALF_W-1:0] counters_high_q;
  logic                            host_read_error_q;
  logic [COUNTERS-1:0]             cmd_counter_inc;

  // A fetch error counts as a host error here, unless a host write error of
  // the same cycle already counts in nfm_out, so each cycle counts once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_read_error_q <= 1'b0;
    end else begin
      host_read_error_q <= cmd_csr_read_error && !out_csr_host_write_error;
    end
  end

  always_comb begin
    cmd_counter_inc                 = cmd_csr_counter_inc;
    cmd_counter_inc[CNT_HOST_ERROR] = cmd_csr_counter_inc[CNT_HOST_ERROR] || host_read_error_q;
  end

  nfm_csr_counters counters_i (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rx_csr_counter_inc    (rx_csr_counter_inc),
      .exact_csr_counter_inc (exact_csr_counter_inc),
      .cmd_csr_counter_inc   (cmd_counter_inc),
      .rcache_csr_counter_inc(rcache_csr_counter_inc),
      .out_csr_counter_inc   (out_csr_counter_inc),
      .counters_low_q        (counters_low_q),
      .counters_high_q       (counters_high_q)
  );

  // ===========================================================================
  // Read stage 0: address
  // ===========================================================================

  logic                  ar_accept;
  logic                  read_address_valid_q;
  logic [CSR_ADDR_W-1:2] read_addr_q;
  logic                  read_word_valid_q;
  logic                  r_valid_q;
  logic                  read_busy;

  assign read_busy     = read_address_valid_q | read_word_valid_q | r_valid_q;
  assign s_csr_arready = csr_live_q & ~read_busy;
  assign ar_accept     = s_csr_arvalid & s_csr_arready;

  always_ff @(posedge clk) begin
    if (ar_accept) begin
      read_addr_q <= s_csr_araddr[CSR_ADDR_W-1:2];
    end
  end

  // ===========================================================================
  // Read stage 1: word select per block
  // ===========================================================================

  logic         [                      4:0] read_control_offset;
  logic         [         RING_INDEX_W-1:0] read_ring_index;
  logic         [         BLOCK_WORD_W-1:0] read_block_index;
  logic         [$clog2(SETTING_WORDS)-1:0] read_setting_index;
  logic                                     read_is_control;
  logic                                     read_is_shadow;
  logic                                     read_is_active;
  logic                                     read_is_cmd;
  logic                                     read_is_ring;
  logic                                     read_is_counter;
  block_words_t                             cmd_view;
  block_words_t [                RINGS-1:0] ring_view;
  logic         [               WORD_W-1:0] read_word_s1;
  read_kind_e                               read_kind_s1;
  logic         [               WORD_W-1:0] read_word_q;
  read_kind_e                               read_kind_q;
  logic         [      COUNTER_INDEX_W-1:0] read_counter_index_q;

  assign read_control_offset = {read_addr_q[4:2], 2'b00};
  assign read_ring_index = read_addr_q[10:5];
  assign read_block_index = read_addr_q[4:2];
  assign read_setting_index = read_addr_q[5:2];
  assign read_is_control = read_addr_q[15:5] == REG_ID[15:5];
  assign read_is_shadow = read_addr_q[15:6] == REG_MAX_FRAME[15:6];
  assign read_is_active = read_addr_q[15:6] == 10'((REG_MAX_FRAME + REG_ACTIVE_OFFSET) >> 6);
  assign read_is_cmd = read_addr_q[15:5] == REG_CMD_BASE_LO[15:5] && read_block_index < BLOCK_WORD_W'(BLOCK_WORDS);
  assign read_is_ring        = read_addr_q[15:11] == REG_RING_BASE[15:11]
      && read_ring_index < RING_INDEX_W'(RINGS) && read_block_index < BLOCK_WORD_W'(BLOCK_WORDS);
  assign read_is_counter = read_addr_q[15:9] == REG_COUNTER_BASE[15:9];


  always_comb begin
    cmd_view             = cmd_words_q;
    cmd_view[BLOCK_HEAD] = cmd_csr_head;
    for (int r = 0; r < RINGS; r++) begin
      ring_view[r]             = ring_words_q[r];
      ring_view[r][BLOCK_TAIL] = out_csr_ring_tail[r];
    end
  end

  always_comb begin
    read_word_s1 = '0;
    read_kind_s1 = READ_WORD;
    if (read_is_control) begin
      unique case (read_control_offset)
        REG_ID[4:0]:         read_word_s1 = NFM_ID;
        REG_VERSION[4:0]:    read_word_s1 = NFM_VERSION;
        REG_STATUS[4:0]: begin
          read_word_s1[STATUS_READY]          = status_ready_q;
          read_word_s1[STATUS_COMMIT_PENDING] = commit_pending;
          read_word_s1[STATUS_FLUSH_BUSY]     = status_flush_busy_q;
        end
        REG_IRQ_STATUS[4:0]: read_word_s1 = WORD_W'(irq_status_view);
        REG_IRQ_ENABLE[4:0]: read_word_s1 = WORD_W'(irq_enable_q);
        REG_ERR_STATUS[4:0]: read_word_s1 = WORD_W'(err_status_q);
        REG_ERR_ENABLE[4:0]: read_word_s1 = WORD_W'(err_enable_q);
        default:             read_word_s1 = '0;
      endcase
    end else if (read_is_shadow) begin
      read_word_s1 = shadow_words[read_setting_index];
    end else if (read_is_active) begin
      read_word_s1 = active_words[read_setting_index];
    end else if (read_is_cmd) begin
      read_word_s1 = cmd_view[read_block_index];
    end else if (read_is_ring) begin
      read_word_s1 = ring_view[read_ring_index[RING_W-1:0]][read_block_index];
    end else if (read_is_counter) begin
      read_word_s1 = counters_low_q[read_addr_q[8:3]];
      read_kind_s1 = read_addr_q[2] ? READ_COUNTER_HIGH : READ_COUNTER_LOW;
    end else begin
      read_kind_s1 = READ_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (read_address_valid_q) begin
      read_word_q          <= read_word_s1;
      read_kind_q          <= read_kind_s1;
      read_counter_index_q <= read_addr_q[8:3];
    end
  end

  // ===========================================================================
  // Read stage 2: high word and response
  // ===========================================================================

  // The high half is taken one cycle after the low half, because the carry of
  // the low half reaches the high half one cycle later. The pair then matches.
  logic [         HALF_W-1:0] counter_high_s2;
  logic [         HALF_W-1:0] latch_high_q;
  logic [COUNTER_INDEX_W-1:0] latch_index_q;
  logic                       latch_valid_q;
  logic                       latch_update;
  logic [         WORD_W-1:0] read_data_s2;
  logic [         WORD_W-1:0] r_data_q;

  assign counter_high_s2 = counters_high_q[read_counter_index_q];
  assign latch_update    = read_word_valid_q && read_kind_q == READ_COUNTER_LOW;

  always_comb begin
    unique case (read_kind_q)
      READ_COUNTER_HIGH: begin
        read_data_s2 = (latch_valid_q && latch_index_q == read_counter_index_q) ?
            latch_high_q : counter_high_s2;
      end
      READ_NONE: read_data_s2 = '0;
      default:   read_data_s2 = read_word_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
    end else if (latch_update) begin
      latch_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (latch_update) begin
      latch_high_q  <= counter_high_s2;
      latch_index_q <= read_counter_index_q;
    end
    if (read_word_valid_q) begin
      r_data_q <= read_data_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_valid_q <= 1'b0;
      read_word_valid_q    <= 1'b0;
      r_valid_q            <= 1'b0;
    end else begin
      read_address_valid_q <= ar_accept;
      read_word_valid_q    <= read_address_valid_q;
      if (read_word_valid_q || s_csr_rready) begin
        r_valid_q <= read_word_valid_q;
      end
    end
  end

  assign s_csr_rvalid = r_valid_q;
  assign s_csr_rdata  = r_data_q;
  assign s_csr_rresp  = RESP_OKAY;

  // Protection attributes and byte address bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  assign unused_prot = ^{s_csr_awprot, s_csr_arprot, s_csr_awaddr[1:0], s_csr_araddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
