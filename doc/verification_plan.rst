=================
Verification Plan
=================

1 Testbench
===========

The top-level testbench is a C++ Verilator harness around ``ncv_top``
(``dv/harness/``). The wrapper ``ncv_tb`` flattens the port structs, and the
harness drives every port in every cycle. Each test is a C++ function with a
fixed seed and is selected with ``+test=NAME +seed=S``.

The harness contains the following models.

.. list-table:: Harness models
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Behaviour
   * - Host
     - Dispatches a program with random gaps, takes completions with random
       ready, commits in the completion cycle or up to eight cycles later,
       opens branch tags, dispatches wrong-path instructions, kills by tag or
       kill-all, and restarts from vstart after a trap. A dispatch that still
       waits after a kill-all or a trap commit is withdrawn.
   * - AXI memory
     - Random latency (10 to 60 cycles by default), AR, AW and W backpressure,
       responses reordered across IDs, SLVERR and DECERR blocks, lost read
       responses that answer late. A fixed mode gives 40 cycles and no
       backpressure for the targets.
   * - MMU
     - Page table with 4 KiB, 2 MiB and 1 GiB pages, random latency, page
       faults, access faults, permission faults and random TLB flushes.
   * - APB
     - Complete two-cycle transfers for the RAS registers.
   * - VPI probes
     - Read and flip bits of the register file macros (``mem`` of every
       ``fakeregfile_32x46``) and read the issue selection events
       (``select_valid``, ``select_rob_id`` of ``ncv_top``).

Expected values come from the transaction-level reference model
(``dv/model/``), written from the RISC-V V extension 1.0 and the interface
description. The host executes each instruction in the model when it commits
it and compares exception, cause, vstart, trimmed vl, fflags, vxsat and the
scalar result. At the end of a test the registers are stored to memory (or
read through ``vmv.x.s``) and every byte of bus memory is compared with the
model's memory. Every committed store byte must reach AXI in program order for
its address. The model itself is checked against Spike traces of the kernels
in ``dv/tests/cases/`` and against softfloatpy for FP operand sweeps.

Instructions that the interface lists as not built are kept in one table
(``dv/model/ncv_unbuilt.h``). When the harness runs the model, these
complete with cause 2 and vstart 0. The Spike comparison runs the model
without the table.

Every test ends with a failure when 20,000 cycles pass without a completion or
a commit, or after 200,000 cycles. RTL assertions stay enabled and stop the
simulation.

2 Running the tests
===================

``make test`` builds the model, the simulator and the unit tests, then runs
``dv/run_tests.py`` over ``dv/tests/tests.tsv``. The runner prints one line per
test and closes with ``N passed, M failed``. A failing test that is listed in
the failing-tests table of ``doc/known_issues.rst`` is counted as failed but
does not fail the build. Any other failure, build error, crash or time-out
fails the build.

3 Tests
=======

The following table lists the top-level tests and what each one checks.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Content
   * - ``model_selftest``
     - Model against hand-computed results, legality rules, the not-built
       table and the frm rule
   * - ``model_fp_sweep``
     - Model FP arithmetic against softfloatpy over 20,000 operand sets
   * - ``model_vs_spike``
     - Model against the Spike commit log of every kernel
   * - ``reset_apb``
     - RAS reset values from an APB access in the first cycle after reset,
       read-back, PSLVERR on an unmapped offset
   * - ``illegal``
     - Illegal encodings complete with cause 2 and vstart 0, including a
       reserved frm on ``vfmv.f.s`` and on a compare at vl = 0
   * - ``vadd_single``, ``vle64_single``, ``copy_m8``
     - Single instructions end to end
   * - ``vl_zero_vstart``
     - vl = 0 and vstart >= vl for arithmetic, scalar moves, mask operations,
       loads and stores to an unmapped page
   * - ``random_int``, ``random_alu``, ``random_perm``
     - Random integer, fixed-point, mask and permutation instructions at
       every SEW and LMUL, with some illegal encodings and random vstart
   * - ``random_fp``
     - Random FP instructions at SEW 32 and 64 with rounding modes 0 to 4
   * - ``random_mem``
     - Random loads and stores of every form with page faults, write-protected
       pages and TLB flushes
   * - ``random_spec``
     - ``random_mem`` with branches, wrong-path instructions, kills and
       kill-all
   * - ``fault_first``
     - Fault-only-first load faulting at a later element and at element 0
   * - ``axi_errors``
     - SLVERR and DECERR on load beats
   * - ``policy_lmul8``
     - Tail and mask policies at LMUL 8, indexed accesses with index EMUL
       1/8 to 1/2
   * - ``scatter_repeat``
     - Ordered scatters with repeated addresses
   * - ``watchdog``
     - Lost read response, time-out, quarantine, late response and interrupt
   * - ``kill_gather``
     - Kill while an indexed load has returned part of its data
   * - ``reset_traffic``
     - Unit and interconnect reset with reads in flight, then a unit reset
       alone
   * - ``secded_single``
     - Single-bit flip in a register file word, corrected on its one read,
       counted once as ``VRF_CE`` and logged with register, beat and lane
   * - ``secded_double``
     - Double-bit flip in a source of a ``vadd.vv`` that chains on a
       ``vmul.vv`` at LMUL 8, as described in section 4
   * - ``spike_*``
     - The eight kernels, each replayed from its Spike trace and compared
       with the trace
   * - ``bw_vle64``, ``bw_vse64``, ``fma_chain``, ``gather``,
       ``kill_latency``
     - Targets of section 5

4 Cover points
==============

The following table lists the corner cases that the requirements name and the
test that covers each one.

.. list-table:: Corner-case cover points
   :header-rows: 1
   :widths: 40 20 40

   * - Cover point
     - Test
     - Status
   * - Fault on element 0 of a fault-only-first load (trap, vstart 0)
     - ``fault_first``
     - Not reached, because fault-only-first loads are not built. The test
       is unit-stride, because the V extension has no fault-only-first
       gather.
   * - Fault on a later element of a fault-only-first load (vl trimmed)
     - ``fault_first``
     - Not reached, as above
   * - Kill while a gather is half returned
     - ``kill_gather``
     - Not reached, because indexed loads are not built. The test fails
       until they are.
   * - vl = 0
     - ``vl_zero_vstart``
     - Covered
   * - vstart >= vl
     - ``vl_zero_vstart``
     - Covered
   * - Ordered scatter with repeated addresses
     - ``scatter_repeat``
     - Not reached, because indexed stores are not built
   * - Double-bit error in a source of a chained instruction
     - ``secded_double``
     - Covered. The test checks from the selection events that the consumer
       leaves its queue before its producer completes.
   * - Tail and mask policies at LMUL 8
     - ``policy_lmul8``
     - Covered
   * - Fractional-EMUL indices
     - ``policy_lmul8``
     - Not reached, because indexed accesses are not built

In ``secded_double``, v0, v8 and v16 (LMUL 8) are filled with ``vmv.v.x``.
The word holding the v16 pattern is located in the macros by its content, and
two of its 72 bits are inverted. Then ``vmul.vv v24, v8, v0`` and ``vadd.vv
v0, v24, v16`` are dispatched. The vadd must complete with a hardware error
(cause 19), ``VRF_UE`` must count exactly one event, and the log must hold
class 1 and the flipped word's register, beat and lane. The vmul result and
the instructions after the trap are compared with the model. The vstart of
the hardware-error completion is not checked, because the interface defines
it only for memory elements.

5 Targets
=========

The targets are measured against the fixed memory mode (40 cycles from AR or AW
handshake to the first R beat or B, no backpressure), with the host committing
in the completion cycle. The following table gives the definition of each
figure and its result from ``make test``.

.. list-table:: Targets
   :header-rows: 1
   :widths: 18 42 14 26

   * - Test
     - Figure
     - Target
     - Result
   * - ``bw_vle64``
     - 32 ``vle64.v`` at LMUL 8 over 16 KiB, from the first dispatch to the
       VRF write of the last loaded word, in bytes per cycle over 32
     - >= 90 %
     - 88.3 % (580 cycles), not met
   * - ``bw_vse64``
     - 32 ``vse64.v`` at LMUL 8 over 16 KiB, from the first dispatch to the
       last accepted W beat
     - >= 90 %
     - 94.3 % (543 cycles), met
   * - ``kill_latency``
     - Cycles from the kill cycle to the cycle in which the first
       correct-path instruction is selected from its queue, with 48 reads
       outstanding from 24 wrong-path loads
     - <= 6
     - Not measured, an RTL assertion stops the run first
   * - ``fma_chain``
     - 40 dependent ``vfmacc.vv`` at SEW 64 and LMUL 8, from the first
       dispatch to the VRF write of the last result word
     - >= 90 %
     - 78.5 % (815 cycles), not met
   * - ``gather``
     - ``vluxei64.v`` at SEW 64 and LMUL 8, indices uniform over 1 MiB, TLB
       hits, in elements per cycle to the VRF write of the last word
     - >= 0.75
     - Not measured, because indexed loads are not built

The VRF write of a loaded word is taken as the edge before the first cycle in
which the word appears in a macro. Every 8-byte word of the stream is random,
so its first appearance identifies it.

6 Not covered
=============

The following are not covered by any top-level test.

* Single-bit and double-bit errors in the load and store buffers are not
  injected, because the buffers are not reached by the VPI probes.
* A double-bit error in an address, index or mask source of a memory access
  (cause 19 on the element) has no test.
* Reserved frm with ``random_fp`` is not drawn. Only the directed cases of
  ``illegal`` cover it.
* The unordered FP sums (``vfredusum``, ``vfwredusum``) are not executed by the
  model beyond the not-built rule, because their addition order is not
  stated.
* A kill-all while a dispatch waits, after which the host withdraws it, is
  drawn by ``random_spec`` but was not hit with its two seeds.
* Line, branch and cover-point coverage is not yet collected.
