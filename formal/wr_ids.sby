# ============================================================================
# wr_ids.sby
# Write ID pool states, accounting, order and quarantine
# ============================================================================

# Unbounded proof of the two-ID, four-write instance in the wrapper. The
# RTL's own assertions are left out with SYNTHESIS because Yosys does not
# take an implication, and the wrapper restates them.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ncv_pkg.sv ncv_mem_wr_ids.sv ncv_mem_wr_ids_formal.sv --top ncv_mem_wr_ids_formal
prep -top ncv_mem_wr_ids_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_mem_wr_ids.sv
ncv_mem_wr_ids_formal.sv
