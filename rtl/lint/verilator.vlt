`verilator_config

// The package carries every shared constant; each build uses a subset of them
lint_off -rule UNUSEDPARAM -file "*rtl/mw_pkg.sv"

// Package helpers take whole structs and read a few fields of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/mw_pkg.sv"

// Concurrent assertions name the reset in disable iff; no flop uses it synchronously
lint_off -rule SYNCASYNCNET
