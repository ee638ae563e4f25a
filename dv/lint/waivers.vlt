// ============================================================================
// waivers.vlt
// Lint waivers of the shipped build
// ============================================================================

`verilator_config

// Every waiver names its rule and file, with its reason on the line above it.

// The shared packages hold constants of every unit, and no build uses all
lint_off -rule UNUSEDPARAM -file "*rtl/ncv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ncv_mem_pkg.sv"

// The synchronized resets also disable the concurrent assertions of every
// unit, which Verilator reports as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/ncv_rst_sync.sv"
