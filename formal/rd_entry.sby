# ============================================================================
# rd_entry.sby
# Read engine R entry taken only with the port handshake
# ============================================================================

# Unbounded proof on the read engine of the default configuration. The
# engine's own assertions are left out with SYNTHESIS, and the wrapper
# restates the R entry ones. It also proves that a waiting AR keeps the
# engine busy.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ncv_pkg.sv ncv_lsu_pkg.sv ncv_secded_pkg.sv ncv_mem_pkg.sv ncv_secded_enc.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ncv_ram_1r1w.sv ncv_mem_rd_ids.sv ncv_mem_rdeng.sv ncv_mem_rdeng_formal.sv --top ncv_mem_rdeng_formal
prep -top ncv_mem_rdeng_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_lsu_pkg.sv
../rtl/ncv_secded_pkg.sv
../rtl/ncv_mem_pkg.sv
../rtl/ncv_secded_enc.sv
../rtl/macros/fakeregfile_32x46.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_128x64.sv
../rtl/ncv_ram_1r1w.sv
../rtl/ncv_mem_rd_ids.sv
../rtl/ncv_mem_rdeng.sv
ncv_mem_rdeng_formal.sv
