# ============================================================================
# wr_ids_progress.sby
# Write ID expiry reported within a bound
# ============================================================================

# Unbounded proof of the two-ID, four-write instance with epochs at least
# 16 cycles apart. The safety assertions are proved again along with the
# bound.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D NCV_FORMAL_PROGRESS ncv_pkg.sv ncv_mem_wr_ids.sv ncv_mem_wr_ids_formal.sv --top ncv_mem_wr_ids_formal
prep -top ncv_mem_wr_ids_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_mem_wr_ids.sv
ncv_mem_wr_ids_formal.sv
