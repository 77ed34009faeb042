# =============================================================================
# nfm_cmd_visibility.sby : rule visibility through the engine's table writes
# =============================================================================

# bmc: any exact commands at any time, 4 slots per way, 10 cycles. The first
# table write of a command comes in cycle 9, because the engine registers
# each table result, so the depth holds the first write of a delete, a
# modify, or an add into a free slot or the stash.
# reach: the covers of those first writes within the bmc depth.
# move: one add into a full candidate set with both stash entries taken, so
# the add searches for a path. 2 slots per way, 3-bit keys, 18 cycles. The
# first move write comes in cycle 15 and the last write of a one-move path
# in cycle 17.
# cover: the move covers within 18 cycles.
# stash: the engine's stash copy starts equal to the table's stash, so a
# background stash move into a free way slot writes in cycles 10 and 11.
# One exact command of any kind runs beside it. 2 slots per way, 3-bit keys,
# 12 cycles.
# stash_cover: the slot write and the stash clear of that move.
# path: one add into a full candidate set with a full stash and a cuckoo
# depth of 2, offered from cycle 1, against a table that takes every
# operation and answers every read one cycle after it was taken. 2 slots per
# way, 3-bit keys, 26 cycles. A two-move path writes in cycles 21, 23 and 25.
# With free table timing the check reached step 17 or 18 after 4 to 6
# minutes, and each further step took about twice as long as the one before.
# path_cover: the three writes of a two-move path within 26 cycles.
# path_wide: the path task with 4 slots per way and 4-bit keys.
# The small tasks give every register without reset a zero start value, let
# Yosys remove the bits that then stay constant, and take the start value off
# the remaining registers again. The earlier move task needed that to
# finish within the task limit.

[tasks]
bmc wide
reach wide
move deep small
cover deep small
stash seeded small
stash_cover seeded small
path two small
path_cover two small
path_wide wide_two small

[options]
bmc: mode bmc
bmc: depth 10
reach: mode cover
reach: depth 10
move: mode bmc
move: depth 18
cover: mode cover
cover: depth 18
stash: mode bmc
stash: depth 12
stash_cover: mode cover
stash_cover: depth 12
path: mode bmc
path: depth 26
path_wide: mode bmc
path_wide: depth 26
path_cover: mode cover
path_cover: depth 26

[engines]
bmc: abc bmc3
move: abc bmc3
stash: abc bmc3
path: abc bmc3
path_wide: abc bmc3
reach: smtbmc yices
cover: smtbmc yices
stash_cover: smtbmc yices
path_cover: smtbmc yices

[script]
wide: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness
deep: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness -G COMMAND_LIMIT=1 -G FULL_ADDS=1 -G STASH_FULL=1 -G DEPTH=2 -G KEY_BITS=3
two: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness -G COMMAND_LIMIT=1 -G FULL_ADDS=1 -G STASH_FULL=1 -G CUCKOO_DEPTH=2 -G DEPTH=2 -G KEY_BITS=3 -G EARLY_COMMANDS=1 -G PROMPT_TABLE=1 -G PROMPT_RESULTS=1
wide_two: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness -G COMMAND_LIMIT=1 -G FULL_ADDS=1 -G STASH_FULL=1 -G CUCKOO_DEPTH=2 -G DEPTH=4 -G KEY_BITS=4 -G EARLY_COMMANDS=1 -G PROMPT_TABLE=1 -G PROMPT_RESULTS=1
seeded: read_slang -F rtl/nfm_cmd.f nfm_cmd_visibility_harness.sv --top nfm_cmd_visibility_harness -G COMMAND_LIMIT=1 -G STASH_SEEDED=1 -G DEPTH=2 -G KEY_BITS=3
prep -top nfm_cmd_visibility_harness
small: flatten
seeded: connect -port $driver$u_engine.u_stash.valid_q \ALOAD 1'1
small: memory_map
small: opt_clean
small: select -set started a:init
small: zinit -all
small: opt -full
small: setattr -unset init w:* @started %d
small: opt_clean

[files]
rtl ../rtl
nfm_cmd_visibility_harness.sv
