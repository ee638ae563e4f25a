// ============================================================================
// waivers.vlt
// Lint waivers of the shipped build
// ============================================================================

`verilator_config

// Every waiver names its file, its lines and its reason on the line above it.
