// =============================================================================
// nfm_csr_settings.sv : shadow settings and the commit handshake
// =============================================================================

module nfm_csr_settings
  import nfm_pkg::*;
#(
    localparam int unsigned SETTING_WORDS = 16,
    localparam int unsigned WORD_W        = CSR_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic [SETTING_WORDS-1:0] setting_write_hit,
    input logic [       WORD_W-1:0] w_data_q,
    input logic [       WORD_W-1:0] write_bits,
    input logic                     commit_write,

    // Register view
    output logic [SETTING_WORDS-1:0][WORD_W-1:0] shadow_words,
    output logic [SETTING_WORDS-1:0][WORD_W-1:0] active_words,
    output logic                                 commit_pending,

    // Settings and commit
    output settings_t csr_settings_snapshot,
    output settings_t csr_settings_inserted,
    output settings_t csr_settings_active,
    output logic      csr_rx_commit_request,
    input  logic      rx_csr_commit_inserted,
    input  logic      exact_csr_commit_done
);

  // ===========================================================================
  // Register fields
  // ===========================================================================

  localparam int unsigned DRAM_ALIGN_W = 6;

  // Word index inside the settings block
  localparam int unsigned SET_MAX_FRAME = 0;
  localparam int unsigned SET_KEY_CTRL = 1;
  localparam int unsigned SET_DEFAULT_LO = 2;
  localparam int unsigned SET_DEFAULT_HI = 3;
  localparam int unsigned SET_CUCKOO_DEPTH = 4;
  localparam int unsigned SET_DRAM_BASE_LO = 5;
  localparam int unsigned SET_DRAM_BASE_HI = 6;
  localparam int unsigned SET_SCAN_FIRST = 8;
  localparam int unsigned SET_SCAN_COUNT = 9;
  localparam int unsigned SET_SCAN_INTERVAL = 10;
  localparam int unsigned SET_SCAN_CTRL = 11;
  localparam int unsigned SET_INACTIVE_LO = 12;
  localparam int unsigned SET_INACTIVE_HI = 13;
  localparam int unsigned SET_ACTIVE_LO = 14;
  localparam int unsigned SET_ACTIVE_HI = 15;

  typedef logic [SETTING_WORDS-1:0][WORD_W-1:0] setting_words_t;

  typedef enum logic [1:0] {
    COMMIT_IDLE      = 2'd0,
    COMMIT_REQUESTED = 2'd1,
    COMMIT_INSERTED  = 2'd2
  } commit_state_e;

  // ===========================================================================
  // Settings layout
  // ===========================================================================

  function automatic setting_words_t settings_to_words(input settings_t settings);
    setting_words_t words;
    words                    = '0;
    words[SET_MAX_FRAME]     = WORD_W'(settings.max_frame);
    words[SET_KEY_CTRL]      = WORD_W'({settings.key_ignore_vlan, settings.key_ignore_port});
    words[SET_DEFAULT_LO]    = settings.default_action[31:0];
    words[SET_DEFAULT_HI]    = settings.default_action[63:32];
    words[SET_CUCKOO_DEPTH]  = WORD_W'(settings.cuckoo_depth);
    words[SET_DRAM_BASE_LO]  = {settings.dram_base[31:DRAM_ALIGN_W], DRAM_ALIGN_W'(0)};
    words[SET_DRAM_BASE_HI]  = settings.dram_base[63:32];
    words[SET_SCAN_FIRST]    = WORD_W'(settings.scan_first);
    words[SET_SCAN_COUNT]    = WORD_W'(settings.scan_count);
    words[SET_SCAN_INTERVAL] = WORD_W'(settings.scan_interval);
    words[SET_SCAN_CTRL]     = WORD_W'(settings.scan_enable);
    words[SET_INACTIVE_LO]   = settings.inactive_timeout[31:0];
    words[SET_INACTIVE_HI]   = settings.inactive_timeout[63:32];
    words[SET_ACTIVE_LO]     = settings.active_timeout[31:0];
    words[SET_ACTIVE_HI]     = settings.active_timeout[63:32];
    return words;
  endfunction

  function automatic settings_t settings_from_words(input setting_words_t words);
    settings_t settings;
    settings.max_frame = words[SET_MAX_FRAME][FRAME_LEN_W-1:0];
    settings.key_ignore_port = words[SET_KEY_CTRL][0];
    settings.key_ignore_vlan = words[SET_KEY_CTRL][1];
    settings.default_action = {words[SET_DEFAULT_HI], words[SET_DEFAULT_LO]};
    settings.cuckoo_depth = words[SET_CUCKOO_DEPTH][3:0];
    settings.dram_base = {
      words[SET_DRAM_BASE_HI], words[SET_DRAM_BASE_LO][31:DRAM_ALIGN_W], DRAM_ALIGN_W'(0)
    };
    settings.scan_first = words[SET_SCAN_FIRST][RECORD_W-1:0];
    settings.scan_count = words[SET_SCAN_COUNT][RECORD_W:0];
    settings.scan_interval = words[SET_SCAN_INTERVAL][15:0];
    settings.scan_enable = words[SET_SCAN_CTRL][0];
    settings.inactive_timeout = {words[SET_INACTIVE_HI], words[SET_INACTIVE_LO]};
    settings.active_timeout = {words[SET_ACTIVE_HI], words[SET_ACTIVE_LO]};
    return settings;
  endfunction

  // The committed cuckoo depth is held in 1..8, so the active copy shows the depth in use.
  function automatic settings_t settings_clamp(input settings_t settings);
    settings_t clamped;
    clamped = settings;
    if (settings.cuckoo_depth == '0) begin
      clamped.cuckoo_depth = 4'd1;
    end else if (settings.cuckoo_depth > 4'(CUCKOO_DEPTH_MAX)) begin
      clamped.cuckoo_depth = 4'(CUCKOO_DEPTH_MAX);
    end
    return clamped;
  endfunction

  function automatic settings_t settings_reset_value();
    settings_t settings;
    settings                = '0;
    settings.max_frame      = MAX_FRAME_RESET;
    settings.default_action = 64'(ACT_DROP);
    settings.cuckoo_depth   = CUCKOO_DEPTH_RESET;
    settings.scan_interval  = SCAN_INTERVAL_RESET;
    return settings;
  endfunction

  localparam settings_t SETTINGS_RESET = settings_reset_value();
  localparam setting_words_t SETTING_RESET_WORDS = settings_to_words(SETTINGS_RESET);
  localparam setting_words_t SETTING_WRITE_MASK = settings_to_words('1);

  // ===========================================================================
  // Shadow settings
  // ===========================================================================

  setting_words_t shadow_delta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_delta_q <= '0;
    end else begin
      for (int k = 0; k < SETTING_WORDS; k++) begin
        if (setting_write_hit[k]) begin
          shadow_delta_q[k] <=
              (shadow_delta_q[k] & ~(write_bits & SETTING_WRITE_MASK[k]))
              | ((w_data_q ^ SETTING_RESET_WORDS[k]) & write_bits & SETTING_WRITE_MASK[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  commit_state_e commit_state_q;
  logic          commit_held_q;
  logic          commit_issue;
  logic          commit_request_q;
  settings_t     snapshot_delta_q;
  settings_t     inserted_delta_q;
  settings_t     active_delta_q;

  assign commit_issue   = commit_state_q == COMMIT_IDLE && (commit_write || commit_held_q);
  assign commit_pending = commit_state_q != COMMIT_IDLE || commit_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q   <= COMMIT_IDLE;
      commit_held_q    <= 1'b0;
      commit_request_q <= 1'b0;
    end else begin
      commit_request_q <= commit_issue;
      if (commit_issue || commit_write) begin
        commit_held_q <= !commit_issue;
      end
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_issue) begin
            commit_state_q <= COMMIT_REQUESTED;
          end
        end
        COMMIT_REQUESTED: begin
          if (rx_csr_commit_inserted) begin
            commit_state_q <= exact_csr_commit_done ? COMMIT_IDLE : COMMIT_INSERTED;
          end
        end
        COMMIT_INSERTED: begin
          if (exact_csr_commit_done) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: begin
          commit_state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_delta_q <= '0;
      inserted_delta_q <= '0;
      active_delta_q   <= '0;
    end else begin
      if (commit_issue) begin
        snapshot_delta_q <= settings_clamp(settings_from_words(shadow_words)) ^ SETTINGS_RESET;
      end
      if (rx_csr_commit_inserted) begin
        inserted_delta_q <= snapshot_delta_q;
      end
      if (exact_csr_commit_done) begin
        active_delta_q <= snapshot_delta_q;
      end
    end
  end

  assign csr_rx_commit_request = commit_request_q;

  // ===========================================================================
  // Decode
  // ===========================================================================

  // The shadow words and the three copies are held XOR-ed with their reset
  // values, so that every flop resets to 0. A flop set by reset misses removal
  // at WC against the reset port budget.
  assign shadow_words          = shadow_delta_q ^ SETTING_RESET_WORDS;
  assign csr_settings_snapshot = snapshot_delta_q ^ SETTINGS_RESET;
  assign csr_settings_inserted = inserted_delta_q ^ SETTINGS_RESET;
  assign csr_settings_active   = active_delta_q ^ SETTINGS_RESET;
  assign active_words          = settings_to_words(csr_settings_active);

endmodule
