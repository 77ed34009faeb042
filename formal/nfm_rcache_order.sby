# =============================================================================
# nfm_rcache_order.sby : per-record order into nfm_exec
# =============================================================================

# bmc: bounded model check from reset, 15 cycles deep. cover: the marked
# operations reach nfm_exec through a hit and through a replay within 15 cycles.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 15

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -F rtl/nfm_rcache.f nfm_rcache_order_harness.sv --top nfm_rcache_order_harness
prep -top nfm_rcache_order_harness
bmc: memory_map
bmc: opt -fast

[files]
rtl ../rtl
nfm_rcache_order_harness.sv
