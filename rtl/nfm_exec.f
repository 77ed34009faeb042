nfm_pkg.sv
nfm_rcache_pkg.sv
nfm_exec_pkg.sv
nfm_exec_low.sv
nfm_exec_high.sv
nfm_exec.sv
