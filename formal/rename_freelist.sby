# ============================================================================
# rename_freelist.sby
# Register ownership across rename, commit, kill and restore
# ============================================================================

# Unbounded proof of the reduced instance in the wrapper, one task per group
# of invariants and one per ROB slot for the snapshot partitions. Task rtl
# proves the RTL's own assertions.
[tasks]
window
retire
spec
chain
entry
flight0
flight1
flight2
flight3
rtl

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla -- --noincr

[script]
window:  read_slang -D FORMAL -D NCV_PROOF_GROUP=0 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
retire:  read_slang -D FORMAL -D NCV_PROOF_GROUP=1 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
spec:    read_slang -D FORMAL -D NCV_PROOF_GROUP=2 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
chain:   read_slang -D FORMAL -D NCV_PROOF_GROUP=3 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
entry:   read_slang -D FORMAL -D NCV_PROOF_GROUP=4 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
flight0: read_slang -D FORMAL -D NCV_PROOF_GROUP=5 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
flight1: read_slang -D FORMAL -D NCV_PROOF_GROUP=6 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
flight2: read_slang -D FORMAL -D NCV_PROOF_GROUP=7 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
flight3: read_slang -D FORMAL -D NCV_PROOF_GROUP=8 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
rtl:     read_slang -D FORMAL -D NCV_PROOF_GROUP=9 -U SYNTHESIS ncv_pkg.sv ncv_rename_freelist.sv ncv_rename.sv ncv_rename_formal.sv --top ncv_rename_formal
prep -top ncv_rename_formal
~rtl: chformal -assert -remove a:src=ncv_rename.sv:* a:src=ncv_rename_freelist.sv:* %u
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_rename_freelist.sv
../rtl/ncv_rename.sv
ncv_rename_formal.sv
