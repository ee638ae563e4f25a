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
     - Indexed and segment accesses complete with cause 2 (not built).
   * - ``random_mem_s2``
     - As random_mem_s1.
   * - ``random_mem_s3``
     - As random_mem_s1.
   * - ``fault_first``
     - The segment forms (vlseg3e16ff.v, vlseg2e64ff.v) complete with cause 2
       (not built).
   * - ``policy_lmul8``
     - Indexed loads and stores complete with cause 2 (not built).
   * - ``scatter_repeat``
     - Ordered indexed stores complete with cause 2 (not built).
   * - ``kill_gather``
     - Indexed loads complete with cause 2 (not built), so no gather is in
       flight at the kill.
   * - ``mem_indexed_s1``
     - Indexed loads and stores complete with cause 2 (not built).
   * - ``mem_indexed_s2``
     - As mem_indexed_s1.
   * - ``mem_segment_s1``
     - Segment loads and stores complete with cause 2 (not built).
   * - ``mem_segment_s2``
     - As mem_segment_s1.
   * - ``mem_faults``
     - Indexed and segment accesses complete with cause 2 (not built). The
       strided cases trap at their element and restart.
   * - ``poison_index``
     - Indexed loads and stores complete with cause 2 (not built), so the
       poisoned index word is never used as an address.
   * - ``reads_outstanding``
     - A stream of vle64.v at LMUL 2 keeps at most 15 reads outstanding (one
       128-byte read per load, with the free physical registers limiting the
       loads in flight), and vluxei64.v completes with cause 2 (not built).
   * - ``spike_gather_sum``
     - vluxei64.v completes with cause 2 (not built) where Spike executes it.
   * - ``spike_segment``
     - Unit-stride, strided and indexed segment accesses complete with cause 2
       (not built) where Spike executes them.
   * - ``gather``
     - vluxei64.v completes with cause 2 (not built), so the probe gather
       fails and nothing is measured.
   * - ``secded_fma``
     - A vfmacc.vv that reads a poisoned word of vs2 completes with cause 19
       and vstart set to an element of that word (13 with seed 1), where the
       interface requires vstart 0 for a hardware error outside memory.
       Integer consumers and the reductions report vstart 0.

2 Features not yet verified
===========================

Every memory test fails while a form it aims at completes with cause 2 as
not built, so the tests of section 1 report the missing forms rather than
pass on a trap. The reference model executes every form, and
``model_vs_spike`` checks it against Spike on gather, strided, segment
(unit-stride, strided and indexed) and fault-only-first kernels. The plusarg
``+model_full`` runs a test against that full execution. The unit does not
yet execute indexed or segment forms, so their address, ordering, coalescing
and fault paths are checked in the address unit's own testbench and in the
model only.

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
   * - Indexed and segment accesses
     - Indexed loads and stores (ordered and unordered) and segment accesses
       of every kind, including segment fault-only-first loads, raise
       cause 2. The address unit generates their requests, but the memory
       unit has no return side for them yet (per-element row and offset,
       shared pieces, field-wise write-back).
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
     - 78.5 %
     - Misses 90 % of four FP64 FMAs per cycle (``make test``,
       ``fma_chain``).
   * - Kill to next issue
     - 3 cycles
     - Meets 6 cycles with 48 reads outstanding from 24 vle64.v that each
       cross a 128-byte boundary (``make test``, ``kill_latency``).
   * - 48 reads outstanding
     - 15
     - Misses 48 for a stream of vle64.v at LMUL 2, and the one-gather figure
       is not measured (``make test``, ``reads_outstanding``).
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
