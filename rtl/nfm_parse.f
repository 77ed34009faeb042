nfm_pkg.sv
nfm_parse_pkg.sv
nfm_parse_window.sv
nfm_parse_l2.sv
nfm_parse_mpls.sv
nfm_parse_l3.sv
nfm_parse_step.sv
nfm_parse_l4.sv
nfm_parse.sv
