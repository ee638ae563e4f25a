# ============================================================================
# rename_freelist.sby
# Register ownership across rename, commit, kill and restore
# ============================================================================

# Bounded at seven cycles on the reduced instance in the wrapper. Eight
# cycles did not finish within ten minutes, and PDR did not converge.
[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -D FORMAL -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
prep -top ncv_rename_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_rename_freelist.sv
../rtl/ncv_rename.sv
ncv_rename_formal.sv
