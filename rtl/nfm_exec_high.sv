// =============================================================================
// nfm_exec_high.sv : high halves, first time and gaps of a record update
// =============================================================================

module nfm_exec_high
  import nfm_pkg::*;
  import nfm_exec_pkg::*;
(
    // The record index and command slot do not enter the arithmetic
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_op_t              op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  low_flags_t              flags,
    input  logic       [DATA_W-1:0] own,
    input  logic       [DATA_W-1:0] source,
    output logic       [DATA_W-1:0] line
);

  logic [DATA_W-1:0] base;
  logic [DATA_W-1:0] result;
  logic [DATA_W-1:0] mask;
  logic [HALF_W-1:0] packets_high;
  logic              count_zero;
  logic [  HALF_W:0] gap_high;
  logic [HALF_W-1:0] gap;

  assign base = (op.kind == ROP_UPDATE && flags.reinit) ? '0 : source;
  assign packets_high = base[8*(BYTE_PACKETS+4)+:HALF_W];
  assign count_zero   = (op.instr == INSTR_INTERARRIVAL) ? flags.samples_zero
                                                         : (flags.count_low_zero && packets_high == '0);

  // Negative gaps count as zero, gaps past 32 bits saturate
  assign gap_high = flags.gap_borrow ? flags.gap_high_less : flags.gap_high_same;
  always_comb begin
    if (gap_high[HALF_W]) begin
      gap = '0;
    end else if (gap_high[HALF_W-1:0] != '0) begin
      gap = '1;
    end else begin
      gap = flags.gap_low;
    end
  end

  always_comb begin
    result = base;
    if (op.kind == ROP_UPDATE) begin
      if (count_zero) begin
        result[8*BYTE_FIRST_TIME+:TIME_W] = op.timestamp;
      end
      unique case (op.instr)
        INSTR_NETFLOW, INSTR_NETFLOW_EXT: begin
          result[8*(BYTE_PACKETS+4)+:HALF_W] = packets_high + HALF_W'(flags.packets_carry);
          result[8*(BYTE_BYTES+4)+:HALF_W] = base[8*(BYTE_BYTES+4)+:HALF_W]
              + HALF_W'(flags.bytes_carry);
          if ((op.instr == INSTR_NETFLOW_EXT) && flags.count_low_small && (packets_high == '0)) begin
            result[8*(BYTE_FIRST_FLAGS+32'(flags.count_low))+:8] = op.tcp_flags;
          end
        end
        INSTR_TCP_FLAGS: begin
          result[8*(BYTE_PACKETS+4)+:HALF_W] = packets_high + HALF_W'(flags.packets_carry);
        end
        default: begin
          if (flags.gap_valid) begin
            result[8*BYTE_GAPS+HALF_W*(32'(flags.gap_index)-1)+:HALF_W] = gap;
          end
        end
      endcase
    end
  end

  // Bytes outside the mask keep the low-half result of this operation
  assign mask = high_mask(own[8*BYTE_CODE+:8]);
  assign line = (own & ~mask) | (result & mask);

endmodule
