# ============================================================================
# rd_ids_cover.sby
# Reachability of expiry, quarantine and late responses
# ============================================================================

# Every cover must be reached within the depth, and the assertions hold
# along each trace, so the environment of rd_ids.sby is not vacuous.
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D NCV_FORMAL_COVER ncv_pkg.sv ncv_mem_rd_ids.sv ncv_mem_rd_ids_formal.sv --top ncv_mem_rd_ids_formal
prep -top ncv_mem_rd_ids_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_mem_rd_ids.sv
ncv_mem_rd_ids_formal.sv
