// nfm_rx build
nfm_pkg.sv
nfm_ram_1r1w.sv
nfm_pbuf_pkg.sv
nfm_rx_pkg.sv
nfm_sync.sv
nfm_rx_port.sv
nfm_rx_desc_fifo.sv
nfm_rx.sv
