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

3 Features not built
====================

The following features of the requirements are not built. An instruction
whose execution is missing completes with cause 2 (illegal instruction), as
``doc/interface.rst`` section 4 lists.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - FP reductions
     - ``vfredusum``, ``vfredosum``, ``vfredmin``, ``vfredmax``,
       ``vfwredusum`` and ``vfwredosum`` need an FP adder in the permutation
       unit and raise cause 2.
   * - Memory forms
     - Strided, indexed and segment accesses and fault-only-first loads raise
       cause 2. Indexed and segment forms are not built, so the poisoned-index
       case of R5 and the gather cover points have no test.
   * - Poisoned store data
     - A store whose data word is poisoned sends that beat with its strobes
       cleared and logs RAS, but its completion does not report cause 19.
   * - Full-design layout
     - Only ``ncv_ras`` has been laid out (``make pnr UNIT=ncv_ras``). The
       units past 40,000 cells accept only the default configuration, so
       they cannot yet be laid out at reduced size.
   * - Gate-level checks
     - The synthesized netlist has not been simulated, and the Icarus run
       from unknown state is not set up.

4 Targets
=========

The following table gives each target of the requirements with its
measured figure and the make target that measured it.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Figure
     - State
   * - vle64 bandwidth
     - 88.3 %
     - Misses 90 % of 32 B per cycle (``make test``, ``bw_vle64``).
   * - vse64 bandwidth
     - 94.3 %
     - Meets 90 % (``make test``, ``bw_vse64``).
   * - Dependent FMA chain
     - 78.5 %
     - Misses 90 % of four FP64 FMAs per cycle (``make test``,
       ``fma_chain``).
   * - Kill to next issue
     - not measured
     - ``kill_latency`` fails before it reaches 48 reads outstanding.
   * - Gather
     - not measured
     - Indexed loads are not built (``gather``).
   * - 400 MHz
     - -455 ps
     - Unit synthesis before placement (``make synth UNIT=<unit>``) misses
       timing in ``ncv_issue`` (-455 ps, write-back broadcast to read request
       through the scoreboard and bank arbiter), ``ncv_ialu`` (-106 ps,
       operand beat into the result queue) and ``ncv_rename`` (-42 ps, a
       port-to-port path of the combinational rename stage). The full design
       has not finished synthesis, and only ``ncv_ras`` has been laid out.
   * - Coverage
     - 89.9 % lines, 91.7 % branches
     - Misses 90 % of lines (``make coverage``, top-level suite only, failing
       tests not merged). ``make coverage`` exits non-zero on the miss, so it
       is not part of CI yet. Four of the six corner-case cover points of the
       verification plan are not reached.

5 Weaknesses
============

The following weaknesses were found by reviews, probes and unit tests. None
of them fails a test today.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - SECDED poison
     - A poisoned word that takes one more bit flip decodes as corrected in
       16 of the 72 bit positions, because every (72, 64) code aliases some
       double errors onto the reserved poison syndrome.
   * - VRF error reporting
     - A beat with a corrected and an uncorrectable lane reports only the
       uncorrectable lanes, corrected errors are not written back, and a
       stored double-bit error is counted again on every read.
   * - RAS event ports
     - Each port carries one error class per cycle. Two classes on one port
       in one cycle lose the smaller event, and an event count saturates at
       seven.
   * - Load hold
     - A load waits for an older store whose bounding address range it
       overlaps, which is conservative. At most eight loads and eight stores
       are tracked by the memory engines at a time.
   * - FP pipe latency
     - Compares, min/max, sign, class, estimate and convert results take the
       FMA depth of six cycles instead of two, which adds chaining latency.
       A divide beat stops the FP pipe, and divide throughput is one beat
       per about 31 cycles.
   * - File size
     - ``ncv_perm.sv``, ``ncv_fpu.sv`` and ``ncv_mem_readout.sv`` exceed the
       house limit of about 600 lines of logic.
   * - Issue-queue area
     - The issue unit holds about 31,000 flops, most of them queue payloads of
       about 600 bits per entry.
   * - Rename proof
     - ``formal/rename_freelist.sby`` is bounded at depth 7 on a reduced
       instance, and the abc engines give no counterexample trace.
   * - ID pool proofs
     - The read and write ID pools are proved at four and two IDs, not at 48
       and 16. The read progress bound holds only with watchdog epochs at
       least 16 cycles apart, and a steady stream of B responses on other IDs
       can delay the report of a write time-out without bound.
   * - Mutants
     - ``make mutants`` ends with 27 of 30 deliberate test bugs killed. Row 9
       (``ncv_mem_wreng``, a store beat with an uncorrectable error in only
       some strobed bytes) survives and needs a memory-engine test, and row
       17 (``ncv_perm``) runs into the wall-clock limit because ``perm_tb``
       keeps running after its first failed check. Row 25 is proved
       equivalent by eqy and waived. The target is therefore not yet in CI.
   * - Store bandwidth test
     - ``bw_vse64`` stores registers that still hold zeros from the clear
       after reset, so its memory compare cannot catch misordered W beats.
