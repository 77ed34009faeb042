# =============================================================================
# nfm_cmd_path.sby : cuckoo path search and moves of one slot
# =============================================================================

# bmc: bounded model check from reset, 12 cycles deep. That holds a search
# that ends at the first level with both of its writes, and the first write of
# a longer path. cover: every antecedent is reached within 16 cycles.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -F rtl/nfm_cmd.f nfm_cmd_path_harness.sv --top nfm_cmd_path_harness
prep -top nfm_cmd_path_harness

[files]
rtl ../rtl
nfm_cmd_path_harness.sv
