rtl/ncv_pkg.sv
rtl/ncv_fpu_cvt_pkg.sv
rtl/ncv_fpu_pkg.sv
rtl/ncv_dispatch_pkg.sv
rtl/ncv_ialu_pkg.sv
rtl/ncv_issue_pkg.sv
rtl/ncv_lsu_pkg.sv
rtl/ncv_mem_pkg.sv
rtl/ncv_rst_sync.sv
rtl/ncv_secded_pkg.sv
rtl/ncv_secded_enc.sv
rtl/ncv_secded_dec.sv
rtl/ncv_ram_1r1w.sv
rtl/ncv_dispatch_skid.sv
rtl/ncv_dispatch_table.sv
rtl/ncv_dispatch_decode.sv
rtl/ncv_dispatch_legal.sv
rtl/ncv_dispatch.sv
rtl/ncv_rename_freelist.sv
rtl/ncv_rename.sv
rtl/ncv_rob.sv
rtl/ncv_issue_fifo.sv
rtl/ncv_issue_scoreboard.sv
rtl/ncv_issue_queue.sv
rtl/ncv_issue_payload.sv
rtl/ncv_issue_seq.sv
rtl/ncv_issue_store_seq.sv
rtl/ncv_issue.sv
rtl/ncv_vrf_arb.sv
rtl/ncv_vrf_bank.sv
rtl/ncv_vrf.sv
rtl/ncv_ialu_addsub.sv
rtl/ncv_ialu_shift.sv
rtl/ncv_ialu_alu_lane.sv
rtl/ncv_ialu_mul_lane.sv
rtl/ncv_ialu_mul_slice.sv
rtl/ncv_ialu_div_lane.sv
rtl/ncv_ialu_wbq.sv
rtl/ncv_ialu_alu_pipe.sv
rtl/ncv_ialu_mul_pipe.sv
rtl/ncv_ialu.sv
rtl/ncv_fpu_lzc.sv
rtl/ncv_fpu_widen.sv
rtl/ncv_fpu_prep.sv
rtl/ncv_fpu_fma_align.sv
rtl/ncv_fpu_fma_shift.sv
rtl/ncv_fpu_fma_mul.sv
rtl/ncv_fpu_fma_add.sv
rtl/ncv_fpu_fma_norm.sv
rtl/ncv_fpu_fma_round.sv
rtl/ncv_fpu_fma_path.sv
rtl/ncv_fpu_fma.sv
rtl/ncv_fpu_misc_rec7.sv
rtl/ncv_fpu_misc_rsqrt7.sv
rtl/ncv_fpu_misc_elem.sv
rtl/ncv_fpu_misc.sv
rtl/ncv_fpu_cvt_slot.sv
rtl/ncv_fpu_cvt.sv
rtl/ncv_fpu_divsqrt_prep.sv
rtl/ncv_fpu_divsqrt_step.sv
rtl/ncv_fpu_divsqrt_round.sv
rtl/ncv_fpu_divsqrt.sv
rtl/ncv_fpu_result.sv
rtl/ncv_fpu.sv
rtl/ncv_fifo.sv
rtl/ncv_perm_pkg.sv
rtl/ncv_perm_fadd.sv
rtl/ncv_perm_fadd_beat.sv
rtl/ncv_perm_rdstream.sv
rtl/ncv_perm_xbar.sv
rtl/ncv_perm_slide.sv
rtl/ncv_perm_redalu.sv
rtl/ncv_perm_jobs.sv
rtl/ncv_perm_read.sv
rtl/ncv_perm_reduce.sv
rtl/ncv_perm_mask.sv
rtl/ncv_perm_iota.sv
rtl/ncv_perm_gather.sv
rtl/ncv_perm_fred.sv
rtl/ncv_perm_red.sv
rtl/ncv_perm_dest.sv
rtl/ncv_perm_instr.sv
rtl/ncv_perm.sv
rtl/ncv_agu_thermo.sv
rtl/ncv_agu_ffs.sv
rtl/ncv_agu_tlb.sv
rtl/ncv_agu_miss.sv
rtl/ncv_agu_mask.sv
rtl/ncv_agu_stride.sv
rtl/ncv_agu_run.sv
rtl/ncv_agu_chan.sv
rtl/ncv_agu_index.sv
rtl/ncv_agu.sv
rtl/ncv_mem_rd_ids.sv
rtl/ncv_mem_wr_ids.sv
rtl/ncv_mem_wdog.sv
rtl/ncv_mem_rdeng.sv
rtl/ncv_mem_ldindex.sv
rtl/ncv_mem_ldgather.sv
rtl/ncv_mem_ldwb.sv
rtl/ncv_mem_ldold.sv
rtl/ncv_mem_ldtable.sv
rtl/ncv_mem_readout.sv
rtl/ncv_mem_staq.sv
rtl/ncv_mem_stq.sv
rtl/ncv_mem_wr_track.sv
rtl/ncv_mem_wwalk.sv
rtl/ncv_mem_wreng.sv
rtl/ncv_mem.sv
rtl/ncv_ras.sv
rtl/ncv_top.sv
