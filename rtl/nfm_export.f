nfm_pkg.sv
nfm_export.sv
