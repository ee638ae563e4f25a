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
     - Indexed stores and segment accesses complete with cause 2 (not
       built). Every other form executes and matches the model.
   * - ``random_mem_s2``
     - As random_mem_s1.
   * - ``random_mem_s3``
     - As random_mem_s1.
   * - ``fault_first``
     - The segment forms (vlseg3e16ff.v, vlseg2e64ff.v) complete with cause 2
       (not built). Every vle64ff.v and vle32ff.v trim and trap passes.
   * - ``policy_lmul8``
     - Indexed stores complete with cause 2 (not built). The indexed loads
       execute and match the model.
   * - ``scatter_repeat``
     - Ordered indexed stores complete with cause 2 (not built).
   * - ``mem_indexed_s1``
     - Indexed stores complete with cause 2 (not built). The ordered and
       unordered indexed loads execute and match the model.
   * - ``mem_indexed_s2``
     - As mem_indexed_s1.
   * - ``mem_segment_s1``
     - Segment loads and stores complete with cause 2 (not built).
   * - ``mem_segment_s2``
     - As mem_segment_s1.
   * - ``mem_faults``
     - Scatter and segment accesses complete with cause 2 (not built). The
       gather and strided cases trap at their element and restart.
   * - ``poison_index``
     - The ordered indexed store completes with cause 2 (not built). The
       gather with a poisoned index word traps with cause 19 at that element.
   * - ``reads_outstanding``
     - A stream of vle64.v at LMUL 2 keeps at most 15 reads outstanding. A
       load is one four-beat burst, and the 32 free physical registers hold 16
       such loads in flight. One vluxei64.v at LMUL 8 reaches 48.
   * - ``spike_segment``
     - Unit-stride, strided and indexed segment accesses complete with cause 2
       (not built) where Spike executes them.
   * - ``gather``
     - Measured 0.441 elements per cycle against the 0.75 target (2323 cycles
       for 1024 elements with the index registers loaded ahead, 0.390 for the
       simple loop).

2 Features not yet verified
===========================

Every memory test fails while a form it aims at completes with cause 2 as
not built, so the tests of section 1 report the missing forms rather than
pass on a trap. The reference model executes every form, and
``model_vs_spike`` checks it against Spike on gather, strided, segment
(unit-stride, strided and indexed) and fault-only-first kernels. The plusarg
``+model_full`` runs a test against that full execution. The unit does not
yet execute indexed stores or segment forms, so their address, ordering and
fault paths are checked in the address unit's own testbench and in the model
only. A strided access with rs2 = x0, where elements may share a request, is
checked in the address unit's testbench only, because the harness always
names x11 for the stride.

The error collisions of the load and store buffers (two classes in one
event, and counts above seven) are checked in the RAS and memory unit tests
only. The harness has no bit-flip hook into those buffers, and a read
time-out cannot be placed in the cycle of a late response from the top.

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
   * - Indexed stores and segment accesses
     - Indexed stores (ordered and unordered) and segment accesses of every
       kind, including segment fault-only-first loads, raise cause 2. The
       address unit generates their requests, but the memory unit has no
       store side for scatters (a second piece of an element needs the
       element's start offset) and no field-wise return for segments.
   * - Full-design synthesis
     - ``make synth`` of ``ncv_top`` was stopped by the operating system at
       10.2 GB after 53 minutes, in the first optimization pass after
       coarse synthesis, on a machine whose other jobs held the rest of its
       24 GB. The units were synthesized one at a time instead
       (``syn/README.rst`` section 6.1).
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
     - 90.8 %
     - Meets 90 % of 32 B per cycle (``make test``, ``bw_vle64``).
   * - vse64 bandwidth
     - 94.3 %
     - Meets 90 % (``make test``, ``bw_vse64``).
   * - Dependent FMA chain
     - 97.6 %
     - Meets 90 % of four FP64 FMAs per cycle (``make test``,
       ``fma_chain``).
   * - Kill to next issue
     - 3 cycles
     - Meets 6 cycles with 48 reads outstanding from 24 vle64.v that each
       cross a 128-byte boundary (``make test``, ``kill_latency``).
   * - 48 reads outstanding
     - 48, 48, 15
     - Met by one vluxei64.v at LMUL 8 (``make test``,
       ``reads_outstanding``) and by 24 vle64.v that each cross a 128-byte
       boundary (``kill_latency``). A stream of vle64.v at LMUL 2 keeps 15
       reads outstanding (``reads_outstanding``): a load is one four-beat
       burst, and the 32 free physical registers hold 16 such loads in
       flight, so this stream cannot reach 48 with the bursts of the
       architecture.
   * - Gather
     - 0.441
     - Misses 0.75 elements per cycle (``make test``, ``gather``). The simple
       loop, with each index load right before its gather, reaches 0.390.
   * - 400 MHz
     - -2,678.8 ps
     - Unit synthesis before placement (``make synth UNIT=<unit>``) misses
       timing in ``ncv_mem`` by 2,678.8 ps (B response through the write
       tracking into the per-burst counters, and the AR sent combinationally
       from the accepted request, which misses even at BC) and in
       ``ncv_issue`` by 320.6 ps on the port-to-port path from the write-back
       broadcast through the load-store queue selection to the address-unit
       micro-op, after two rounds of fixes (-454.9 ps before). The full design
       has not finished synthesis, and only ``ncv_ras`` has been laid out
       (``syn/README.rst``).
   * - Mutants
     - 29 of 30 killed
     - Meets the target (``make mutants``, in CI). Row 25 survives and is
       waived as equivalent by argument. ``eqy`` proved it on the earlier
       rename stage but fails on 21 of 1,599 partitions of the present one.
   * - Coverage
     - 89.9 % lines, 91.7 % branches
     - Misses 90 % of lines (``make coverage``, top-level suite only, failing
       tests not merged, measured before the strided, gather and FP reduction
       tests were added). ``make coverage`` exits non-zero on the miss, so it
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
     - Corrected errors are not written back, and a stored double-bit error
       is counted again on every read.
   * - Load hold
     - A load waits for an older store whose bounding address range it
       overlaps, which is conservative.
   * - Masked accesses in flight
     - The 512-bit masks of the load and store tables sit in side tables of
       eight entries, so at most eight masked loads and eight masked stores
       are in flight. A ninth waits for a free mask slot.
   * - FP pipe latency
     - Compares, min/max, sign, class, estimate and convert results take the
       FMA depth of six cycles instead of two, which adds chaining latency.
       A divide beat stops the FP pipe, and divide throughput is one beat
       per about 31 cycles.
   * - File size
     - ``ncv_agu.sv`` holds about 690 lines of logic, past the house limit
       of about 600.
   * - Issue-queue area
     - The issue unit holds about 34,800 flops, most of them queue payloads of
       about 600 bits per entry and the six-beat operand streams of the FP
       sequencer.
   * - Rename proof
     - ``formal/rename_freelist.sby`` is bounded at depth 7 on a reduced
       instance, and the abc engines give no counterexample trace.
   * - ID pool proofs
     - The read and write ID pools are proved at four and two IDs, not at 48
       and 16. The read progress bound holds only with watchdog epochs at
       least 16 cycles apart, and a steady stream of B responses on other IDs
       can delay the report of a write time-out without bound.
