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
       opens branch tags, dispatches wrong-path instructions, resolves, kills
       by tag or kill-all, and restarts from vstart after a trap. One resolve
       and one kill can fall in a cycle together with a commit, the commit
       of a resolved tag's opener and a trap commit included. Half of the
       resolves and trap commits wait up to eight cycles for a kill, or for
       the opener to reach the head, so that such cycles are frequent. A
       kill-all is not drawn while the unit would take a waiting dispatch,
       and the host may restart with the oldest discarded instruction in
       the kill-all cycle itself. A dispatch that still waits after a
       kill-all or a trap commit is withdrawn. After the page or access
       fault of an instruction that a test names, the host goes on with the
       next instruction instead of restarting, so the state that the trap
       left can be stored and compared.
   * - AXI memory
     - Random latency (10 to 60 cycles by default), AR, AW and W backpressure,
       responses reordered across IDs, SLVERR and DECERR blocks, lost read
       responses that answer late, and a withheld B response that holds
       every later response on its ID until the test releases it. A fixed
       mode gives 40 cycles and no backpressure for the targets. By
       default W beats are taken before, with or after their AW.
       ``+w_after_aw`` holds back a W beat while no accepted AW waits for
       it. ``+w_hold=N`` takes the beats of each burst only from 1 to N + 1
       cycles after the handshake of its own AW and holds AWREADY low for 0
       to N cycles after every AW handshake, so W waits behind its AW and AW
       waits while W is offered. Both delays are drawn from the test seed.
       ``+read_latency=MIN:MAX`` answers every read MIN to MAX cycles after
       its AR, drawn per read, in place of the latency that the test chose.
       Directed tests can also hold chosen reads (by address or ARID, or
       after the first beats of a burst) while the others keep their
       latency, hold and release B responses one at a time per ID, hold
       ARREADY or AWREADY low while W beats are still taken ahead of their
       AW, and apply write data at the B handshake. A released response
       stays valid through a unit-only reset, because the interconnect is
       not reset with the unit.
   * - MMU
     - Page table with 4 KiB, 2 MiB and 1 GiB pages, random latency, page
       faults, access faults, permission faults and random TLB flushes.
   * - APB
     - Complete two-cycle transfers for the RAS registers.
   * - VPI probes
     - Read and flip bits of the register file macros (``mem`` of every
       ``fakeregfile_32x46``), flip bits of the load and store buffer macros
       right after a row is written, watching the write and read ports of
       each macro, and read the issue selection events (``select_valid``,
       ``select_rob_id`` of ``ncv_top``).

A run under ``+w_hold`` prints the cycles in which the hold alone kept an
offered W beat or AW waiting. In the rows of ``dv/tests/tests.tsv`` that use
it (``python3 dv/run_tests.py --only w_hold`` on commit e9315d9) W was held
in 72 (``lost_write_w_hold``) to 12,836 cycles (``strided_store_long_w_hold``)
and AW in 118 to 13,086 cycles. ``mem_strided_w_hold_zero_s4`` holds W in
17 cycles and AW in none, because the unit seldom offers a W beat in the
cycle of its AW handshake or earlier.

Seeds 900 to 959 of nine tests were run with ``+w_hold=8`` and without it on
commit 7aa7ff9, with the seed arguments of ``doc/known_issues.rst`` section
2. Every run passed and every run under the option ended on another cycle.
Part of each change comes from the delays drawn at every AW, which shift the
random stream of the rest of the run. The following table gives the change
in run length.

.. list-table:: Run length under ``+w_hold=8``, seeds 900 to 959
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Test
     - Runs on another cycle
     - Mean change
     - Smallest change
     - Largest change
   * - ``mem_strided``
     - 60 of 60
     - +21.3 %
     - +5.5 %
     - +44.9 %
   * - ``mem_segment``
     - 60 of 60
     - +7.1 %
     - +0.7 %
     - +22.0 %
   * - ``mem_indexed``
     - 60 of 60
     - +36.5 %
     - +19.5 %
     - +55.8 %
   * - ``mem_backpressure``
     - 60 of 60
     - +2.0 %
     - -5.4 %
     - +10.0 %
   * - ``stride_x0``
     - 60 of 60
     - +2.1 %
     - +0.6 %
     - +5.9 %
   * - ``strided_store_long``
     - 60 of 60
     - +33.2 %
     - +31.3 %
     - +35.0 %
   * - ``store_load_order``
     - 60 of 60
     - +7.9 %
     - +4.5 %
     - +10.0 %
   * - ``lost_write``
     - 60 of 60
     - +7.6 %
     - -1.2 %
     - +15.2 %
   * - ``lost_write_chained``
     - 60 of 60
     - +6.7 %
     - -0.2 %
     - +16.3 %

The host applies the operations of one cycle in the order of sections 5.3
and 12 of the interface specification. The completion is taken first, then
the resolve, the commit and the kill, and the instruction dispatched in the
kill cycle survives it.
An instruction dispatched in the cycle of a trap commit is discarded. A
completion offered for an instruction that the kill of its cycle discards is
an error.

Expected values come from the transaction-level reference model
(``dv/model/``), written from the RISC-V V extension 1.0 and the interface
description. The host executes each instruction in the model when it commits
it and compares exception, cause, vstart, trimmed vl, fflags, vxsat, hardware
error and the scalar result. At the end of a test the registers are stored to
memory (or read through ``vmv.x.s``) and every byte of bus memory is compared
with the model's memory. Every committed store byte must reach AXI in program
order for its address. A strided store through x0 whose segment lies inside
one 32-byte block must write each of its bytes once, with the value of any of
its active elements, because section 8.2 of the interface specification
accesses those elements as one beat. The model itself is checked against Spike traces of
the kernels in ``dv/tests/cases/`` and against softfloatpy for FP operand
sweeps.

Every completion, wrong-path ones included, is also checked against the
field rules of the completion payload as it is taken. The following table
lists them.

.. list-table:: Completion field rules
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Rule
   * - ``rob_idx``
     - Entry of the oldest unreported surviving instruction, in rename order
       modulo 32, continuing from the oldest discarded entry after a kill
   * - ``exc``, ``cause``
     - Cause is one of 2, 5, 7, 13, 15 and 19. Causes 5 and 13 only on a
       load, 7 and 15 only on a store.
   * - ``hw_err``
     - Set exactly when ``exc`` is set with cause 19
   * - ``vstart``
     - 0 without an exception, for cause 2 and for a hardware error of an
       instruction that is not a load or store. For a fault of a load or
       store, at or above the dispatched vstart.
   * - ``vl_trim``, ``vl``
     - Only on a fault-only-first load, never with ``exc`` or ``hw_err``, and
       with a new vl from 1 to the dispatched vl minus 1

A test names the instructions that must complete with a hardware error. Where
the poisoned word is an address, index or data word of a memory access, the
model faults that element with cause 19 and the whole completion is compared.
For the data word of a store, the model reports an address fault at the same
element in place of the hardware error, and ``hw_err`` is then expected clear.
Where it is a source of any other instruction, the destination is poisoned,
so its value, fflags, vxsat and scalar are not compared. The interface does
not define them for that case.

The memory tests count the committed accesses of each form and fail when a
form they aim at was never committed.

By default a test fails when 20,000 cycles pass without a completion or a
commit, or after 200,000 cycles. Tests with long programs raise these bounds,
as the following table gives. RTL assertions stay enabled and stop the
simulation.

.. list-table:: Raised cycle bounds
   :header-rows: 1
   :widths: 60 20 20

   * - Tests
     - Cycle limit
     - Stall bound
   * - The four ``mem_matrix`` tests, ``reset_traffic_stores``,
       ``mem_faults_forms``, ``store_load_order``, ``gather_index_widths``,
       ``store_index_matrix``, ``segment_fault_partway``
     - 2,000,000
     - 20,000
   * - ``mem_backpressure``
     - 2,000,000
     - 60,000
   * - ``fault_first_gather``
     - 1,000,000
     - 20,000

The register ownership checker ``ncv_reg_owner_check`` is bound into
``ncv_top`` by ``ncv_tb``, so it runs in every top-level test. It reads the
rename maps, the checkpoints and both free lists of ``ncv_rename`` and the
window and destination entries of ``ncv_rob``, and counts in each cycle how
often every physical register is held. The registers awaiting release are
taken from the ROB, as the old registers of every entry from the commit on its
way to the tail, and not from rename. The following table lists its
assertions.

.. list-table:: Ownership checker assertions
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Holds when
   * - ``a_retire_owned``
     - every register is held exactly once by the retirement map and the rows
       between the commit head and the tail of its free list
   * - ``a_spec_owned``
     - every register is held exactly once by the speculative map, the rows
       between the head and the tail and the old registers of the entries
       awaiting release
   * - ``a_ckpt_owned``
     - every register is held exactly once by an open checkpoint's map, the
       rows from its saved heads to the tails and the old registers of the
       entries older than its opener
   * - ``a_ckpt_in_queue``
     - the opener of every open checkpoint awaits release
   * - ``a_queue_bounded``
     - at most 32 entries await release

After a trap commit or a kill-all the ROB is empty in the cycle of the flush
broadcast, while rename copies its retirement map only at the end of that
cycle. ``a_spec_owned`` and ``a_ckpt_owned`` are therefore not checked in that
cycle, and ``a_retire_owned`` is.

The checker was shown to fail on a scratch copy of ``ncv_tb`` that changes
one of its inputs, in runs recorded at commit f8b7d2a and not repeated
since. With one bit of the old register of ROB entry 0 inverted,
``random_spec`` seed 1 stops on ``a_spec_owned``. With the commit broadcast
withheld from the checker it stops on ``a_spec_owned`` too, and with the saved
even head of checkpoint 0 moved by one row it stops on ``a_ckpt_owned``. The
unchanged copy passes the same test.

2 Running the tests
===================

``make test`` builds the model and runs ``dv/run_tests.py``. The runner
builds the simulator, runs every row of ``dv/tests/tests.tsv`` and then the
unit tests of section 3.1, each of which builds its own testbench. It prints
one line per test and closes with ``N passed, M failed``. A failing test that
is listed in the failing-tests table of ``doc/known_issues.rst`` is counted
as failed but does not fail the build. Any other failure, build error,
crash or time-out fails the build. A single test is run with
``python3 dv/run_tests.py --only REGEX --no-build`` after ``make sim``.

``bash .ci/run`` on a clean clone of commit a5a0f1b, with an empty HOME,
passed in 118 minutes 19 seconds on a machine that was also running the
synthesis of every unit for the whole run (a load of about 3 on two cores).
The same run took 48 minutes on commit 7525467 with a synthesis in its
first ten minutes only. The parts took the times below, read from the
run's log and the time stamps of its build folders.

.. list-table:: CI run time on commit a5a0f1b
   :header-rows: 1
   :widths: 40 20 40

   * - Part
     - Time
     - Note
   * - Package check and ``make venv``
     - under 1 min
     -
   * - ``make lint``
     - 2 min
     -
   * - ``make test``
     - 34 min
     - 209 passed, ``reads_outstanding`` failed as listed
   * - ``make elab``
     - under 1 min
     -
   * - ``make formal FORMAL_JOBS=4``
     - 5 min
     - 19 of 19 passed, 267 s of proofs
   * - ``make mutants MUTANT_JOBS=6``
     - 77 min
     - 4,595 s, 64 of 65 killed, row 25 waived

3 Tests
=======

The following table lists every test of ``dv/tests/tests.tsv`` and what it
checks. Rows that differ only in the seed or the plusargs share a line.

.. list-table:: Tests
   :header-rows: 1
   :widths: 28 72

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
   * - ``vadd_single``
     - One ``vadd.vv`` end to end
   * - ``vle64_single``
     - One ``vle64.v`` end to end
   * - ``copy_m8``
     - Four ``vle64.v`` and ``vse64.v`` pairs at LMUL 8
   * - ``vl_zero_vstart``
     - vl = 0 and vstart >= vl for arithmetic, scalar moves, mask operations,
       loads and stores to an unmapped page
   * - ``random_int_s1``, ``random_int_s2``
     - 300 random integer, fixed-point, mask and permutation instructions at
       every SEW and LMUL, with some illegal encodings and random vstart
   * - ``random_alu_s1``, ``random_alu_s2``
     - As ``random_int_s1`` without the permutation instructions
   * - ``random_perm_s1``
     - 200 random permutation instructions, otherwise as ``random_int_s1``
   * - ``random_fp_s1``
     - 300 random FP instructions at SEW 32 and 64 with rounding modes 0 to 4
   * - ``random_mem_s1``, ``random_mem_s2``, ``random_mem_s3``,
       ``random_mem_s21``, ``random_mem_s25``, ``random_mem_s29``,
       ``random_mem_s38``, ``random_mem_s42``, ``random_mem_s43``,
       ``random_mem_s48``, ``random_mem_s50``, ``random_mem_s58``,
       ``random_mem_s59``, ``random_mem_s94``, ``random_mem_s113``,
       ``random_mem_s123``
     - Random loads and stores of every form with page faults,
       write-protected pages and TLB flushes, each form executed at least once
   * - ``random_spec_s1``, ``random_spec_s2``, ``random_spec_s17``,
       ``random_spec_s22``, ``random_spec_s42``, ``random_spec_s47``,
       ``random_spec_s91``, ``random_spec_s93``, ``random_spec_s111``,
       ``random_spec_s113``, ``random_spec_s117``, ``random_spec_s200``,
       ``random_spec_s209``, ``random_spec_s217``, ``random_spec_s255``,
       ``random_spec_s316``
     - Random loads, stores and integer instructions with branches,
       wrong-path instructions, kills and kill-all
   * - ``fault_first``
     - Fault-only-first loads, unit-stride and segment, faulting at a later
       element (vl trimmed, old values kept) and at element 0 (trap)
   * - ``axi_errors``
     - SLVERR and DECERR on load beats, precise at the element
   * - ``policy_lmul8``
     - Every tail and mask policy at LMUL 8, and indexed accesses with index
       EMUL 1/8 to 1/2
   * - ``scatter_repeat``
     - Ordered scatter with repeated addresses, written in element order
   * - ``watchdog``
     - Lost read response, time-out fault, quarantine, late response and
       interrupt, with a limit of 512 cycles, about twice the longest time
       that the harness can take to answer the other reads
   * - ``kill_gather``
     - Kill while an indexed load has returned part of its data, then the
       same region read on the correct path
   * - ``commit_resolve_kill_s1``, ``commit_resolve_kill_s2``
     - Each of the 20 legal cycles with two or more of commit, resolve,
       kill and kill-all (interface section 5.3) driven twice on a window
       of its own, with wrong-path instructions behind every killed tag.
       The harness names the cycle it drove, and the test fails unless it
       is the one intended. Results are compared with the model and through
       a final register dump.
   * - ``reset_traffic``
     - Unit and interconnect reset with reads in flight, then a unit reset
       alone once memory is idle, with predicted and mispredicted branches
   * - ``spike_unit_stride_add``, ``spike_daxpy``, ``spike_gather_sum``,
       ``spike_transpose``, ``spike_segment``, ``spike_compress``,
       ``spike_reductions``, ``spike_strlen``
     - The kernel of the same name replayed from its Spike trace and compared
       with the trace. ``kernel_scatter_segment`` has no row of its own and is
       checked only against the model in ``model_vs_spike``.
   * - ``bw_vle64``, ``bw_vse64``, ``fma_chain``, ``gather``,
       ``kill_latency``, ``reads_outstanding``
     - Targets of section 5
   * - ``secded_single``
     - Single-bit flip in a register file word, corrected on its one read,
       counted once as ``VRF_CE`` and logged with register, beat and lane
   * - ``secded_double``
     - Double-bit flip in a source of a ``vadd.vv`` that chains on a
       ``vmul.vv`` at LMUL 8, as described in section 4
   * - ``secded_fma``
     - Double-bit flip in a multiplicand of a ``vfmacc.vv`` that chains on a
       ``vfmul.vv``
   * - ``secded_reduction``
     - Double-bit flip in the LMUL 8 source of ``vredsum.vs`` and
       ``vwredsum.vs``
   * - ``secded_fp_reduction``
     - Double-bit flip in the LMUL 8 source of every FP reduction
   * - ``secded_fp_reduction_sources``
     - Poison in vs1[0] and in a mask word gives the hardware error, poison in
       an inactive or tail element of vs2 does not
   * - ``ras_collisions``
     - Corrected and uncorrectable lanes in one beat, and more than seven
       errors of one class in one cycle from the four banks
   * - ``fp_special_s1``, ``fp_special_s2``, ``fp_special_s5``
     - Every FP convert, square root, reciprocal and square-root estimates,
       class, divides, ``vfmerge``, FP scalar moves and slides, and ordered
       and unordered sums, on zeros, infinities, NaNs, subnormals, ties and
       integer limits in all five rounding modes
   * - ``store_load_order_s1``
     - 288 cases of an older store (unit-stride segment, indexed segment,
       strided, unit-stride) followed by an overlapping younger load of
       another form, with 0 to 6 instructions between, slow writes and fast
       reads, every destination checked
   * - ``gather_index_widths_s1``
     - 200 plain and segment gathers, ordered and unordered, with index
       widths mostly wider than SEW at every LMUL, half of them masked
   * - ``int_extend_s1``
     - ``vzext`` and ``vsext`` by 2, 4 and 8 at every SEW and LMUL with
       overlapping registers, and ``vmsbf``, ``vmsof``, ``vmsif``, ``viota``
       and ``vid``
   * - ``ras_log``
     - Misaligned register accesses, ``LOG_ADDR_HI`` and a saturated
       ``WR_ERR`` counter after a store answered with SLVERR above 4 GiB
   * - ``r2_kill_producer``
     - Wrong-path multiply, divide, FP divide and load at LMUL 8 killed in
       flight while a correct-path load and a chained add take their
       registers, with every later register file write checked
   * - ``r2_report_last_write``
     - No completion before the last register file write of loads, divides,
       square roots and an FMA chained on a divide
   * - ``r3_mixed_lmul``
     - A consumer of a group with one register produced by a slow instruction
       is not selected before that producer
   * - ``random_fp_reduction_s1``, ``random_fp_reduction_s2``
     - Every FP reduction at SEW 32 and 64, every legal LMUL, masked and
       unmasked and under every rounding mode, between FP arithmetic on
       special values
   * - ``random_fp_reduction_spec_s1``
     - ``random_fp_reduction_s1`` with branches and wrong-path FP reductions
       and arithmetic
   * - ``random_fp_reduction_kill_all_s2``,
       ``random_fp_reduction_kill_all_s204``
     - ``random_fp_reduction_spec_s1`` with kill-all at random cycles
   * - ``mem_strided_s1``, ``mem_strided_s2``
     - Strided loads and stores at every EEW and LMUL with zero, negative, odd
       and page-crossing strides (``mem_strided_s2`` with ``+w_after_aw``)
   * - ``mem_indexed_s1``, ``mem_indexed_s2``
     - Ordered and unordered gathers and scatters for every index EEW and
       SEW, fractional index EMUL included
   * - ``mem_segment_s1``, ``mem_segment_s2``
     - Unit-stride, strided and indexed segment accesses with two to eight
       fields
   * - ``mem_faults``
     - Page faults, access faults, SLVERR and DECERR at element 0 and at a
       later element of each form, each restarted from vstart
   * - ``poison_index``, ``poison_index_s245``
     - Poisoned index word of a gather and an ordered scatter (cause 19 at
       the element, nothing sent for it)
   * - ``poison_store``
     - Poisoned data word of a ``vse64.v`` (cause 19 at the element, only the
       elements below written)
   * - ``mem_matrix_strided_s1``
     - Strided loads and stores at every EEW and every LMUL, each point
       twice, masked, once tail-undisturbed and once tail-agnostic, with the
       mask policy alternating so that all four policy pairs are drawn
   * - ``mem_matrix_indexed_s1``
     - As ``mem_matrix_strided_s1`` for ordered and unordered gathers and
       scatters at every index EEW and every LMUL
   * - ``mem_matrix_segment_s1``, ``mem_matrix_segment_s2``,
       ``mem_matrix_segment_s3``, ``mem_matrix_segment_s8``,
       ``mem_matrix_segment_s48``
     - As ``mem_matrix_strided_s1`` for unit-stride and strided segment
       loads and stores, with a random legal field count at each point
   * - ``mem_matrix_segment_indexed_s1``
     - As ``mem_matrix_segment_s1`` for ordered and unordered indexed segment
       loads and stores
   * - ``mem_backpressure_s1``, ``mem_backpressure_s2``,
       ``mem_backpressure_s4``, ``mem_backpressure_s54``,
       ``mem_backpressure_s63``, ``mem_backpressure_waw_s21``,
       ``mem_backpressure_waw_s48``, ``mem_backpressure_waw_s63``,
       ``mem_backpressure_waw_s610``
     - Every load and store form, six times each, with AR, AW and W ready one
       cycle in four, R and B idle six cycles in ten, latency 1 to 300
       cycles, a slow MMU, TLB flushes, two faulting pages and two read error
       blocks (``mem_backpressure_s2`` and the ``waw`` rows with
       ``+w_after_aw``)
   * - ``mem_faults_forms``
     - Page fault, access fault, SLVERR and DECERR at element 0 and at a
       later element of an ordered gather, an unordered scatter, strided and
       indexed segment loads and stores, a ``vle32.v`` and ``vse32.v`` element
       across a page boundary, a segment whose later field faults, and a
       strided access whose faulting element is masked off, on shuffled
       physical pages, each restarted from vstart and compared with the run
       without faults
   * - ``fault_first_gather``
     - Fault-only-first loads with SLVERR, DECERR and a page-straddling
       element, a segment form, and masked-off elements before the fault,
       beside gathers with a fault at the same elements
   * - ``reset_traffic_stores``, ``reset_traffic_stores_s4``,
       ``reset_traffic_stores_s9``, ``reset_traffic_stores_s27``,
       ``reset_traffic_stores_s48``, ``reset_traffic_stores_s49``,
       ``reset_traffic_stores_s51``, ``reset_traffic_stores_s62``,
       ``reset_traffic_stores_s68``, ``reset_traffic_stores_s70``,
       ``reset_traffic_stores_s90``, ``reset_traffic_stores_s93``,
       ``reset_traffic_stores_s94``, ``reset_traffic_stores_s108``
     - Unit and interconnect reset while stores of every form wait for
       commit and loads of every form have reads outstanding, then an APB
       access in the first cycle and a checked run of every form with
       predicted and mispredicted branches. The loads of the held round read
       the 1 GiB page and its stores the 4 KiB pages, so no load waits for
       a store that cannot commit.
   * - ``poison_store_forms``
     - Poisoned data words read by a strided store, an unordered scatter and
       a unit-stride segment store (cause 19 at the element or segment)
   * - ``ldb_single``
     - Single-bit flip in one load buffer word of ``vle64.v``, corrected in
       the register, counted once as ``LDB_CE`` and logged with its row and
       lane
   * - ``ldb_double``, ``ldb_double_first``
     - Double-bit flip in one load buffer word of ``vle64.v`` and of
       ``vle64ff.v`` past element 0: cause 19 at the element and no trim,
       the destination written whole with that word poisoned, one
       ``LDB_UE`` logged with row and lane
   * - ``ldb_two_classes``
     - A corrected and an uncorrectable word in one load beat: both classes
       counted, ``LDB_UE`` logged at the uncorrectable lane, OVERFLOW set,
       the destination written as in ``ldb_double``
   * - ``ldb_double_unused``
     - Double-bit flip in a load buffer word that no active element takes a
       byte of (past vl in the beat of a ``vle64.v``, an inactive element of
       a masked ``vle64.v``): one ``LDB_UE``, no trap and no poison. In a
       masked ``vle32.v``, a word with its low element inactive and its high
       element active traps at the high element and poisons the word.
   * - ``stb_single``
     - Single-bit flip in one store buffer word of ``vse64.v``, corrected in
       memory, counted once as ``STB_CE`` and logged with its row and lane
   * - ``stb_double``
     - Double-bit flip in one store buffer word of ``vse64.v``: the store
       completes normally, its W beat for that block carries no strobe, one
       ``STB_UE`` logged with row and lane
   * - ``buffer_collisions``
     - Five corrected words read by one misaligned ``vle32.v`` beat (the word
       read by two beats counted once), eight corrected words in the two rows
       of one misaligned ``vle64.v`` beat counted in one event, and a
       corrected and an uncorrectable word in one store beat
   * - ``stride_x0``, ``stride_x0_s2``
     - Strided loads and stores with rs2 = x0 and with x11 = 0 at every EEW,
       masked, with vstart, segments and segments across a block, compared
       with the model, and the R or W beats counted against section 8.2 of
       the interface specification (``stride_x0_s2`` with ``+w_after_aw``)
   * - ``fault_first_trim``, ``fault_first_trim_s2``
     - About 50 fault-only-first loads per seed at every EEW, with a page
       fault, an access fault, SLVERR or DECERR, or an element across the
       page at element 1 to 511, masked and segment forms, and vl ending at
       the fault. The reported vl is compared with the model and with the
       position of the fault, and every destination is stored and compared.
   * - ``lost_write``
     - A ``vse64.v`` whose B response is withheld, at a watchdog limit of 16
       ticks, followed by a ``vle64.v`` of its block and a store that
       writes the block again. The time-out must raise the interrupt no
       earlier than one limit after the store's commit and no later than two
       limits after its AW plus the BREADY hold of the interface
       specification (section 8.3) and the event delay of the RAS block. It
       must count one ``WR_TIMEOUT``, log the AWID and the AW address and
       leave one ID quarantined with memory idle high.
       The load must not read the block before the time-out and is compared
       with the model, and no later write may use the quarantined ID. The
       released B must count one ``LATE_RSP`` and free the ID, and 24 stores
       follow.
   * - ``lost_write_chained``
     - As ``lost_write``, with a store that overlaps the first one right
       behind it. Its write must take the same AWID and waits behind the
       withheld response. Exactly one ``WR_TIMEOUT`` must be counted,
       because an expired write ID counts once however many writes it owes
       (RAS registers specification, section 4), and both late B responses
       must count as ``LATE_RSP``.
   * - ``poison_mask``
     - Double-bit flip in one word of v0 under masked ``vle8.v``,
       ``vse8.v``, ``vlse8.v``, ``vsse8.v`` and ``vle16.v``: cause 19 at the
       lowest element of the word at or above vstart, whatever its mask bit
       held, the elements from there on neither loaded nor stored, and no
       trap for accesses that end below the word or start above it. The
       model's copy of the mask bit at each expected fault is set, because
       the model cannot see the poison.
   * - ``strided_store_long``
     - ``vsse8.v`` at vl = 512 with strides of 32, -48, 129, 4,104, -4,120,
       1 MiB + 64, 160 and -200 bytes on 4 KiB and 1 GiB pages, the last two
       back to back, each followed by a ``vlse8.v`` of the same elements and
       a ``vle8.v`` at its base, every destination compared. At strides of
       128 bytes or more each store must send exactly 512 writes, because a
       burst never crosses 128 bytes and each element is accessed once.
   * - ``mem_strided_w_hold_s3``, ``mem_indexed_w_hold_s3``,
       ``mem_segment_w_hold_s3``, ``mem_backpressure_w_hold_s3``,
       ``stride_x0_w_hold_s3``, ``strided_store_long_w_hold``,
       ``store_load_order_w_hold``, ``lost_write_w_hold``,
       ``lost_write_chained_w_hold``, ``mem_strided_w_hold_zero_s4``,
       ``mem_backpressure_w_hold_long_s4``
     - The test of the same name with ``+w_hold=8``, except
       ``mem_strided_w_hold_zero_s4`` with ``+w_hold=0`` and
       ``mem_backpressure_w_hold_long_s4`` with ``+w_hold=32``
   * - ``bw_copy``, ``bw_vse64_shared``
     - Reported figures of section 5, with results compared with the model
   * - ``compress_full``
     - ``vcompress.vm`` at vl = VLMAX with every mask bit set, at every SEW
       and LMUL, so that the last packed element ends the destination group,
       and once more with one mask bit clear, every destination compared
   * - ``fp_reduction_inf``
     - Ordered and unordered FP sums, single-width at SEW 32 and 64 and
       widening from SEW 32, with a +inf and a -inf among the elements or in
       vs1[0] (invalid, canonical NaN), and with the -inf masked off
   * - ``reduction_contention``
     - 96 ``vredsum.vs`` at SEW 64 and LMUL 1 whose old destination is read
       while two to five ALU, multiply and FP operations and store reads of
       that register wait on its banks, so that the write-back of some
       reductions waits for the old beats (seen in the coverage report only)
   * - ``store_index_matrix``
     - Ordered and unordered indexed stores at every index EEW against every
       SEW and LMUL, fractional index EMUL included, as described below
   * - ``poison_store_fault``
     - Stores whose faulting element also reads a poisoned data word, as
       described below
   * - ``segment_fault_partway``
     - Segment stores and loads of every addressing mode and fault-only-first
       segment loads whose first fault falls inside a segment, as described
       below
   * - ``late_b_unit_reset``, ``late_b_unit_reset_w_hold_s2``
     - Two overlapping ``vse64.v`` on one AWID expire with their B responses
       held and count exactly one ``WR_TIMEOUT``. In each of four rounds the
       first late B is offered from the first cycle of a unit-only reset of
       3 to 6 cycles and must not be taken before BREADY rises, and the
       second follows. Both count ``LATE_RSP``, none counts ``UNEXP_RSP``,
       ``QUARANTINED`` stays 1 until the second, and the log and interrupt
       are checked (``late_b_unit_reset_w_hold_s2`` at seed 2 with
       ``+w_hold=8``).
   * - ``late_b_unit_reset_reuse``,
       ``late_b_unit_reset_reuse_w_hold_s2``
     - As ``late_b_unit_reset`` with the second late B held back, followed
       by a store to a block X and a load of X. The interconnect applies
       write data with the B and returns the old B first. The store must
       avoid the quarantined AWID, the load must not read X before the
       store's own B, ``mem_idle_o`` must stay low until that B, and the
       loaded register is compared with the model.
   * - ``late_r_unit_reset``
     - A 128-byte ``vle64.v`` whose reads are lost expires, counts one
       ``RD_TIMEOUT`` per read and traps with a load access fault at element
       0. The late bursts are offered from the first cycle of a unit-only
       reset of 3 to 6 cycles. No beat may be taken before RREADY rises,
       each burst counts one ``LATE_RSP`` and the quarantine ends with the
       last.
   * - ``row_reuse_held``
     - The read of a ``vlseg2e32.v`` whose first block is masked off is held
       while a ``vlse64.v`` at LMUL 8 takes 64 single-beat reads, and that
       load's read of element 60 is held too. No load may be reported before
       the R beats of its active blocks, and the ``vse64.v`` of the strided
       load's group must equal memory at b + 128 i.
   * - ``row_reuse_inactive_segment_strided``,
       ``row_reuse_inactive_segment_unit``,
       ``row_reuse_inactive_unit_strided``,
       ``row_reuse_inactive_strided_strided``,
       ``row_reuse_inactive_strided_unit``
     - Every read of an older load with inactive leading elements is held
       until younger loads have asked for 68 more beats, enough to take
       every row of the load buffer, or for 300 cycles. The name gives the
       older load (``segment`` a ``vlseg2e32.v``, ``unit`` a ``vle64.v``,
       ``strided`` a ``vlse32.v``), then the younger ones (``strided`` three
       ``vlse64.v`` at LMUL 8, ``unit`` a run of ``vle64.v``). In
       ``segment_unit``, ``unit_strided`` and ``strided_unit`` the younger
       read that can first take a row of the older load is answered after
       400 cycles. Reports are checked against the R beats as in
       ``row_reuse_held``, and every younger load is stored and compared
       with memory.
   * - ``row_reuse_random_s1``, ``row_reuse_random_s2``,
       ``row_reuse_random_s3``
     - 400 masked unit-stride, strided and segment loads, gathers and
       stores, with runs of clear mask bytes so that whole blocks are
       inactive, and one read in twenty answered after 250 to 300 cycles.
       Every load is stored and compared with the model. The test does not
       check that a row is reused.
   * - ``ring_lap_skip``
     - A ``vlse8.v`` at LMUL 4, vl 200 and a 64-byte stride takes one row
       per element, with element 127 masked off by v0. The read of element
       64 is answered 472 cycles after the first AR and every other one
       after 40, so the skip of element 127 takes row 127 with the ring full.
       The load must complete within 2000 cycles of its first AR after a
       read of every active element, and its group must match the model
       with the tail and element 127 undisturbed. The test also fails unless
       the ARs up to row 127, and none past it, were sent before the held
       read was answered.
   * - ``ring_lap_skip_second``
     - As ``ring_lap_skip`` at LMUL 8 and vl 400, with element 255 masked
       off, the read of element 192 held for 400 cycles and both policies
       agnostic, so the skip takes row 255. The 144 rows past it are more
       than the ring can take before row 255 is freed.
   * - ``ring_lap_skip_segment``
     - As ``ring_lap_skip`` for a ``vlsseg2e8.v`` at vl 200 whose segments
       start at byte 31 of a block and take two rows each. Segment 63,
       masked off, takes rows 126 and 127 while the read of the first block
       of segment 32 is held for 400 cycles. The limit is 3000 cycles.
   * - ``ring_lap_random_s1``, ``ring_lap_random_s2``,
       ``ring_lap_random_s3``
     - Six ``vlse32.v`` at SEW 8, LMUL 2, vl 108 and a stride of -64 from 2
       bytes below a block boundary, each in its own 8 KiB, take two rows
       per element. Each mask is random with element 63, whose second block
       is row 127, off and nine in ten other elements on. The policies are
       random and every read is answered 20 to 300 cycles after its AR.
       Each load must complete within 10000 cycles of its first AR, and its
       group must match the model.
   * - ``idle_ar_held``
     - ARREADY is held low while the read of a ``vle64.v`` expires at
       ``WDOG_LIMIT`` 1 and the load traps with a load access fault at
       element 0. For 600 cycles ARVALID must stay high and unchanged and
       ``mem_idle_o`` low, with one ``RD_TIMEOUT`` and one ID quarantined.
       Once the AR is taken, its late response must count ``LATE_RSP`` and
       end the quarantine.
   * - ``idle_ar_held_unit_reset``
     - As ``idle_ar_held``, with a 4-cycle unit-only reset in the first cycle
       of memory idle. ARVALID must not fall without a handshake, and once
       the AR is taken ``QUARANTINED`` and ``UNEXP_RSP`` must read 0.
   * - ``idle_aw_held``
     - A ``vse64.v`` at ``WDOG_LIMIT`` 1 whose two W beats are taken while
       AWREADY is held low. For 600 cycles AWVALID must stay high and
       ``mem_idle_o`` low. Once the AW is taken, memory must hold the store,
       every ``WR_TIMEOUT`` must be matched by a ``LATE_RSP`` and no ID may
       stay quarantined.
   * - ``idle_aw_held_unit_reset``
     - As ``idle_aw_held``, with a 4-cycle unit-only reset in the first cycle
       of memory idle and a ``vse64.v`` of another register to a second
       block after it. The W beats taken before the reset pair with the
       first AW the interconnect takes, so each block must hold its own
       store's data, and no ID may stay quarantined.
   * - ``expire_rows_reused``
     - A masked ``vle64.v`` (L0) whose beats 2 and 3 hold only inactive
       elements delivers beats 0 and 1 and pauses past the expiry of its
       ARID at ``WDOG_LIMIT`` 16. Seven ``vlse64.v`` and a ``vle64.v`` take
       the other rows of the load buffer, and a two-beat ``vle64.v`` (L6)
       the rows that L0 has freed. In five rounds of filler and L6 latency
       no load may trap, every destination must match the model, and
       ``RD_TIMEOUT`` and ``LATE_RSP`` must each count L0's read once.

The tests from ``mem_matrix_strided_s1`` to ``poison_store_forms`` store the
destination group of every load to its own place in memory right after the
load, so each load's elements, tail and inactive elements included, are
compared with the model and not only the final registers. Before each masked
access ``v0`` is loaded from a table of random bytes, and v0 is never part of
a data or index group. Index groups are clamped below 16 KiB with
``vand.vx``. The 4 KiB data pages of these tests are mapped to physical
pages in shuffled order, so an element that crosses a page is only right
when both of its translations are used. The fault tests give each case its
own 32 KiB region. The trap or trimmed vl that each fault case must take is derived from the
way the case is built (the page, block and element of the fault) and is
checked in addition to the model's completion. A SLVERR or DECERR on a write
is not precise, so those store cases check the count of ``WR_ERR`` events
instead of a trap.

``store_index_matrix`` takes every index EEW, SEW and LMUL whose vtype is
not reserved. The 78 points whose index EMUL lies from 1/8 to 8 get four
stores each, ordered and unordered, each once masked with vl below VLMAX and
once unmasked with vl at VLMAX half of the time, with a random vstart below
vl one time in five. The data and index groups are reloaded from random bytes
before each store, and the indices are clamped below 16 KiB (256 bytes for
8-bit indices), half of the wider ones to a multiple of the element size,
so that elements are misaligned and repeat. After every store the test
drains memory and compares every byte with the model. The ordered and the
unordered store of each of the 10 points whose index EMUL would exceed 8
must complete with cause 2.

``poison_store_fault`` flips two bits of one data word of each of ten stores
before they are dispatched. The following table lists the cases and the
traps that each must take in order. The restart after an address fault
starts at the faulting element, and a trap with cause 19 is not restarted.
Memory is compared with the model at the end, and ``VRF_UE`` must count at
least one event per case.

.. list-table:: Cases of poison_store_fault
   :header-rows: 1
   :widths: 50 50

   * - Store and fault
     - Traps
   * - ``vse64.v``, page fault and poison at element e
     - cause 15 at e, then 19 at e
   * - ``vse64.v``, access fault and poison at element e
     - cause 7 at e, then 19 at e
   * - Masked ``vse32.v``, page fault and poison at odd element e, element
       e - 1 of the same word inactive
     - cause 15 at e, then 19 at e
   * - ``vsoxei64.v``, page fault and poison at element e, the other
       elements on a page without fault
     - cause 15 at e, then 19 at e
   * - ``vsuxei64.v``, access fault and poison at element e, as above
     - cause 7 at e, then 19 at e
   * - ``vsse64.v``, page fault and poison at element e
     - cause 15 at e, then 19 at e
   * - ``vsseg2e64.v``, page fault in field 1 and poison in field 0 of
       segment e, and again with the poison in field 1
     - cause 15 at e, then 19 at e
   * - ``vse64.v``, poison at element e, page fault at e + 1
     - cause 19 at e
   * - ``vse64.v``, page fault at element j, poison at e above j
     - cause 15 at j, then 19 at e

``segment_fault_partway`` places the first fault of each access inside
segment i, either at the start of a later field or inside a field that
crosses onto a page with a page or access fault. Each seed draws 16 stores
and 16 loads (four of each addressing mode) and 8 fault-only-first loads,
with two to eight fields, a random EEW, LMUL from 1/2 to 4, 16-, 32- or
64-bit indices for the indexed forms, and a mask half of the time with
segment i active. Besides the model's comparison, the test computes the
outcome of section 4 of the interface specification from the case. A store
must trap at segment i. The host then holds its commits until memory has
been idle for 200 cycles, so the restart cannot be written, and the bus must
hold every field of the active segments below i and no other byte of the
segments below vl. A load must trap at segment i, or a fault-only-first load
trim vl to i, and is not restarted. Its destination is then stored whole,
and every field of every element from i on, tail included, must hold its
old value, while the segments below i hold the loaded bytes where active
and the old bytes or all ones where inactive.

The three tests were run on scratch copies of the RTL of commit 19b514d,
each with one deliberate test bug of ``dv/mutants/targeted.tsv`` applied,
seeds 1 and 2. The runs are not part of ``make mutants``. The following
table gives the results.

.. list-table:: Deliberate test bugs under the new tests
   :header-rows: 1
   :widths: 20 30 50

   * - Row
     - Test
     - Result
   * - 42, 47, 48 (segment)
     - ``segment_fault_partway``
     - Fails on both seeds. Row 42 stops on the assertion
       ``a_walk_in_beat``, row 48 on the bus check of a strided segment
       store at its trap.
   * - 49, 52 (fault-only-first)
     - ``segment_fault_partway``
     - Passes with the cycle counts of the unchanged RTL, so its eight
       fault-only-first loads do not reach these lines.
       ``fault_first_trim`` fails on both rows.
   * - 39, 51 (scatter)
     - ``store_index_matrix``
     - Passes with the cycle counts of the unchanged RTL, as does
       ``mem_matrix_indexed_s1``. Only the memory unit test kills these
       rows.

3.1 Unit testbenches
--------------------

``make test`` also runs the unit testbench of every unit after the
top-level rows. Each testbench drives the unit's own ports and compares with
a model or reference of its own. The following table lists them with the
make target that runs each one.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 24 30 46

   * - Make target
     - Testbenches
     - Content
   * - ``unit-agu``
     - ``ncv_agu_tb``
     - Address unit bursts, translation, TLB misses, poisoned masks and
       indices, and flushes against a model
   * - ``unit-dispatch``
     - ``ncv_dispatch_tb``
     - Decode and legality cases, front-end kills and resolves
   * - ``test-fpu-fma``, ``test-fpu-unit``
     - ``tb_fpu_fma``, ``tb_fpu``
     - Lane FMA against the SoftFloat vectors of ``dv/tests/cases/``, and
       ``ncv_fpu`` instruction sequences with backpressure, kills and reset
       at four lanes and again at one lane (``FPU_REDUCED_LANES``)
   * - ``unit-fpu_divsqrt``
     - ``tb_fpu_divsqrt``
     - FP divide and square-root lane at one and two steps per cycle against
       SoftFloat vectors and the model
   * - ``unit-fpu_misc``
     - ``tb_fpu_misc``
     - FP compare, sign, class, estimate and convert pipes against SoftFloat
       vectors and the model
   * - ``unit-ialu``
     - ``alu_lane``, ``mul_lane``, ``div_lane``, ``ialu_tb``
     - Each integer lane against a C++ model, then random instructions at the
       beat ports of ``ncv_ialu`` at four lanes and again at one lane
       (``unit-reduced``, lane count ``REDUCED_LANES``), each run without
       flushes, with flushes and with poison
   * - ``unit-issue``
     - ``tb_issue``, ``tb_issue_chain``
     - Random and directed issue traffic with the issued-bit wake-up rule
       checked on every selection, and chained consumers behind a held load
       that must leave the FPU sequencer to an older instruction
   * - ``unit-mem``
     - ``ncv_mem_tb``, ``ncv_mem_rd_ids_tb``, ``ncv_mem_wr_ids_tb``
     - Memory engines against a byte-level reference (load hold, faults,
       watchdog, memory idle, ``flush_ring_wrap``,
       ``store_flush_accounting``, lost reads that expire under R traffic in
       ``read_expiry``, rows returned to the ring while a read into them is
       owed in ``row_return_masked`` and ``row_return_fault``, the skip of
       a strided load at its 128th or 256th row, sent with the ring full
       and no row taken in its cycle, in ``skip_ring_lap``, late
       responses offered across a unit-only reset in ``reset_late_rsp``, an
       AR or AW held past its ID's expiry in ``ar_held_expiry`` and
       ``aw_held_expiry``, and an expired read whose delivered rows a
       younger load has taken in ``expiry_reused_rows``), at the default
       configuration and again at the reduced one of microarchitecture
       section 9.8, and the read and write ID pools. The bench fails
       whenever ``mem_idle_o`` is high while an AR or AW offered at the
       previous edge was not taken, and whenever RREADY or BREADY is high
       in a unit-only reset.
   * - ``unit-perm``
     - ``perm_tb``, ``fadd_tb``
     - Random permutation, mask, slide, reduction and flush runs against
       ``perm_model_pkg`` on the four-lane unit and on the one-lane unit of
       the layout, and a SoftFloat sweep of the FP reduction adder. No run
       injects poison on the read ports.
   * - ``unit-ram``
     - ``ncv_ram_tb``
     - RAM wrapper configurations, random traffic and bit flips
   * - ``unit-ras``
     - ``ncv_ras_tb``
     - RAS registers, counters, log and interrupt (RAS registers
       specification, section 8)
   * - ``unit-rename``
     - ``ncv_rename_tb``, ``ncv_rob_tb``
     - Random rename, commit, tag kills, resolves and kill-all, and ROB
       reporting, commit and flush, each against a model
   * - ``unit-secded``
     - ``ncv_secded_tb``
     - Single-bit, double-bit and poison cases of the SECDED code

4 Cover points
==============

The following table lists the corner cases that the requirements name, and
the host-operation cases of the interface, with the test that covers each
one. A case counts as covered only when a passing test reaches it. The
counts of host cycles in parentheses are taken from the ``host cycle`` lines
and the kill-all dispatch line that the speculation tests print at their
end, in runs on commit e9315d9. They depend on the timing of the RTL.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 20 40

   * - Cover point
     - Test
     - Status
   * - Fault on element 0 of a fault-only-first load (trap, vstart 0)
     - ``fault_first``
     - Reached by ``vle32ff.v``, ``vle64ff.v`` and the segment forms
       ``vlseg3e16ff.v``, ``vlseg2e64ff.v`` and ``vlseg4e16ff.v``. The V
       extension has no fault-only-first gather, so the loads are unit-stride
       (``fault_first_gather`` places the same faults in gathers, which trap).
   * - Fault on a later element of a fault-only-first load (vl trimmed)
     - ``fault_first``
     - As above
   * - Fault on element 0 versus a later element of a fault-only-first
       gather
     - ``fault_first_gather``
     - Covered, read as follows because the V extension has no
       fault-only-first indexed load. The same fault positions are placed in
       fault-only-first unit-stride and segment loads (trap at element 0,
       trim later, with SLVERR, DECERR, a page-straddling element and
       masked-off elements) and in ``vluxei64.v`` and ``vloxei64.v``
       gathers, which must trap precisely at either element and never trim.
   * - Kill while a gather is half returned
     - ``kill_gather``
     - Covered
   * - vl = 0
     - ``vl_zero_vstart``
     - Covered
   * - vstart >= vl
     - ``vl_zero_vstart``
     - Covered
   * - Ordered scatter with repeated addresses
     - ``scatter_repeat``
     - Covered
   * - Double-bit error in a source of a chained instruction
     - ``secded_double``, ``secded_fma``
     - Covered. ``secded_double`` also checks from the selection events
       that the consumer leaves its queue before its producer completes.
   * - Tail and mask policies at LMUL 8
     - ``policy_lmul8``, ``mem_matrix_strided_s1``,
       ``mem_matrix_indexed_s1``
     - Covered by masked ``vadd.vv`` and ``vmul.vv`` and by masked strided
       and indexed accesses at LMUL 8 under all four policy pairs. An index
       EMUL below 1 cannot occur at LMUL 8 (index EEW / SEW is at least
       1/8), so fractional index EMUL is covered at LMUL 1 and below.
   * - Fractional-EMUL indices
     - ``policy_lmul8``, ``mem_indexed_s1``, ``mem_matrix_indexed_s1``
     - Covered
   * - Element across a page boundary, both pages translated
     - ``mem_faults_forms``, every ``mem_matrix`` test
     - Covered. The data pages are mapped to shuffled physical pages.
   * - Fault in a later field of a segment
     - ``mem_faults_forms``, ``segment_fault_partway``
     - Covered (vlseg3e64.v and vsseg3e64.v with field 1 on the faulting
       page or block, and segment loads and stores of every addressing mode
       with the fault at a later field or inside a field)
   * - Fault under a masked-off element
     - ``mem_faults_forms``, ``fault_first_gather``
     - Covered (no trap, or a trim at the next active element)
   * - Reset while stores wait for commit and reads are outstanding
     - ``reset_traffic_stores``
     - Covered. A reset while committed stores are still being written is
       not tested, as section 9 states.
   * - Every legal cycle with two or more of commit, resolve, kill and
       kill-all (interface section 5.3)
     - ``commit_resolve_kill_s1``, ``commit_resolve_kill_s2``
     - Covered, each of the 20 cycles twice per seed
   * - Commit of a tag's opener in the cycle of its resolve
     - ``commit_resolve_kill_s1``, ``random_spec_s1``,
       ``random_fp_reduction_kill_all_s2``
     - Covered (one and four cycles in the random tests)
   * - Commit and kill-all in one cycle
     - ``commit_resolve_kill_s1``, ``random_fp_reduction_kill_all_s2``
     - Covered (two cycles in the directed test, and in the random test one
       cycle that also holds a resolve)
   * - Commit and kill by tag in one cycle
     - ``random_spec_s91``, ``random_fp_reduction_spec_s1``
     - Covered (two and seven cycles)
   * - Resolve and kill in one cycle
     - ``random_spec_s1``, ``random_fp_reduction_spec_s1``
     - Covered (one cycle each)
   * - Trap commit with a kill or a resolve in one cycle
     - ``commit_resolve_kill_s1``, ``random_spec_s91``
     - Covered (two cycles of each combination, and two trap commits with a
       kill in the random test)
   * - Kill-all while a dispatch waits, which the host withdraws
     - ``random_spec_s1``, ``random_fp_reduction_kill_all_s2``
     - Covered (two and 20 withdrawn dispatches)
   * - Dispatch taken in the cycle of a kill-all
     - ``random_spec_s1``, ``random_fp_reduction_kill_all_s2``
     - Covered (one and four dispatches). The host offers the oldest
       discarded program instruction in the kill-all cycle.
   * - Dispatch in the cycle of a kill
     - ``kill_latency``
     - Covered
   * - Single-bit error in the load and store buffers
     - ``ldb_single``, ``stb_single``, ``buffer_collisions``
     - Covered
   * - Double-bit error in the store buffer
     - ``stb_double``, ``buffer_collisions``
     - Covered
   * - Double-bit error in the load buffer
     - ``ldb_double``, ``ldb_double_first``, ``ldb_two_classes``,
       ``ldb_double_unused``
     - Covered
   * - Strided access with rs2 = x0
     - ``stride_x0``
     - Covered, loads and stores

In ``secded_double``, v0, v8 and v16 (LMUL 8) are filled with ``vmv.v.x``.
The word holding the v16 pattern is located in the macros by its content, and
two of its 72 bits are inverted. The two bits are never one of the eight
pairs whose double error has the poison syndrome (``doc/ras_registers.rst``
section 3), because such a word reads as poison and is not counted. The
poison tests draw their flips in the same way. Then ``vmul.vv v24, v8, v0`` and ``vadd.vv
v0, v24, v16`` are dispatched. The vadd must complete with a hardware error
(cause 19) and vstart 0, ``VRF_UE`` must count exactly one event, and the log
must hold class 1 and the flipped word's register, beat and lane. The vmul
result and the instructions after the trap are compared with the model.

In the buffer tests the word under test is recognised by its data in a row
of the load or store buffer macros that was written at the last clock edge,
and its bits are inverted before the next edge. A read in the cycle of the
write is not served by the macro, so each test also checks that the row is
read from the macro after the flip and not written again before that read.
A load under test waits behind a load whose read is answered after 400
cycles, so its rows stay in the buffer. Up to 63 single-beat accesses before
it move the buffer ring, so the rows of both banks are used. The expected
``LOG_LOC`` takes the row from the macro written (row r in bank r mod 2 at
macro row r / 2) and the lane from the address of a load or the element of a
store. Only data bits are flipped, and the pairs with the poison syndrome
are never chosen.

After an uncorrectable load buffer word, the load must trap with cause 19 at
the word's element, and the whole-register store of its destination that
follows must complete with cause 19 at the word's first byte. The test finds
the destination in the register file as the physical register that holds the
seven other loaded elements, each exactly once. Those seven words must carry
valid check bits, and the remaining word must carry the poison pattern
(check bits inverted). The check bits are computed from the construction rule
of the code that the SECDED unit test also uses.

5 Targets
=========

The bandwidth, FMA chain and gather targets are measured against the fixed
memory mode (40 cycles from AR or AW handshake to the first R beat or B, no
backpressure), with the host committing in the completion cycle.
``kill_latency`` and ``reads_outstanding`` answer every read after 400
cycles, so that the reads stay outstanding. Each figure is printed by its row
of ``make test``, and the results below were measured by those rows on commit
a5a0f1b. The following table gives the definition of each figure, its target
and that result.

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
     - 90.8 % (564 cycles), met
   * - ``bw_vse64``
     - 32 ``vse64.v`` at LMUL 8 over 16 KiB, from the first dispatch to the
       last accepted W beat
     - >= 90 %
     - 94.1 % (544 cycles), met
   * - ``kill_latency``
     - Cycles from the kill cycle to the cycle in which the first
       correct-path instruction is selected from its queue, with 48 reads
       outstanding from 24 wrong-path loads
     - <= 6
     - 3 cycles, met
   * - ``fma_chain``
     - 40 dependent ``vfmacc.vv`` at SEW 64 and LMUL 8, from the first
       dispatch to the VRF write of the last result word
     - >= 90 %
     - 97.6 % (656 cycles), met
   * - ``gather``
     - ``vluxei64.v`` at SEW 64 and LMUL 8, indices uniform over 1 MiB, TLB
       hits, in elements per cycle to the VRF write of the last word
     - >= 0.75
     - 0.768 with the index registers loaded two gathers ahead, met. The
       simple loop, with each index load right before its gather, reaches
       0.474.
   * - ``reads_outstanding``
     - Most AR IDs outstanding for a stream of ``vle64.v`` at LMUL 2 and for
       one ``vluxei64.v`` at LMUL 8, with memory answering after 400 cycles
     - 48
     - 16 for the stream, not met (a failing test of the known issues). 48
       for the gather, met.

The VRF write of a loaded word is taken as the edge before the first cycle in
which the word appears in a macro. Every 8-byte word of the stream is random,
so its first appearance identifies it.

The following rows print a figure for which the requirements set no target.
They use the memory mode of the targets and pass when their results match
the model. The results below were measured by those rows on commit a5a0f1b.

.. list-table:: Reported figures
   :header-rows: 1
   :widths: 18 56 26

   * - Test
     - Figure
     - Result
   * - ``bw_copy``
     - 32 pairs of ``vle64.v`` and ``vse64.v`` at LMUL 8 copying 16 KiB, from
       the first dispatch to the last accepted W beat, in bytes copied per
       cycle over 32
     - 85.5 % (599 cycles)
   * - ``bw_vse64_shared``
     - 32 ``vse64.v`` at LMUL 8 over 16 KiB, offset by 16 bytes so that each
       store shares a 32-byte block with the next, measured as ``bw_vse64``
     - 88.9 % (576 cycles)
   * - ``bw_vse64_shared``
     - 341 ``vse64.v`` of six elements (48 bytes) placed 48 bytes apart,
       so that each store shares a block with the next, measured as
       ``bw_vse64``
     - 44.3 % (1,154 cycles)
   * - ``bw_vse64_shared``
     - The same stores placed 64 bytes apart, sharing no block
     - 54.9 % (931 cycles)

Line and branch coverage of the top-level suite has a target of 90 % of
each. The following table gives the figures per unit (the files
``rtl/ncv_<unit>*.sv``) measured by ``make coverage`` on commit 1a69887, with
the 167 passing simulator tests merged and ``reads_outstanding`` left out.
The uncovered points known to be out of reach of the top-level tests are
given in ``dv/coverage/README.rst`` section 3.

.. list-table:: Coverage
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - ``ncv_agu``
     - 100.0 % (123/123)
     - 100.0 % (214/214)
   * - ``ncv_dispatch``
     - 100.0 % (283/283)
     - 94.9 % (74/78)
   * - ``ncv_fifo``
     - 100.0 % (6/6)
     - 100.0 % (8/8)
   * - ``ncv_fpu``
     - 99.7 % (296/297)
     - 100.0 % (354/354)
   * - ``ncv_ialu``
     - 97.8 % (273/279)
     - 97.6 % (207/212)
   * - ``ncv_issue``
     - 94.8 % (73/77)
     - 97.6 % (121/124)
   * - ``ncv_mem``
     - 98.8 % (320/324)
     - 99.0 % (568/574)
   * - ``ncv_perm``
     - 100.0 % (346/346)
     - 100.0 % (316/316)
   * - ``ncv_ram``
     - 100.0 % (1/1)
     - 100.0 % (2/2)
   * - ``ncv_ras``
     - 100.0 % (33/33)
     - 100.0 % (32/32)
   * - ``ncv_rename``
     - 100.0 % (37/37)
     - 100.0 % (50/50)
   * - ``ncv_rob``
     - 100.0 % (19/19)
     - 100.0 % (32/32)
   * - ``ncv_rst``
     - 100.0 % (1/1)
     - 100.0 % (2/2)
   * - ``ncv_secded``
     - 100.0 % (3/3)
     - 100.0 % (2/2)
   * - ``ncv_top``
     - 100.0 % (1/1)
     - no point
   * - ``ncv_vrf``
     - 100.0 % (34/34)
     - 100.0 % (50/50)
   * - Total
     - 99.2 % (1849/1864)
     - 99.1 % (2032/2050)

Every row of ``dv/coverage/exclusions.tsv`` gives its reason, and a row that
matches no point stops the report. The following table summarizes the 14
rows.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 34 22 44

   * - Points left out
     - Files
     - Reason
   * - Assertion sections inside ```ifndef SYNTHESIS``
     - every ``rtl/ncv_*.sv``
     - Simulation checks, not logic that is built
   * - ``seg_recip_table`` and the tree-size functions
     - ``ncv_agu_run``, ``ncv_ialu_mul_lane``
     - Constant functions, evaluated only at elaboration for localparams
   * - ``page_mask`` and ``round_up``
     - ``ncv_agu_tlb``, ``ncv_fpu_divsqrt_round``
     - Verilator 5.052 never counts a case arm that returns from a function,
       as a small example showed. The page sizes and rounding modes are run
       by ``bw_vle64``, the random memory tests, ``random_fp_s1`` and
       ``fp_special``.
   * - ``default`` arms of three state machines
     - ``ncv_perm``, ``ncv_perm_fred``, ``ncv_perm_red``
     - Unreachable, because each state register is reset and only loaded
       with a named state
   * - The ``else`` arms of ``last_pass`` and the ``RedFinal`` arm of
       ``fold_needed``
     - ``ncv_perm``, ``ncv_perm_red``
     - Both conditions are constant at four lanes. The arms are taken by
       the permutation unit bench at one lane.
   * - A reduction without a read of its old destination
     - ``ncv_perm_jobs``
     - Dispatch sets ``vd_read`` on every reduction
   * - The zero arm of the crossbar
     - ``ncv_perm_xbar``
     - Both instances tie ``zero_i`` to zero

A ``line`` row removes every point of its line, so the rows on
``last_pass``, ``fold_needed`` and ``vd_read`` also leave out the arm that is
taken.

6 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs of ``formal/``. The ID pool,
rename and ROB proofs place one unit at a reduced size in a wrapper that
compares it with a reference written from the interface description. The two
entry proofs place a whole memory engine at its default configuration.
``formal/README.rst`` describes the wrappers, their invariants, their limits
and the time of each proof. Every proof must be decided. A failed, bounded
or undecided proof, an error or a run past the time limit fails the target.
The following table lists the proof files.

.. list-table:: Proof files
   :header-rows: 1
   :widths: 24 40 22 14

   * - File
     - Unit and size
     - Engine
     - Result
   * - ``rd_entry.sby``
     - ``ncv_mem_rdeng`` with its ID pool, default configuration
     - abc pdr
     - unbounded
   * - ``rd_ids.sby``, ``rd_ids_progress.sby``
     - ``ncv_mem_rd_ids``, 4 IDs, 2-bit rows
     - abc pdr
     - unbounded
   * - ``rd_ids_cover.sby``
     - as ``rd_ids.sby``
     - smtbmc yices
     - covers, depth 20
   * - ``rename_freelist.sby``
     - ``ncv_rename``, 4 architectural and 8 physical registers, 2
       checkpoints, bare ROB of 4 entries
     - smtbmc bitwuzla, k-induction of depth 1 in 10 tasks
     - unbounded
   * - ``rob_order.sby``
     - ``ncv_rob``, 4 entries
     - abc pdr
     - unbounded
   * - ``wr_entry.sby``
     - ``ncv_mem_wreng`` with its ID pool, default configuration
     - abc pdr
     - unbounded
   * - ``wr_ids.sby``, ``wr_ids_progress.sby``
     - ``ncv_mem_wr_ids``, 2 IDs, 4 writes, 1-bit region, 2-bit mask
     - abc pdr
     - unbounded
   * - ``wr_ids_cover.sby``
     - as ``wr_ids.sby``
     - smtbmc yices
     - covers, depth 20

The files hold 19 proofs, the ten tasks of ``rename_freelist.sby`` counted
one by one. All 19 passed in ``make formal FORMAL_JOBS=2`` on commit 7b9937f.
On commit ae033a7, which added the entry proofs and changed the reset
assumption of the ID proofs, the eight memory proofs passed when run on
their own. ``ncv_mem_rd_ids`` and ``ncv_mem_rdeng``, which the read proofs
read, changed after 7b9937f in commit 1888dfe, and the proofs were not run
on that change.

Besides the interface rules, the ID proofs assume one rule of the engine in
front of their pool, that a response reaches the pool in a unit-only reset
only in its first cycle, from a handshake at the port just before the reset.
``wr_entry.sby`` and ``rd_entry.sby`` prove this rule on the whole write and
read engine, with BREADY and RREADY low in the reset and the entry register
loaded exactly in the cycle after a port handshake, and also the ready holds
that the progress proofs assume. The ID proofs therefore cover a late
response taken just before a unit reset. ``rd_entry.sby`` also proves that
an AR waiting for ARREADY keeps the read engine from reporting idle.

The register ownership proof is the one of ``rename_freelist.sby``. It shows
for the reduced rename stage that in every reachable state every physical
register is free, mapped or awaits release exactly once, in the retirement
state, in the speculative state and in the state kept by every open
checkpoint. The ownership checker of section 1 checks the same partition at
the product size in every top-level test.

7 Mutation test
===============

The strength of the unit testbenches is measured with deliberate test bugs
(mutants), each applied to its own copy of the RTL and never to ``rtl/``.
``dv/mutants/table.tsv`` holds 30 rows drawn over every unit.
``dv/mutants/targeted.tsv`` holds 24 rows drawn over the logic added after
it (scatters, segment forms, fault-only-first trimming, gather coalescing,
the load hold, the gather read-out, the FP reduction adder and the RAS
classes) and 11 rows written by hand on the logic added after that (the R
entry register, the RREADY and BREADY holds, the registered read expiry,
the free load row counter, the load table flush distance, the ROB resolve
check and the registered store buffer event). ``make mutants`` runs in CI.
A row is killed only when its test fails by a check, an assertion or a
testbench cycle bound. A build error, a
crash or the wall-clock limit is not a kill. At most two surviving rows of
both tables are waived, each with its reason. The drawing rules, the tests
of each unit and the per-row results are given in ``dv/mutants/README.rst``.

The following table gives the result of ``make mutants MUTANT_JOBS=6`` in
``bash .ci/run`` on commit a5a0f1b, both tables whole.

.. list-table:: Mutation results
   :header-rows: 1
   :widths: 20 20 60

   * - Table
     - Killed
     - Note
   * - ``targeted.tsv``
     - 35 of 35
     - None waived. Rows 43 and 53 are killed by the memory bench's bound
       on a transfer that is never accepted.
   * - ``table.tsv``
     - 29 of 30
     - Row 25 survives and is waived as equivalent, the only waiver of both
       tables. ``make mutant-equiv`` proves it equivalent, outside CI.

8 Lint
======

``make lint`` checks the shipped build ``rtl/ncv.f`` with the macro models of
``rtl/ncv_sim_macros.f`` twice, with ``verilator --lint-only -Wall`` and the
waiver file ``dv/lint/waivers.vlt``, and with ``slang -Werror``. Any warning
fails the target. It passed with no warning on commit e9315d9. The slang run
has no waiver. The waiver file holds the following rules, each with its
reason above it.

.. list-table:: Lint waivers of dv/lint/waivers.vlt
   :header-rows: 1
   :widths: 20 30 50

   * - Rule
     - File
     - Reason
   * - ``UNUSEDPARAM``
     - ``ncv_pkg.sv``, ``ncv_mem_pkg.sv``
     - The shared packages hold constants of every unit, and no build uses
       all of them
   * - ``SYNCASYNCNET``
     - ``ncv_rst_sync.sv``
     - The synchronized resets also disable the concurrent assertions of
       every unit

The RTL also holds 63 inline waivers, each a ``lint_off`` and ``lint_on``
pair around the lines it covers, with its reason in a comment above it. The
following table groups them.

.. list-table:: Inline lint waivers
   :header-rows: 1
   :widths: 20 10 70

   * - Rule
     - Count
     - Reason
   * - ``SYNCASYNCNET``
     - 23
     - Around the assertion section of a module. The assertions sample the
       reset, which Verilator reports as a reset net used both
       asynchronously and synchronously.
   * - ``UNUSEDSIGNAL``
     - 38
     - Signals of which the module reads only a part. Most are ports or
       signals of a shared struct type, or helper functions that read a few
       fields of their argument. The others are AXI IDs wider than the pool,
       counts whose top bit drops in a slot index, the low bits of a
       product, the leaf offsets of a search tree, a FIFO count whose ready
       is used instead, and RAM column bits that are written as zero and
       never read.
   * - ``PINCONNECTEMPTY``
     - 2
     - The head index output of the issue FIFO, which the two sequencers do
       not use

The simulator and unit testbench builds turn lint warnings off or waive
them on their own command lines, so only ``make lint`` signs off lint.

9 Not covered
=============

The following are not covered by any passing top-level test.

* Check bits of the load and store buffer words are not flipped, because the
  tests find a word in its row by content.
* Reserved frm is not drawn in ``random_fp_s1``. Only the directed cases of
  ``illegal`` cover it.
* The fflags, vxsat and scalar result of an instruction that completes with a
  hardware error outside memory are not compared, because the interface does
  not define them.
* A reset of the unit and the interconnect while committed stores are
  still being written is not tested. The host model keeps every committed
  byte pending until it is written, and the interface does not state what
  memory holds for a committed store whose writes a reset drops.
* ``poison_mask`` places its unit-stride accesses on aligned bases and has
  no segment form. A poisoned mask word under an unaligned unit-stride
  access or a unit-stride segment access is checked by ``unit-agu`` only,
  which checks the requests of the address unit but not the data that the
  memory engines load or store for them.
* ``kernel_scatter_segment`` is checked against the model only and is not
  replayed on the unit.
* Line, branch and cover-point coverage is measured by ``make coverage``,
  outside CI.
