# ============================================================================
# wr_entry.sby
# Write engine B entry taken only with the port handshake
# ============================================================================

# Unbounded proof on the write engine of the default configuration. The
# engine's own assertions are left out with SYNTHESIS, and the wrapper
# restates the B entry ones.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ncv_pkg.sv ncv_secded_pkg.sv ncv_mem_pkg.sv ncv_secded_dec.sv ncv_fifo.sv ncv_mem_wwalk.sv ncv_mem_wr_track.sv ncv_mem_wr_ids.sv ncv_mem_wreng.sv ncv_mem_wreng_formal.sv --top ncv_mem_wreng_formal
prep -top ncv_mem_wreng_formal
splitnets -driver
opt_clean

[files]
../rtl/ncv_pkg.sv
../rtl/ncv_secded_pkg.sv
../rtl/ncv_mem_pkg.sv
../rtl/ncv_secded_dec.sv
../rtl/ncv_fifo.sv
../rtl/ncv_mem_wwalk.sv
../rtl/ncv_mem_wr_track.sv
../rtl/ncv_mem_wr_ids.sv
../rtl/ncv_mem_wreng.sv
ncv_mem_wreng_formal.sv
