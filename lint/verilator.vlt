`verilator_config

// The package holds constants for every unit, and no one build reads them all.
lint_off -rule UNUSEDPARAM -file "*rtl/mrc_pkg.sv"

// The job carries the frame's bits ahead of the budget charge in mrc_alloc,
// which is the only reader and is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrc_alloc.sv" -match "*job_q*"
