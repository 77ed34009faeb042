nfm_pkg.sv
nfm_csr_counters.sv
nfm_csr_settings.sv
nfm_csr.sv
