`verilator_config

// Shared package constants are used by some builds only
lint_off -rule UNUSEDPARAM -file "*/nfm_pkg.sv"

// Package decoders of software words ignore the reserved bits on purpose
lint_off -rule UNUSEDSIGNAL -file "*/nfm_pkg.sv" -match "*function variable*"

// The synchronizer's last stage is both a chain flop and the reset of every unit
lint_off -rule SYNCASYNCNET -file "*/nfm_reset_sync.sv"

// Each unit takes only its own fields of the settings copies; the in-force copy is read back through the registers
lint_off -rule UNUSEDSIGNAL -file "*/nfm_top.sv" -match "*csr_settings_*"
