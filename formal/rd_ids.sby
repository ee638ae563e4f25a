# ============================================================================
# rd_ids.sby
# Read ID pool states, ownership, quarantine and expiry
# ============================================================================

# Unbounded proof of the four-ID instance in the wrapper. The RTL's own
# assertions are left out with SYNTHESIS because Yosys does not take an
# implication, and the wrapper restates them.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ncv_pkg.sv ncv_mem_rd_ids.sv ncv_mem_rd_ids_formal.sv --top ncv_mem_rd_ids_formal
prep -top ncv_mem_rd_ids_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_mem_rd_ids.sv
ncv_mem_rd_ids_formal.sv
