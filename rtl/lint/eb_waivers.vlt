`verilator_config

// the assertion macros disable on the reset, which Verilator counts as a synchronous use of
// a net that also resets flops asynchronously
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/eb_rst_sync.sv"

// the package holds the parameters of every build and of units outside this build
lint_off -rule UNUSEDPARAM -file "*rtl/eb_pkg.sv"
