nfm_pkg.sv
nfm_ram_1r1w.sv
nfm_rcache_pkg.sv
nfm_exec_pkg.sv
nfm_exec_low.sv
nfm_exec_high.sv
nfm_exec.sv
nfm_rcache_fifo.sv
nfm_rcache_arb.sv
nfm_rcache_flush.sv
nfm_rcache_park.sv
nfm_rcache_tag_view.sv
nfm_rcache_tag.sv
nfm_rcache_track.sv
nfm_rcache_data.sv
nfm_rcache_dram.sv
nfm_rcache.sv
