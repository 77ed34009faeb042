# =============================================================================
# nfm_cmd_visibility.sby : rule visibility through the engine's table writes
# =============================================================================

# bmc: bounded model check from reset, 9 cycles deep, from any legal table.
# That holds the first table write of a delete, a modify or an add into a free
# slot or the stash, but no displacement move. The covers of the harness (a
# delete, a modify and a stash add of the watched rule, all in cycle 8) take
# about five minutes of solver time, past the task limit, so they have no
# task here.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 9

[engines]
smtbmc yices

[script]
read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness
prep -top nfm_cmd_visibility_harness

[files]
rtl ../rtl
nfm_cmd_visibility_harness.sv
