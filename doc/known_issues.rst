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
   * - ``random_mem_s1``
     - After a strided load completes with cause 2 (not built) and is
       committed, the ROB assertion on status or write-back for an entry
       outside the window fails two cycles later.
   * - ``random_mem_s2``
     - As random_mem_s1, after a strided store completes with cause 2 and is
       committed.
   * - ``random_spec_s2``
     - In the cycle after a kill-all with loads in flight, the memory assertion
       a_lsu_stable fails (the address unit withdraws a transfer).
   * - ``axi_errors``
     - After an SLVERR beat the read-out assertion a_beats_once fails.
   * - ``kill_gather``
     - Indexed loads complete with cause 2 (not built), so no gather is in
       flight at the kill.
   * - ``spike_gather_sum``
     - vluxei64.v completes with cause 2 (not built) where Spike executes it.
   * - ``spike_transpose``
     - Strided accesses complete with cause 2 (not built) where Spike executes
       them.
   * - ``spike_segment``
     - Segment loads complete with cause 2 (not built) where Spike executes
       them.
   * - ``spike_reductions``
     - vmv.x.s after vwredsum.vs returns 0xffffffffffff5156 where Spike and the
       model give 0x5156.
   * - ``spike_strlen``
     - vle8ff.v completes with cause 2 (not built) where Spike executes it.
   * - ``bw_vle64``
     - Measured 88.3 % of 32 B per cycle against the 90 % target (580 cycles
       for 16 KiB up to the last VRF write).
   * - ``kill_latency``
     - With 19 page-crossing vle64.v loads in flight, the read-out assertion
       a_hdr_room (load header pushed into a full table) fails before 48 reads
       are outstanding, so the figure is not measured.
   * - ``fma_chain``
     - Measured 78.5 % of four FP64 FMAs per cycle against the 90 % target (815
       cycles for 40 vfmacc.vv at LMUL 8 up to the last VRF write).
   * - ``gather``
     - vluxei64.v completes with cause 2 (not built), then the read-out
       assertion a_beats_once fails.

2 Features not yet verified
===========================

The reference model does not execute the unordered FP sums (vfredusum and
vfwredusum), because their addition order is not yet stated in the
specification. They are not built either and are checked only for their
cause 2 completion.

The tests ``fault_first``, ``policy_lmul8`` and ``scatter_repeat`` pass, but
the accesses they aim at (fault-only-first, indexed and ordered-scatter) are
not built and complete with cause 2. Their cover points are therefore not
yet reached. The kill-all path that withdraws a waiting dispatch was not hit
in ``random_spec_s1``.

The host model does not commit in the cycle of a resolve, because the
interface does not yet order a resolve against a commit of the tag's opener
in one cycle. The plusarg ``+resolve_commit_same`` allows it.
