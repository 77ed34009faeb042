// =============================================================================
// nfm_exec.sv : record instruction pipeline with forwarding and export
// =============================================================================

module nfm_exec
  import nfm_pkg::*;
  import nfm_rcache_pkg::*;
  import nfm_exec_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] ptp_time,
    input logic [TIME_W-1:0] csr_exec_inactive_timeout,
    input logic [TIME_W-1:0] csr_exec_active_timeout,

    // Replay port (fills and their chains)
    input  logic                  track_exec_valid,
    input  exec_op_t              track_exec_op,
    input  logic                  track_exec_first,
    input  logic     [DATA_W-1:0] track_exec_data,
    output logic                  exec_track_ready,

    // Operations from the data stage
    input  logic                  data_exec_valid,
    input  exec_op_t              data_exec_op,
    input  logic     [DATA_W-1:0] data_exec_data,
    output logic                  exec_data_ready,

    // Line write
    output logic              exec_write_valid,
    output logic [LINE_W-1:0] exec_write_line,
    output logic              exec_write_dirty,
    output logic              exec_write_epoch,
    output logic [DATA_W-1:0] exec_write_data,

    // Lines between selection and write
    output logic [EXEC_STAGES-1:0]             exec_tag_flight_valid,
    output logic [EXEC_STAGES-1:0][LINE_W-1:0] exec_tag_flight_line,

    // Export credit, entry and returned reservation
    output logic                          exec_out_claim_valid,
    output logic          [CHANNEL_W-1:0] exec_out_claim_channel,
    input  logic                          out_exec_claim_grant,
    output logic                          exec_out_export_valid,
    output export_entry_t                 exec_out_export,
    output logic                          exec_out_reserve_return,

    // Command operation done
    output logic                  exec_cmd_done_valid,
    output logic [CMD_SLOT_W-1:0] exec_cmd_done_slot,
    output logic                  exec_cmd_done_exported,
    output logic                  exec_cmd_done_ring_full,

    // Events
    output logic exec_export_sent,
    output logic exec_export_retry
);

  typedef struct packed {
    rcache_op_t        op;
    logic [LINE_W-1:0] line;
    logic [TIME_W-1:0] now;
  } stage_t;

  function automatic logic may_reset(input record_op_kind_e kind);
    return (kind == ROP_EXPORT_RESET) || (kind == ROP_TIMEOUT);
  endfunction

  function automatic logic may_export(input record_op_kind_e kind);
    return (kind == ROP_EXPORT) || may_reset(kind);
  endfunction

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic                        e0_valid_q;
  exec_op_t                    e0_q;
  // Whether the line came with the operation, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        e0_own_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [DATA_W-1:0] e0_data_q;

  logic                        e1_valid_q;
  stage_t                      e1_q;
  logic           [DATA_W-1:0] e1_data_q;
  logic           [       3:0] e1_select_q;

  logic                        e2_valid_q;
  stage_t                      e2_q;
  logic           [DATA_W-1:0] e2_data_q;
  low_flags_t                  e2_flags_q;
  logic                        e2_near_q;

  logic                        e3_valid_q;
  stage_t                      e3_q;
  logic           [DATA_W-1:0] e3_data_q;
  timeout_flags_t              e3_timeout_q;

  logic                        e4_valid_q;
  exec_op_t                    e4_q;
  logic           [DATA_W-1:0] e4_data_q;
  logic                        e4_dirty_q;

  // ===========================================================================
  // Input selection
  // ===========================================================================

  // A reset decided in E3 holds a later operation on its line in E0 while it is
  // in E1 or E2, so the ready comes from flops. E0 takes E4 writes while held.
  logic                        e1_hazard;
  logic                        e2_hazard;
  logic                        e0_hazard;
  logic                        e3_claim_valid;
  logic           [TIME_W-1:0] time_q;
  logic           [TIME_W-1:0] inactive_timeout_q;
  logic           [TIME_W-1:0] active_timeout_q;
  logic                        e0_advance;
  logic                        e0_open;
  logic                        replay_take;
  logic                        held_take;

  function automatic logic hazard(input logic valid, input record_op_kind_e kind,
                                  input logic [LINE_W-1:0] line, input logic [LINE_W-1:0] e0_line);
    return valid && may_reset(kind) && (line == e0_line);
  endfunction

  assign e1_hazard        = hazard(e1_valid_q, e1_q.op.op.kind, e1_q.line, e0_q.line);
  assign e2_hazard        = hazard(e2_valid_q, e2_q.op.op.kind, e2_q.line, e0_q.line);
  assign e0_hazard        = e1_hazard || e2_hazard;

  assign e0_advance       = e0_valid_q && !e0_hazard;
  assign e0_open          = !e0_valid_q || !e0_hazard;

  assign replay_take      = track_exec_valid && e0_open;
  assign held_take        = data_exec_valid && !track_exec_valid && e0_open;
  assign exec_track_ready = replay_take;
  assign exec_data_ready  = held_take;

  // Stage valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid_q <= 1'b0;
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e4_valid_q <= 1'b0;
    end else begin
      e0_valid_q <= replay_take || held_take || (e0_valid_q && !e0_advance);
      e1_valid_q <= e0_advance;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
      e4_valid_q <= e3_valid_q;
    end
  end

  // ===========================================================================
  // E0: forwarding select and write snoop
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (replay_take) begin
      e0_q      <= track_exec_op;
      e0_own_q  <= track_exec_first;
      e0_data_q <= track_exec_data;
    end else if (held_take) begin
      e0_q      <= data_exec_op;
      e0_own_q  <= 1'b1;
      e0_data_q <= data_exec_data;
    end else if (e4_valid_q && (e4_q.line == e0_q.line)) begin
      e0_data_q <= e4_data_q;
    end
  end

  // Older operations on the line, nearest first
  logic [2:0] e0_near;

  assign e0_near = {
    e3_valid_q && (e3_q.line == e0_q.line),
    e2_valid_q && (e2_q.line == e0_q.line),
    e1_valid_q && (e1_q.line == e0_q.line)
  };

  // The E1 source is chosen by a one-hot select formed here, of the E2, E3
  // and E4 results and the own copy, because the select fans out to every
  // bit of the line.
  always_ff @(posedge clk) begin
    if (e0_advance) begin
      e1_q <= '{op: e0_q.op, line: e0_q.line, now: time_q};
      e1_select_q <= {
        e0_near == '0, e0_near[2] && (e0_near[1:0] == '0), e0_near[1] && !e0_near[0], e0_near[0]
      };
      e1_data_q <= (e4_valid_q && (e4_q.line == e0_q.line)) ? e4_data_q : e0_data_q;
    end
  end

  // ===========================================================================
  // E1: low halves
  // ===========================================================================

  // The code byte and the channel byte that follows it
  localparam int unsigned KEY_BYTES = 2;

  function automatic logic other_record(input logic [8*KEY_BYTES-1:0] key, input logic [7:0] code,
                                        input logic [7:0] channel);
    return key != {channel, code};
  endfunction

  logic       [DATA_W-1:0] e1_source;
  logic       [       7:0] e1_code;
  logic       [       7:0] e1_channel;
  logic       [       3:0] e1_other;
  logic                    e1_reinit;
  logic       [DATA_W-1:0] e1_init;
  logic       [DATA_W-1:0] e1_kept_line;
  low_flags_t              e1_kept_flags;
  logic       [DATA_W-1:0] e1_init_line;
  low_flags_t              e1_init_flags;
  logic       [DATA_W-1:0] e1_line;
  low_flags_t              e1_flags;

  // The nearest older operation on the line holds the newest copy
  assign e1_source = ({DATA_W{e1_select_q[0]}} & e2_data_q)
                   | ({DATA_W{e1_select_q[1]}} & e3_data_q)
                   | ({DATA_W{e1_select_q[2]}} & e4_data_q)
                   | ({DATA_W{e1_select_q[3]}} & e1_data_q);

  // An update of a record of another code or channel starts from a record
  // that is zero but for both. Both low stages run, one on the source and
  // one on that record, and the compare picks a result, so that it is made
  // on every candidate beside the select instead of behind it.
  assign e1_code = record_code(e1_q.op.op.instr);
  assign e1_channel = 8'(e1_q.op.op.channel);
  assign e1_other = {
    other_record(e1_data_q[8*BYTE_CODE+:8*KEY_BYTES], e1_code, e1_channel),
    other_record(e4_data_q[8*BYTE_CODE+:8*KEY_BYTES], e1_code, e1_channel),
    other_record(e3_data_q[8*BYTE_CODE+:8*KEY_BYTES], e1_code, e1_channel),
    other_record(e2_data_q[8*BYTE_CODE+:8*KEY_BYTES], e1_code, e1_channel)
  };
  assign e1_reinit = (e1_q.op.op.kind == ROP_UPDATE) && ((e1_other & e1_select_q) != '0);

  always_comb begin
    e1_init                    = '0;
    e1_init[8*BYTE_CODE+:8]    = e1_code;
    e1_init[8*BYTE_CHANNEL+:8] = e1_channel;
  end

  nfm_exec_low u_low (
      .op    (e1_q.op.op),
      .source(e1_source),
      .line  (e1_kept_line),
      .flags (e1_kept_flags)
  );

  nfm_exec_low u_low_init (
      .op    (e1_q.op.op),
      .source(e1_init),
      .line  (e1_init_line),
      .flags (e1_init_flags)
  );

  always_comb begin
    e1_line         = e1_reinit ? e1_init_line : e1_kept_line;
    e1_flags        = e1_reinit ? e1_init_flags : e1_kept_flags;
    e1_flags.reinit = e1_reinit;
  end

  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      e2_q       <= e1_q;
      e2_data_q  <= e1_line;
      e2_flags_q <= e1_flags;
      e2_near_q  <= e1_select_q[0];
    end
  end

  // ===========================================================================
  // E2: high halves and timeout compares
  // ===========================================================================

  // Threshold now - timeout, in two halves, for the op that is in E2 now
  logic [  HALF_W:0] inactive_low_q;
  logic [  HALF_W:0] active_low_q;
  logic [HALF_W-1:0] time_high_q;
  logic [HALF_W-1:0] inactive_high_q;
  logic [HALF_W-1:0] active_high_q;
  logic              inactive_zero_q;
  logic              active_zero_q;
  logic [HALF_W-1:0] inactive_limit_low_q;
  logic [  HALF_W:0] inactive_limit_high_q;
  logic [HALF_W-1:0] active_limit_low_q;
  logic [  HALF_W:0] active_limit_high_q;
  logic              inactive_enabled_q;
  logic              active_enabled_q;

  always_ff @(posedge clk) begin
    inactive_low_q <= {1'b0, time_q[HALF_W-1:0]} - {1'b0, inactive_timeout_q[HALF_W-1:0]};
    active_low_q <= {1'b0, time_q[HALF_W-1:0]} - {1'b0, active_timeout_q[HALF_W-1:0]};
    time_high_q <= time_q[TIME_W-1:HALF_W];
    inactive_high_q <= inactive_timeout_q[TIME_W-1:HALF_W];
    active_high_q <= active_timeout_q[TIME_W-1:HALF_W];
    inactive_zero_q <= inactive_timeout_q == '0;
    active_zero_q <= active_timeout_q == '0;

    inactive_limit_low_q <= inactive_low_q[HALF_W-1:0];
    active_limit_low_q <= active_low_q[HALF_W-1:0];
    inactive_limit_high_q <= {1'b0, time_high_q} - {1'b0, inactive_high_q}
                           - (HALF_W + 1)'(inactive_low_q[HALF_W]);
    active_limit_high_q   <= {1'b0, time_high_q} - {1'b0, active_high_q}
                           - (HALF_W + 1)'(active_low_q[HALF_W]);
    inactive_enabled_q <= !inactive_zero_q;
    active_enabled_q <= !active_zero_q;
  end

  // The time and the timeouts are registered at the port, so that the
  // subtractions above start from flops. *now* is then the time of the cycle
  // before the operation leaves E0, for the export and the compares alike.
  always_ff @(posedge clk) begin
    time_q             <= ptp_time;
    inactive_timeout_q <= csr_exec_inactive_timeout;
    active_timeout_q   <= csr_exec_active_timeout;
  end

  logic           [DATA_W-1:0] e2_source;
  logic           [DATA_W-1:0] e2_line;
  timeout_flags_t              e2_timeout;
  logic           [TIME_W-1:0] e2_last;
  logic           [TIME_W-1:0] e2_first;

  assign e2_source = e2_near_q ? e3_data_q : e2_data_q;

  nfm_exec_high u_high (
      .op    (e2_q.op.op),
      .flags (e2_flags_q),
      .own   (e2_data_q),
      .source(e2_source),
      .line  (e2_line)
  );

  // now - time > timeout is time < now - timeout, with no underflow of now - timeout
  assign e2_last  = e2_data_q[8*BYTE_LAST_TIME+:TIME_W];
  assign e2_first = e2_source[8*BYTE_FIRST_TIME+:TIME_W];

  always_comb begin
    e2_timeout.inactive_enabled    = inactive_enabled_q && !inactive_limit_high_q[HALF_W];
    e2_timeout.inactive_less_low   = e2_last[HALF_W-1:0] < inactive_limit_low_q;
    e2_timeout.inactive_less_high  = e2_last[TIME_W-1:HALF_W] < inactive_limit_high_q[HALF_W-1:0];
    e2_timeout.inactive_equal_high = e2_last[TIME_W-1:HALF_W] == inactive_limit_high_q[HALF_W-1:0];
    e2_timeout.active_enabled      = active_enabled_q && !active_limit_high_q[HALF_W];
    e2_timeout.active_less_low     = e2_first[HALF_W-1:0] < active_limit_low_q;
    e2_timeout.active_less_high    = e2_first[TIME_W-1:HALF_W] < active_limit_high_q[HALF_W-1:0];
    e2_timeout.active_equal_high   = e2_first[TIME_W-1:HALF_W] == active_limit_high_q[HALF_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      e3_q         <= e2_q;
      e3_data_q    <= e2_line;
      e3_timeout_q <= e2_timeout;
    end
  end

  // ===========================================================================
  // E3: timeout decision, export credit and result
  // ===========================================================================

  record_op_kind_e              e3_kind;
  logic                         e3_empty;
  logic                         e3_counted;
  logic                         e3_expired;
  logic                         e3_inactive;
  logic                         e3_active;
  logic                         e3_need_export;
  logic                         e3_exported;
  logic            [DATA_W-1:0] e3_reset_line;
  logic            [DATA_W-1:0] e3_result;
  export_reason_e               e3_reason;
  logic                         e3_dirty;

  assign e3_kind = e3_q.op.op.kind;
  assign e3_empty = record_empty(e3_data_q[8*BYTE_CODE+:8]);

  // A record reset by a timeout or a command keeps its code, so a timeout
  // check skips it until a packet is counted again.
  assign e3_counted = (e3_data_q[8*BYTE_CODE+:8] == CODE_LAST) ?
      (e3_data_q[8*BYTE_SAMPLES+:16] != '0) : (e3_data_q[8*BYTE_PACKETS+:2*HALF_W] != '0);
  assign e3_inactive = e3_timeout_q.inactive_enabled && (e3_timeout_q.inactive_less_high
      || (e3_timeout_q.inactive_equal_high && e3_timeout_q.inactive_less_low));
  assign e3_active = e3_timeout_q.active_enabled && (e3_timeout_q.active_less_high
      || (e3_timeout_q.active_equal_high && e3_timeout_q.active_less_low));
  assign e3_expired = e3_counted && (e3_inactive || e3_active);

  always_comb begin
    unique case (e3_kind)
      ROP_EXPORT, ROP_EXPORT_RESET: e3_need_export = !e3_empty;
      ROP_TIMEOUT:                  e3_need_export = !e3_empty && e3_expired;
      default:                      e3_need_export = 1'b0;
    endcase
  end

  // The queue entry was reserved at issue, so only the ring can refuse
  assign e3_claim_valid         = e3_valid_q && e3_need_export;
  assign exec_out_claim_valid   = e3_claim_valid;
  assign exec_out_claim_channel = e3_data_q[8*BYTE_CHANNEL+:CHANNEL_W];
  assign e3_exported            = e3_claim_valid && out_exec_claim_grant;

  always_comb begin
    e3_reset_line                  = '0;
    e3_reset_line[8*BYTE_CODE+:16] = e3_data_q[8*BYTE_CODE+:16];
  end

  always_comb begin
    e3_result = e3_data_q;
    e3_reason = EXPORT_COMMAND;
    unique case (e3_kind)
      ROP_EXPORT_RESET: begin
        e3_reason = EXPORT_COMMAND_RESET;
        if (e3_exported) begin
          e3_result = e3_reset_line;
        end
      end
      ROP_TIMEOUT: begin
        e3_reason = e3_inactive ? EXPORT_INACTIVE : EXPORT_ACTIVE;
        if (e3_exported) begin
          e3_result = e3_inactive ? '0 : e3_reset_line;
        end
      end
      default: ;
    endcase
  end

  assign e3_dirty = (e3_kind == ROP_UPDATE) || (e3_kind == ROP_INVALIDATE)
      || (e3_exported && (e3_kind != ROP_EXPORT));

  // ===========================================================================
  // E4: line write, export entry and done
  // ===========================================================================

  logic          export_valid_q;
  export_entry_t export_q;
  logic          done_valid_q;
  logic          done_exported_q;
  logic          done_ring_full_q;
  logic          retry_q;
  logic          return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      export_valid_q   <= 1'b0;
      done_valid_q     <= 1'b0;
      done_exported_q  <= 1'b0;
      done_ring_full_q <= 1'b0;
      retry_q          <= 1'b0;
      return_q         <= 1'b0;
    end else begin
      export_valid_q <= e3_exported;
      done_valid_q     <= e3_valid_q && ((e3_kind == ROP_EXPORT)
                          || (e3_kind == ROP_EXPORT_RESET) || (e3_kind == ROP_INVALIDATE));
      done_exported_q <= e3_exported;
      done_ring_full_q <= e3_claim_valid && !out_exec_claim_grant;
      retry_q <= e3_claim_valid && !out_exec_claim_grant && (e3_kind == ROP_TIMEOUT);
      return_q <= e3_valid_q && may_export(e3_kind) && !e3_exported;
    end
  end

  always_ff @(posedge clk) begin
    if (e3_valid_q) begin
      e4_q.op    <= e3_q.op;
      e4_q.line  <= e3_q.line;
      e4_data_q  <= e3_result;
      e4_dirty_q <= e3_dirty;
    end
    if (e3_exported) begin
      export_q.record_index <= e3_q.op.op.record_index;
      export_q.channel      <= e3_data_q[8*BYTE_CHANNEL+:CHANNEL_W];
      export_q.reason       <= e3_reason;
      export_q.timestamp    <= e3_q.now;
      export_q.image        <= e3_data_q;
    end
  end

  assign exec_write_valid        = e4_valid_q;
  assign exec_write_line         = e4_q.line;
  assign exec_write_dirty        = e4_dirty_q;
  assign exec_write_epoch        = e4_q.op.epoch;
  assign exec_write_data         = e4_data_q;

  assign exec_out_export_valid   = export_valid_q;
  assign exec_out_export         = export_q;
  assign exec_out_reserve_return = return_q;

  assign exec_cmd_done_valid     = done_valid_q;
  assign exec_cmd_done_slot      = e4_q.op.op.cmd_slot;
  assign exec_cmd_done_exported  = done_exported_q;
  assign exec_cmd_done_ring_full = done_ring_full_q;

  assign exec_export_sent        = export_valid_q;
  assign exec_export_retry       = retry_q;

  assign exec_tag_flight_valid   = {e4_valid_q, e3_valid_q, e2_valid_q, e1_valid_q, e0_valid_q};
  assign exec_tag_flight_line    = {e4_q.line, e3_q.line, e2_q.line, e1_q.line, e0_q.line};

endmodule
