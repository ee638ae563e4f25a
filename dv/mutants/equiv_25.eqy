# ============================================================================
# equiv_25.eqy
# Equivalence of mutant 25 with ncv_rename
# ============================================================================
# Run from a folder holding gold (the tree) and gate (the copy of mutant 25).

[gold]
read_slang -D SYNTHESIS --top ncv_rename gold/rtl/ncv_pkg.sv gold/rtl/ncv_rename_freelist.sv gold/rtl/ncv_rename.sv
prep -top ncv_rename

[gate]
read_slang -D SYNTHESIS --top ncv_rename gate/rtl/ncv_pkg.sv gate/rtl/ncv_rename_freelist.sv gate/rtl/ncv_rename.sv
prep -top ncv_rename

[strategy sat]
use sat
depth 5
