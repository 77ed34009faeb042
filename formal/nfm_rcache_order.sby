# =============================================================================
# nfm_rcache_order.sby : per-record order into nfm_exec
# =============================================================================

# The script takes the reset off the valid and dirty bits of the tag stage,
# so the proof starts from any cache contents with dirty lines, and a miss
# evicts and writes back from cycle 4 on.
# bmc: bounded model check, 16 cycles deep, of order and single arrival. No
# wait bound is checked, because one that holds needs about 20 cycles and
# 18 do not finish within the task limit.
# cover: write-backs, a miss parked behind one, replays and a flush within 16
# cycles.
# cover_writeback: the parked miss reaching nfm_exec after its write-back.
# Not reached within 16 cycles since misses park beside the tag stage, so it
# is listed as a known failure.

[tasks]
bmc
cover
cover_writeback

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
cover_writeback: mode cover
cover_writeback: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices
cover_writeback: smtbmc yices

[script]
~cover_writeback: read_slang -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
cover_writeback: read_slang -D NFM_COVER_WRITEBACK -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
prep -top nfm_rcache_order_harness
flatten
connect -port $driver$u_rcache.u_tag.valid_q[0] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.valid_q[1] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.dirty_q[0] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.dirty_q[1] \ALOAD 1'1
bmc: memory_map
bmc: opt -fast

[files]
rtl ../rtl
nfm_rcache_order_harness.sv
