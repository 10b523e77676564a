`verilator_config

// The package holds constants for every unit, and no one build reads them all.
lint_off -rule UNUSEDPARAM -file "*rtl/mrc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mrc_md_pkg.sv"
// The engine's ports gate their ready outputs with the synchronized reset, so
// the synchronizer's flops feed data as well as the asynchronous resets.
lint_off -rule SYNCASYNCNET -file "*rtl/mrc_reset_sync.sv"
