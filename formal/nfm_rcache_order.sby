# =============================================================================
# nfm_rcache_order.sby : per-record order into nfm_exec
# =============================================================================

# The script takes the reset off the valid and dirty bits of the tag stage,
# so the proof starts from any cache contents with dirty lines, and a miss
# evicts and writes back from cycle 4 on.
# bmc: bounded model check, 16 cycles deep, of order and single arrival.
# cover: write-backs, a miss parked behind one, replays and a flush within 16
# cycles.
# cover_writeback: the parked miss reaching nfm_exec after its write-back,
# reached at step 13 of 20.
# response: bounded model check, 74 cycles deep, that an operation taken by
# the arbiter reaches nfm_exec within 70 cycles while DRAM answers every
# request 1 to 3 cycles after its address and an operation is offered in
# every cycle. The microarchitecture bounds it at 1,980 cycles at this size.
# Only an operation taken by step 3 can fail within the depth, so the harness
# marks no later one. Order and single arrival are left to the bmc task,
# because with them abc bmc3 took over a minute for step 14 alone.
# response_cover: an operation that takes exactly RESPONSE_BOUND (26) cycles.

[tasks]
bmc
cover
cover_writeback
response
response_cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
cover_writeback: mode cover
cover_writeback: depth 20
response: mode bmc
response: depth 74
response_cover: mode cover
response_cover: depth 31

[engines]
bmc: abc bmc3
response: abc bmc3
cover: smtbmc yices
cover_writeback: btor btormc
response_cover: btor btormc

[script]
bmc: read_slang -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
cover: read_slang -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
cover_writeback: read_slang -D NFM_COVER_WRITEBACK -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
response: read_slang -D NFM_RESPONSE -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness -G DRAM_FIRST=1 -G DRAM_LAST=3 -G ACCEPT_LAST=3 -G RESPONSE_BOUND=70
response_cover: read_slang -D NFM_COVER_RESPONSE -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness -G DRAM_FIRST=1 -G DRAM_LAST=3 -G ACCEPT_LAST=3
prep -top nfm_rcache_order_harness
flatten
connect -port $driver$u_rcache.u_tag.u_view.valid_q[0] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.u_view.valid_q[1] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.u_view.dirty_q[0] \ALOAD 1'1
connect -port $driver$u_rcache.u_tag.u_view.dirty_q[1] \ALOAD 1'1
bmc: memory_map
response: memory_map
cover_writeback: memory_map
response_cover: memory_map
bmc: opt -fast
response: opt -fast

[files]
rtl ../rtl
nfm_rcache_order_harness.sv
