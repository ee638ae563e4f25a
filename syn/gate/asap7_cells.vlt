// ============================================================================
// asap7_cells.vlt
// Inlining of the ASAP7 cell models
// ============================================================================

`verilator_config

// Under --flatten every cell is still inlined
no_inline -module "*_ASAP7_75t_R"
