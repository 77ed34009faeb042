`verilator_config
// Shared package constants are used by some builds only
lint_off -rule UNUSEDPARAM -file "*/nfm_pkg.sv"
