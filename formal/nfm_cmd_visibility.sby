# =============================================================================
# nfm_cmd_visibility.sby : rule visibility through the engine's table writes
# =============================================================================

# bmc: any exact commands at any time, 4 slots per way, bounded at 9 cycles.
# That holds the first table write of a delete, a modify, or an add into a
# free slot or the stash, from any legal table, but no move.
# move: one add whose candidate slots are all taken, 2 slots per way, 3-bit
# keys, bounded at 16 cycles. The first move write comes in cycle 13 and the
# last write of a one-move path in cycle 15, so every write of a one-move
# path and every stash fallback lies in the proof. A two-move path writes
# from cycle 17 on and is not reached.
# A second add that plans again after the first one moved a rule commits
# after cycle 15, so the move task has one command only.
# cover: the move covers of the move task within 16 cycles.
# The move and cover tasks give every register without reset a zero
# start value, let Yosys remove the bits that then stay constant (the wide
# key, action and index bits that the narrow commands never set), and take
# the start value off the remaining registers again. Without that the move
# depth does not finish within the task limit.

[tasks]
bmc
move deep
cover deep

[options]
bmc: mode bmc
bmc: depth 9
move: mode bmc
move: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
bmc: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness
deep: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness -G COMMAND_LIMIT=1 -G FULL_ADDS=1 -G DEPTH=2 -G KEY_BITS=3
prep -top nfm_cmd_visibility_harness
deep: flatten
deep: memory_map
deep: opt_clean
deep: select -set started a:init
deep: zinit -all
deep: opt -full
deep: setattr -unset init w:* @started %d
deep: opt_clean

[files]
rtl ../rtl
nfm_cmd_visibility_harness.sv
