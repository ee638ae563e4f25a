=============
Known Issues
=============

1 Failing tests
===============

The test runner (``make test``) counts every test in this table as failed but does
not fail the build for it. A failing test that is not listed here fails the build.
Each test named below stays in the suite until it passes.

The following table lists the failing tests and the reason for each.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``vle64_single``
     - The write engine assertion a_w_before_b fails on a legal B response while
       the final register dump is written.
   * - ``copy_m8``
     - The write engine assertion a_w_before_b fails on a legal B response.
   * - ``vl_zero_vstart``
     - vcpop.m and vfirst.m complete as illegal instructions, because the mask
       operations are not yet built.
   * - ``random_int_s1``
     - Permutation and mask encodings that are not yet built complete as illegal
       instructions.
   * - ``random_int_s2``
     - Permutation and mask encodings that are not yet built complete as illegal
       instructions.
   * - ``random_alu_s1``
     - From this random initial state the dispatch assertion a_no_output_in_reset
       fails at the first edge in reset. From a zero state, vnsra.wv at SEW 8 and
       LMUL 1/4 never completes.
   * - ``random_alu_s2``
     - vssubu.vv at SEW 16 and LMUL 1/2 reports vxsat where the model has none, and
       a later vmv.x.s of v0 differs.
   * - ``random_perm_s1``
     - The dispatch assertion a_no_output_in_reset fails at the first edge in reset
       from this random initial state, and mask encodings are not yet built.
   * - ``random_fp_s1``
     - FP encodings whose units are not yet built complete as illegal instructions.
   * - ``random_mem_s1``
     - Strided, indexed, segment, mask and fault-only-first accesses complete as
       illegal instructions, because they are not yet built.
   * - ``random_mem_s2``
     - As random_mem_s1.
   * - ``random_spec_s1``
     - As random_mem_s1.
   * - ``random_spec_s2``
     - The dispatch assertion a_no_output_in_reset fails at the first edge in reset
       from this random initial state.
   * - ``fault_first``
     - vle64ff.v completes as an illegal instruction (fault-only-first not yet
       built).
   * - ``axi_errors``
     - After an SLVERR beat the read-out assertion a_beats_once fails.
   * - ``policy_lmul8``
     - The skid assertion a_no_ready_in_reset fails at the first edge in reset from
       this random initial state, and indexed accesses are not yet built.
   * - ``scatter_repeat``
     - The dispatch assertion a_no_output_in_reset fails at the first edge in
       reset, and ordered scatters are not yet built.
   * - ``watchdog``
     - The read time-out, quarantine and interrupt are seen, then the write engine
       assertion a_w_before_b fails during the register dump.
   * - ``kill_gather``
     - Indexed loads complete as illegal instructions, so no gather is in flight at
       the kill.
   * - ``reset_traffic``
     - Segment loads complete as illegal instructions.
   * - ``spike_gather_sum``
     - vluxei64.v completes as an illegal instruction.
   * - ``spike_transpose``
     - The skid assertion a_no_ready_in_reset fails at the first edge in reset, and
       strided accesses are not yet built.
   * - ``spike_segment``
     - Segment loads complete as illegal instructions.
   * - ``spike_compress``
     - vcompress.vm completes as an illegal instruction.
   * - ``spike_reductions``
     - vmv.x.s after vwredsum.vs returns 0xffffffffffff5156 where Spike and the
       model give 0x5156.
   * - ``spike_strlen``
     - vle8ff.v completes as an illegal instruction.
   * - ``bw_vle64``
     - Measured 88.1 % of 32 B per cycle against the 90 % target (581 cycles for 16
       KiB), then a_w_before_b fails during the register dump.
   * - ``bw_vse64``
     - The skid assertion a_no_ready_in_reset fails at the first edge in reset from
       this random initial state.
   * - ``kill_latency``
     - Strided loads complete as illegal instructions, so no reads are outstanding
       at the kill and the figure is not measured.

2 Features not yet verified
===========================

The reference model does not execute the unordered FP sums (vfredusum and
vfwredusum), because their addition order is not yet stated in the
specification, so the random FP test leaves them out. Register-file bit flips
are not injected, because the macro models have no injection hook yet, so the
SECDED cases (single-bit correction, a double-bit error in a source of a chained
instruction) have no top-level test.
