`verilator_config

// The package holds constants and types for units that later builds add,
// so not every one is used in a given build.
lint_off -rule UNUSEDPARAM -file "*rcc_pkg.sv"

// Assertions read rst_n in their disable iff clauses, which Verilator counts
// as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
