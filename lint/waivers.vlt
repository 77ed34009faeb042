`verilator_config

// Shared package constants are used by some builds only
lint_off -rule UNUSEDPARAM -file "*/nfm_pkg.sv"

// Package decoders of software words ignore the reserved bits on purpose
lint_off -rule UNUSEDSIGNAL -file "*/nfm_pkg.sv" -match "*function variable*"
