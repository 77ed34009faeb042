# =============================================================================
# nfm_cmd_write_log.sby : touched flag of the write log
# =============================================================================

# prove: unbounded proof by k-induction, 20 steps. cover: every antecedent is
# reached within 20 cycles.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -F rtl/nfm_cmd.f nfm_cmd_write_log_harness.sv --top nfm_cmd_write_log_harness
prep -top nfm_cmd_write_log_harness

[files]
rtl ../rtl
nfm_cmd_write_log_harness.sv
