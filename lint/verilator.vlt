`verilator_config

// The package holds every shared width, and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/bsq_pkg.sv"

// Package helpers take the whole configuration struct or coordinate and read
// only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsq_pkg.sv" -match "*function variable*"
