`verilator_config

// The package holds constants for every unit, and no one build reads them all.
lint_off -rule UNUSEDPARAM -file "*rtl/mrc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mrc_md_pkg.sv"
