// =============================================================================
// nfm_exec_low.sv : low halves and narrow fields of a record update
// =============================================================================

module nfm_exec_low
  import nfm_pkg::*;
  import nfm_exec_pkg::*;
(
    // The record index and command slot do not enter the arithmetic
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_op_t              op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [DATA_W-1:0] source,
    output logic       [DATA_W-1:0] line,
    output low_flags_t              flags
);

  logic [HALF_W-1:0] packets_low;
  logic [HALF_W-1:0] bytes_low;
  logic [HALF_W-1:0] last_low;
  logic [HALF_W-1:0] last_high;
  logic [      15:0] samples;
  logic [HALF_W-1:0] time_low;
  logic [HALF_W-1:0] time_high;

  assign packets_low = source[8*BYTE_PACKETS+:HALF_W];
  assign bytes_low   = source[8*BYTE_BYTES+:HALF_W];
  assign last_low    = source[8*BYTE_LAST_TIME+:HALF_W];
  assign last_high   = source[8*BYTE_LAST_TIME+4*8+:HALF_W];
  assign samples     = source[8*BYTE_SAMPLES+:16];
  assign time_low    = op.timestamp[HALF_W-1:0];
  assign time_high   = op.timestamp[TIME_W-1:HALF_W];

  always_comb begin
    line  = source;
    flags = '0;
    unique case (op.kind)
      ROP_UPDATE: begin
        line[8*BYTE_LAST_TIME+:TIME_W] = op.timestamp;

        flags.count_low_zero           = packets_low == '0;
        flags.count_low_small          = packets_low < HALF_W'(FIRST_FLAG_COUNT);
        flags.count_low                = packets_low[2:0];
        flags.samples_zero             = samples == '0;

        unique case (op.instr)
          INSTR_NETFLOW, INSTR_NETFLOW_EXT: begin
            {flags.packets_carry, line[8*BYTE_PACKETS+:HALF_W]} = {1'b0, packets_low} + 1'b1;
            {flags.bytes_carry, line[8*BYTE_BYTES+:HALF_W]} =
                {1'b0, bytes_low} + (HALF_W + 1)'(op.frame_len);
            line[8*BYTE_FLAGS+:8] = source[8*BYTE_FLAGS+:8] | op.tcp_flags;
          end
          INSTR_TCP_FLAGS: begin
            {flags.packets_carry, line[8*BYTE_PACKETS+:HALF_W]} = {1'b0, packets_low} + 1'b1;
            for (int f = 0; f < FLAG_COUNT; f++) begin
              line[8*BYTE_COUNTERS+HALF_W*f+:HALF_W] =
                  source[8*BYTE_COUNTERS+HALF_W*f+:HALF_W] + HALF_W'(op.tcp_flags[f]);
            end
          end
          default: begin
            line[8*BYTE_SAMPLES+:16]          = (samples == SAMPLES_MAX) ? samples : samples + 1'b1;
            flags.gap_valid                   = (samples != '0) && (samples <= 16'(GAP_COUNT));
            flags.gap_index                   = samples[3:0];
            {flags.gap_borrow, flags.gap_low} = {1'b0, time_low} - {1'b0, last_low};
            flags.gap_high_same               = {1'b0, time_high} - {1'b0, last_high};
            flags.gap_high_less               = {1'b0, time_high} - {1'b0, last_high} - 1'b1;
          end
        endcase
      end
      ROP_INVALIDATE: line = '0;
      default:        ;
    endcase
  end

endmodule
