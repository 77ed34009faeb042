// nfm_pbuf build
nfm_pkg.sv
nfm_ram_1r1w.sv
nfm_pbuf_pkg.sv
nfm_pbuf_freelist.sv
nfm_pbuf_alloc.sv
nfm_pbuf_queue.sv
nfm_pbuf_free.sv
nfm_pbuf_read.sv
nfm_pbuf.sv
