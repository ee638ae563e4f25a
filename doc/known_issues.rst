=============
Known Issues
=============

1 Failing tests
===============

The test runner (``make test``) counts every test in this table as failed but does
not fail the build for it. A failing test that is not listed here fails the build.
Each test named below stays in the suite until it passes.
A row that names a make target is a check outside ``make test``.

The following table lists the failing tests and the reason for each.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``reads_outstanding``
     - A stream of vle64.v at LMUL 2 keeps at most 16 reads outstanding. A
       load is one four-beat burst, and the 32 free physical registers hold 16
       such loads in flight. One vluxei64.v at LMUL 8 reaches 48.

2 Features not yet verified
===========================

Every memory form executes. The reference model executes every form, and
``model_vs_spike`` checks it against Spike on gather, scatter (repeated
offsets, 8-bit indices at EMUL 1/8, 64-bit indices at EMUL 8), strided,
segment (unit-stride, strided and indexed) and fault-only-first kernels,
segment fault-only-first included.

The following rules are checked in part only.

.. list-table:: Rules checked in part
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Where it is checked
   * - Trimmed vl of a fault-only-first load
     - Not compared with Spike, because every replayed instruction takes vl
       from the Spike log. ``model_selftest`` checks the model, and
       ``fault_first_trim`` compares the vl that the unit reports with the
       model and with the position of the fault in about 50 loads per seed.
   * - Buffer bit flips
     - The tests flip data bits only, because they find a word in its row by
       content, and the check bits cannot be found that way.
   * - Read time-out in the cycle of a late response
     - RAS and memory unit tests only. The top-level harness cannot place
       the two in one cycle.
   * - Value of a load after a write time-out
     - The interface guarantees no order between a write that timed out and
       a later load of its bytes. ``lost_write`` compares the load with the
       model, which holds the stored data. The testbench memory applies W
       beats when they arrive, before the time-out, so the check cannot tell
       the two orders apart.

Seeds outside the suite are swept from time to time over the memory,
speculation and FP reduction tests. A run of seed S is given ``+seed=S
+verilator+rand+reset+2 +verilator+seed+(1000+S)`` and the timeout of its
test in ``dv/tests/tests.tsv``. The smallest failing seed of every failure
signature stays in the suite. The sweeps on recent RTL are given below.

.. list-table:: Seed sweeps
   :header-rows: 1
   :widths: 14 46 14 26

   * - Commit
     - Tests and seeds
     - Runs
     - Result
   * - 84f029c
     - Seeds 300 to 339 of 42 memory, speculation and FP reduction tests
     - 1,680
     - 2 failed (``random_spec`` 316 and 321, both on the assertion
       ``a_reader_flush``), kept as ``random_spec_s316``, and both pass
       from 905105e on
   * - b1e09fd
     - ``random_spec`` seeds 400 to 479, seeds 400 to 419 of nine memory,
       speculation and FP reduction tests
     - 260
     - All passed
   * - 36fa2a5
     - Seeds 500 to 519 of 34 memory, speculation and FP reduction test
       configurations, seeds 500 to 579 of ``random_spec`` and
       ``reset_traffic_stores``
     - 800
     - All passed
   * - 3787b8b
     - Seeds 600 to 619 of 43 memory, speculation and FP reduction test
       configurations, seeds 620 to 659 of ``random_spec`` and
       ``reset_traffic_stores``, seeds 620 to 699 of ``mem_backpressure``
       with and without ``+w_after_aw``
     - 1,100
     - 1 failed (``mem_backpressure`` 610 with ``+w_after_aw``), kept as
       ``mem_backpressure_waw_s610``, which passes from cdbc252 on
   * - 27b6203
     - Seeds 700 to 719 of 43 memory, speculation and FP reduction test
       configurations, seeds 720 to 779 of ``random_spec``,
       ``reset_traffic_stores`` and ``mem_backpressure`` with and without
       ``+w_after_aw``
     - 1,100
     - All passed
   * - 19b514d
     - Seeds 2 to 41 of ``poison_store_fault`` and
       ``segment_fault_partway``, seeds 2 to 11 of ``store_index_matrix``,
       and with ``+w_after_aw`` seeds 12 to 16 of ``store_index_matrix``
       and 42 to 51 of ``segment_fault_partway``
     - 105
     - All passed
   * - 27b6203
     - Seeds 800 to 979 of 43 memory, speculation and FP reduction test
       configurations
     - 7,740
     - All passed
   * - 7aa7ff9
     - Seeds 900 to 959 of ``mem_strided``, ``mem_segment``,
       ``mem_indexed``, ``mem_backpressure``, ``stride_x0``,
       ``strided_store_long``, ``store_load_order``, ``lost_write`` and
       ``lost_write_chained``, each with ``+w_hold=8`` and without
     - 1,080
     - All passed
   * - 7984722
     - Seeds 1000 to 1019 of 43 memory, speculation and FP reduction test
       configurations, seeds 1000 to 1059 of ``row_reuse_random``,
       ``mem_strided``, ``mem_segment`` and ``mem_backpressure`` with
       ``+read_latency=20:300``
     - 1,100
     - All passed

3 Features not built
====================

The following parts of the requirements' flow are not done. Every
instruction of the V extension that the interface calls legal executes.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Flat full-design synthesis
     - The flat ``make synth`` of ``ncv_top`` was stopped by the operating
       system at 10.2 GB. The full design is synthesized bottom up by
       ``make synth-hier``, whose linked netlist of the RTL of commit
       60399a9 meets at WC and BC (``syn/README.rst`` section 6.4).
   * - Reset distribution
     - The synchronized reset of the top level drives about 128,800 reset
       pins and the gating of the port handshakes. Before placement it has
       no buffers, so its paths (-15,954.4 ps at WC into ``apb_rsp_o``) and
       the recovery and removal checks are left out of the synthesis
       figures. They are timed only in a layout, and the full design is not
       laid out as one block.
   * - Full-design layout
     - ``ncv_ras``, ``ncv_dispatch`` and ``ncv_rename`` at full size and
       ``ncv_rob`` and ``ncv_agu`` at reduced sizes are laid out and pass
       ``make pnr UNIT=<unit>`` (``syn/README.rst`` sections 5 and 6.3).
       ``ncv_ialu`` and ``ncv_fpu`` are laid out as the modules of one
       lane, and the modules that pass are listed in section 6.3.
       ``ncv_issue``, ``ncv_perm`` and ``ncv_mem`` have layout slices
       defined (``syn/README.rst`` section 5.1) but not yet laid out.
       ``ncv_vrf`` is not laid out.

       * ``ncv_vrf`` has failed three attempts. With the platform's track
         adjustment global routing overflows next to its 5,587 port bits
         (1,071 edges at 40 % core utilization, 195 at 25 %). With a tenth
         of each layer held back global routing passes, but detailed
         routing left 51,405 violations after its first pass and was
         stopped by the operating system at 22.9 GB.
       * ``ncv_issue``, ``ncv_perm`` and ``ncv_mem`` take their sizes from
         ``Cfg``, but their smallest sound configurations still hold
         103,401 cells (issue), 89,280 cells (permutation, one lane) and
         243,823 cells (memory engines, whose byte placement does not
         depend on the configuration). Layouts of 60,000 cells take about
         18 GB of the flow, so each unit is to be laid out as those of its
         modules that hold under about 35,000 cells at defaults equal to
         their instances. None of these slices has been laid out. They
         leave out the queues, payloads and FPU sequencer of ``ncv_issue``,
         the top level and reduction control of ``ncv_perm``, and in
         ``ncv_mem`` the load table, the gather buffer, the store queue,
         most of the write engine and the top levels, which are modules
         past 35,000 cells or match no instance at their defaults.
       * ``ncv_perm_reduce``, ``ncv_perm_mask``, ``ncv_mem_ldwb``,
         ``ncv_perm_iota`` and ``ncv_mem_wr_ids`` miss setup at WC after
         synthesis alone (by 945.6 ps down to 254.6 ps) on paths from an
         input to an output, which the port budgets leave 1,000 ps.
       * ``ncv_ialu_alu_lane``, laid out alone, misses setup at WC by
         195.8 ps on a path from its control input to its result output,
         because the port budgets take 1,500 ps of the cycle from a path
         that the unit runs from a register of its ALU pipe. The pipe
         that holds that register (``ncv_ialu_alu_pipe``) has 58,632 cells
         with its four lanes, too many to be laid out in its place.
       * The one-lane ``ncv_ialu`` and ``ncv_fpu`` (82,730 and 81,054
         cells) are not laid out whole. Their write-back queue, operand
         decode and result merge are slices of their own, but their pipe
         and beat control are not modules and have no layout.
   * - Gate-level checks
     - ``make gate UNIT=<unit>`` runs the unit testbench on a unit netlist
       from random initial state and the Icarus reset check from unknown
       state (``syn/README.rst`` section 6.5). The unit testbench and the
       reset check pass on every unit netlist that has a testbench, that of
       ``ncv_mem`` of the RTL of commit 275f6f3 and the others of the RTL of
       commit cdbc252, whose sources of those units are the present ones.
       The memory unit has changed since commit 275f6f3, and its present
       netlist has not been run. ``ncv_vrf`` has no testbench and is given the reset check only.
       ``make gate-top-sim`` passes ``kernel_unit_stride_add`` on the linked
       netlist of the RTL of commit cdbc252, and so do the other eight
       ``kernel_*`` tests run by hand on its model. ``make gate-top-xinit``
       passes on the same linked netlist. The top-level targets have not
       been run on the present ``ncv_mem`` netlist.
       The reset check drives every input idle, and no run has used cell or
       wire delays.

4 Targets
=========

The following table gives each target of the requirements with its
measured figure and the make target that measured it. The bandwidth, FMA
chain, kill, gather and reads-outstanding figures were measured by their
rows of ``make test`` on commit a5a0f1b.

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
     - 94.1 %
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
     - 48, 48, 16
     - Met by one vluxei64.v at LMUL 8 (``make test``,
       ``reads_outstanding``) and by 24 vle64.v that each cross a 128-byte
       boundary (``kill_latency``). A stream of vle64.v at LMUL 2 keeps 16
       reads outstanding (``reads_outstanding``): a load is one four-beat
       burst, and the 32 free physical registers hold 16 such loads in
       flight, so this stream cannot reach 48 with the bursts of the
       architecture.
   * - Gather
     - 0.768
     - Meets 0.75 elements per cycle with the index registers loaded ahead
       (``make test``, ``gather``). The simple loop, with each index load
       right before its gather, reaches 0.474, because each gather waits for
       its index load.
   * - 400 MHz
     - 147.5 ps
     - Meets at WC and BC on the linked full netlist before placement
       (``make synth-hier`` on the RTL of commit 60399a9, the present RTL,
       ``syn/README.rst`` section 6.4), with 147.5 ps of setup slack at WC
       inside ``ncv_ialu`` and 239.8 ps on the worst path between units,
       from the flush output of ``ncv_rob`` into the free row count of
       ``ncv_mem``. The paths of the unbuffered reset are left out
       (section 3). One unit run shows negative slack
       from an input at the full 750 ps input budget, ``ncv_issue``
       (-160.2 ps, to an output that the whole design leaves unloaded). Only the linked run signs off the clock.
       After placement ``ncv_ras``, ``ncv_dispatch``, ``ncv_rename``, the
       reduced ``ncv_rob`` and ``ncv_agu`` and the modules of
       ``syn/README.rst`` section 6.3 are timed. All of them meet except
       ``ncv_ialu_alu_lane`` and ``ncv_mem_wr_ids`` (section 3).
   * - Mutants
     - 64 of 65 killed
     - ``make mutants`` in ``bash .ci/run`` on commit a5a0f1b, 4,595 s at
       six jobs on a machine also running synthesis. Every row of ``targeted.tsv`` is killed. Row 25 of
       ``table.tsv`` survives and is waived as equivalent. It is proved
       sequentially equivalent at the product configuration by ``make
       mutant-equiv`` on commit e1d5d87 (Yosys ``equiv_simple`` on paired
       registers and ABC ``dsec``, 60 s for the row and 180 s with the
       control fault), which is kept out of CI (``dv/mutants/README.rst``
       section 4.2).
   * - Coverage
     - 99.2 % lines, 99.1 % branches
     - Meets 90 % of each (``make coverage`` on commit 1a69887, top-level
       suite only, failing tests not merged). 167 of the 168 simulator
       tests passed and were merged (``reads_outstanding`` is the one not
       merged), and every cover point of the verification plan was hit.
       Every exclusion in ``dv/coverage/exclusions.tsv`` carries its
       reason. The run with ``JOBS=3 COV_JOBS=3`` took 2.8 minutes on a
       shared machine, with the simulator already built. ``ncv_perm`` has
       no uncovered line or branch. Eight of its branches, which four lanes
       never take, and the zero arm of its crossbar, which both instances
       tie off, are excluded with their reasons. ``compress_full``, ``fp_reduction_inf`` and
       ``reduction_contention`` reach a compress that fills its group, a
       sum of opposite infinities and a reduction write-back that waits for
       its old destination. ``reduction_contention`` depends on VRF bank
       timing and does not check by itself that a write-back waited, so
       only the coverage report shows it. ``make coverage`` is kept out of
       CI as a release check.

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
   * - Poisoned mask word at an unaligned base
     - The body of a unit-stride load below a poisoned v0 word reads the
       whole 32-byte beat in which the faulting element starts, so bytes at
       and past the fault are read from memory and discarded. A store writes
       none of them. A poisoned burst also takes one more request on the
       channel than a clean one.
   * - Masked accesses in flight
     - The 512-bit masks of the load and store tables sit in side tables of
       eight entries, so at most eight masked loads and eight masked stores
       are in flight. A ninth waits for a free mask slot.
   * - FP pipe latency
     - Compares, min/max, sign, class, estimate and convert results take the
       FMA depth of six cycles instead of two, which adds chaining latency.
       A divide beat stops the FP pipe. The divider of each lane takes 14
       iteration cycles for an FP64 element and 7 for each FP32 element,
       with the two elements of a pair one after the other, besides its
       prepare and round states. Divide throughput is not measured by a
       test.
   * - Store address queue width
     - An entry holds 78 bits, so the queue takes eight fakeregfile_128x64
       macros where the architecture planned four of 64 bits. A scatter
       piece needs its element index and block byte next to the 51-bit block
       address (``doc/microarchitecture.rst`` section 9.3).
   * - Walked stores
     - Scatters, strided and segment stores form their write beats one field
       element per cycle, so a unit-stride segment store of 8-bit elements
       writes about one byte per cycle. Pieces already queued past a fault
       are sent with no byte strobe. The load hold of a scatter uses the
       bounding range of its blocks.
   * - Store flush accounting
     - The store table counts the address-queue entries and data beats kept
       at a flush from positions recorded at each store's header and first
       data beat. An earlier count, a sum over the 32 slots, once disagreed
       with it at one flush of ``random_spec_s2`` on uncommitted RTL, and the
       cause was not found. A probe comparing both counts in every cycle and
       at every flush saw no difference in about 620 runs on committed RTL. Both
       counts are asserted against the sums over the slots in every cycle
       (``a_aq_sum``, ``a_data_sum``) and at every flush (``a_flush_kept``),
       and the memory unit case ``store_flush_accounting`` flushes a store
       mid-beat, with no beat in and in the cycle of a commit, while the slot
       ring and both buffers wrap.
   * - Integer unit netlist
     - ``ncv_ialu`` is synthesized with the front end's instance caching
       (``SLANG_ARGS_ncv_ialu`` in ``syn/syn.mk``), which the front end marks
       experimental. ``make equiv UNIT=ncv_ialu`` proves its netlist of the
       RTL of commit cdbc252 equal to the RTL elaborated without caching
       (``syn/README.rst`` section 6.5.1). The RTL side of that check runs
       through the same Yosys coarse synthesis as the flow, so a fault of
       those passes is not covered.
   * - Flip-flop models of the gate-level runs
     - Under Verilator the flip-flop cells are modelled by
       ``syn/gate/asap7_seq.v`` instead of the flow's models, because
       Verilator 5.052 simulates the flow's models with a race. It runs each
       edge row of a flip-flop table as a process of its own that sets the
       cell output at once, so a flip-flop evaluated after the flip-flop
       that drives it takes the new value at the same clock edge.
       Whether a chain of flip-flops shifts correctly then depends on the
       order in which Verilator evaluates them, which in short chains
       changed with the order of the instances. ``make gate-seq-order``
       runs four-stage chains of both flip-flop cells of the netlists, each
       listed in both orders. Three of the four chains fail under Verilator with the flow's
       models, and all four pass with ``asap7_seq.v`` and with the flow's
       models under Icarus. The earlier failures of the ``ncv_perm`` and
       ``ncv_issue`` netlists with the flow's models fit this race, but
       those netlists were not run again with the flow's models to confirm
       it. ``asap7_seq.v`` is hand-written and is checked against the
       flow's models only by that target. Icarus uses the flow's models.
   * - Reset check inputs
     - The reset check holds every input idle, so a flip-flop left out of
       reset that becomes known within four idle cycles is not caught. It
       also does not reach state that traffic brings in from flip-flops
       without reset. For example, when the last load leaves the load
       table, the head record is loaded from the next table entry, which is
       unknown in a run from unknown state until a load has been written
       there, and the free row count can then be unknown again.
   * - FP unit netlist
     - The lane FMA, compare, convert and divide modules of ``ncv_fpu`` are
       kept whole through synthesis (``syn/README.rst`` section 2), which
       adds about 10 % cells because nothing is shared across their
       boundaries. The steps of ``make equiv UNIT=ncv_fpu``, run one by one
       by hand, prove its netlist of the RTL of commit cdbc252 equal to the
       RTL taken through the same Yosys coarse synthesis (``syn/README.rst``
       section 6.5.1), so a fault of those passes is not covered. The check
       takes about an hour and has not been run as one command. The netlist
       passes the unit test and the reset check of ``make gate
       UNIT=ncv_fpu`` (``syn/README.rst`` section 6.5).
   * - Issue-queue area
     - The issue unit holds 33,499 flops after synthesis, most of them queue
       payloads of 467 bits (integer and multiply/FP) and 428 bits (permute
       and load-store) per entry and the six-beat operand streams of the FP
       sequencer (``syn/README.rst`` section 6.7).
   * - Rename proof
     - ``formal/rename_freelist.sby`` proves register ownership without
       bound at 4 architectural and 8 physical registers, 2 checkpoints and
       4 ROB entries, behind a bare ROB. At the product size ownership is
       checked only by the ownership checker of the top-level tests.
   * - ID pool proofs
     - The read and write ID pools are proved at four and two IDs, not at 48
       and 16. At the product sizes the report bounds of
       ``doc/microarchitecture.rst`` section 9.6 are checked by the pools'
       own assertions and by unit tests with a response on another ID in
       every cycle, not by a proof.
   * - Write data ahead of its address
     - The testbench memory holds back W beats under ``+w_after_aw`` only
       while no write address has been accepted for them, which seldom
       happens in the memory tests. In the sweep of seeds 800 to 979 the
       runs with and without the option ended on the same cycle with the
       same checks in 174 of 180 seeds of ``mem_segment``, 61 of
       ``stride_x0``, 52 of ``mem_strided`` and 7 of ``mem_indexed``, and in
       none of ``mem_backpressure``. ``+w_hold=N`` makes every burst wait
       for its own AW and delays AW in turn (``doc/verification_plan.rst``
       section 1). In the sweep of seeds 900 to 959 on 7aa7ff9 every one of
       the 540 runs with ``+w_hold=8`` ended on another cycle than the run
       without it (``doc/verification_plan.rst`` section 1). W beats taken
       before their AW are still covered only by the default mode, and the
       unit seldom offers them.
   * - Load row return
     - A walked load passes the rows of an inactive segment only once no
       read can still fill them. The rule for rows at or past a fault relies
       on the address unit sending no read behind a fault notice other than
       the body of a poisoned burst, and none after a load's last request.
       ``a_freed_not_owed`` and ``a_read_into_taken_row`` check this in
       simulation only. A slow read of a masked-off block now holds the walk
       until it returns, and a faulting strided load or gather reports only
       when the reads sent ahead of its fault have returned or expired.
   * - Row reuse in random runs
     - ``row_reuse_random`` mixes masked, strided, segment and indexed loads
       with read latencies of 20 to 300 cycles, but in about 90 runs on the
       RTL before the row return rule it never reached a reused row, because
       the free physical registers limit the loads in flight. Only the
       directed ``row_reuse_*`` tests and the memory unit cases
       ``row_return_masked``, ``row_return_fault`` and
       ``expiry_reused_rows`` reach it.
   * - Ring laps in random runs
     - The general random memory tests do not reach a skip of a strided
       load at a multiple of 128 rows with the ring full. With the load
       table of a design that hangs on it, seeds 1000 to 1009 of the 43
       sweep configurations and seeds 1000 to 1019 of ``row_reuse_random``,
       ``mem_strided``, ``mem_segment`` and ``mem_backpressure`` with and
       without ``+read_latency=20:300`` passed all 590 runs. Only the
       ``ring_lap_*`` tests, whose loads are shaped to reach it, and the
       memory unit case ``skip_ring_lap`` do.
   * - Expiry of a partly delivered read
     - An expired read marks the rows from its next row to the end of its
       burst without looking at their pending bits, because every row a
       read still owes is pending. ``a_expire_owed_pending`` checks this in
       simulation, and no proof covers it.
   * - Unit reset during a handshake
     - BREADY and RREADY fall with the asynchronous assertion of
       ``rst_ni``. If the reset is asserted within a cycle in which a B or R
       handshake is under way, wire skew can make the port and the entry
       register disagree at that edge. A host asserts the unit reset away
       from a response handshake to avoid it.
   * - Store bandwidth
     - The requirements set no target for a copy loop or for stores that
       share a 32-byte block, and ``bw_copy`` and ``bw_vse64_shared`` print
       their figures (``doc/verification_plan.rst`` section 5). Short stores
       are limited by the write IDs. In the AW trace of the two streams of
       341 stores of 48 bytes on commit cbe2717, a write leaves every 2.7
       cycles on average, 16 writes in 43 cycles, which matches 16 IDs each
       held for the 40-cycle B latency. The stream 48 bytes apart is the
       slower one because its 85 stores that cross a 128-byte boundary take
       two writes each, 426 writes against 341, and not because stores that
       share a block wait for each other.
   * - Store address queue size
     - The elaboration check accepts any ``store_addr_entries`` that is a
       multiple of 128 and at least 512, but the queue pointers wrap at the
       next power of two. At 640 entries the memory unit bench stops in
       ``store_load_apart`` with the RAM assertion "write address 640 out of
       range". Only powers of two (512 in ``NcvCfg``) work.
