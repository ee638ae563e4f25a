# ============================================================================
# rob_order.sby
# Commit and completion order of a four-entry ROB
# ============================================================================

# Unbounded proof of the four-entry instance
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS ncv_pkg.sv ncv_rob.sv ncv_rob_formal.sv --top ncv_rob_formal
prep -top ncv_rob_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_rob.sv
ncv_rob_formal.sv
