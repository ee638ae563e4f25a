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
   * - ``reads_outstanding``
     - A stream of vle64.v at LMUL 2 keeps at most 16 reads outstanding. A
       load is one four-beat burst, and the 32 free physical registers hold 16
       such loads in flight. One vluxei64.v at LMUL 8 reaches 48.

2 Features not yet verified
===========================

Every memory form executes, and the decoder no longer has a switch for
forms that are not built. The reference model executes every form, and
``model_vs_spike`` checks it against Spike on gather, scatter (repeated
offsets, 8-bit indices at EMUL 1/8, 64-bit indices at EMUL 8), strided,
segment (unit-stride, strided and indexed) and fault-only-first kernels,
segment fault-only-first included.

Two rules of the model are not checked against Spike. A segment that faults
partway keeps every field in the registers (``doc/interface.rst`` section 4)
and in memory, where Spike writes the fields below the faulting one, so the
kernels place their faults on a segment boundary. The model's trimmed vl of
a fault-only-first load is not compared with Spike either, because every
replayed instruction takes vl from the Spike log. Both rules, and every index
EEW against every SEW and LMUL for indexed stores, are checked by
hand-computed cases in ``model_selftest``. At the unit, ``fault_first``
checks a fault-only-first segment that straddles a page boundary, and
``fault_first_trim`` compares the vl that the unit reports with the model
and with the position of the fault in about 50 loads per seed.

Seeds outside the suite were first swept in 1,676 runs of the memory and
speculation tests (40 to 121 seeds per test, ``+w_after_aw`` included). They
found a load hold that missed every store in a slot past the end of the store
table's ring, so a younger load could read memory before an older
overlapping store was written (this also explained the gathers and tail bytes
that read stale memory), a read-out that freed a stale row after a
whole-register load restarted from a read error, and two faults of the
harness (``random_mem`` could miss a form by chance, and
``reset_traffic_stores`` could reach its reset with no read in flight). All
are fixed, and each failing seed stays in the suite.

A first repeat on main commit de48f15 ran 80 new seeds (200 to 279) for each
of 30 tests, 2,400 runs in all. Of these, 22 failed: 7 of ``random_spec`` at
four memory read-out assertions (``a_hdr_room``, ``a_rows_in_ring``,
``a_old_in_order`` and ``a_old_read_written``), 14 of
``random_fp_reduction_kill_all`` and 1 of ``poison_index``. The FP reduction
failures were a fault of the host model of that commit. A kill-all took a
dispatch in its own cycle, and the host continued after that instruction,
so the reductions that the kill-all had discarded were never executed. The
present host model offers the oldest discarded program instruction in the
kill-all cycle, and all 14 seeds pass with it (run on commit 3c3bf2d). The
``poison_index`` failure was a fault of the test. Its double-bit flip drew
data bits 0 and 59, a pair with the poison syndrome that is not counted
(``doc/ras_registers.rst`` section 3). Every double-bit flip of the harness
now skips the eight such pairs. Seeds 200, 209, 217 and 255 of
``random_spec``, 204 of ``random_fp_reduction_kill_all`` and 245 of
``poison_index`` stay in the suite.

The sweep was repeated on main commit 84f029c with 40 new seeds (300 to
339) for each of 42 tests, 1,680 runs in all. The memory tests are
``random_mem``, ``mem_strided``, ``mem_indexed``, ``mem_segment`` and
``mem_backpressure`` (the last four also with ``+w_after_aw``, each counted
as a test of its own), the four ``mem_matrix`` tests, ``mem_faults``,
``mem_faults_forms``, ``reset_traffic_stores``, ``store_load_order``,
``gather_index_widths``, ``fault_first``, ``fault_first_gather``, the three
``poison`` tests and the tests added since the first repeat:
``ldb_single``, ``ldb_double``, ``ldb_double_first``, ``ldb_two_classes``,
``ldb_double_unused``, ``stb_single``, ``stb_double``,
``buffer_collisions``, ``stride_x0`` (also with ``+w_after_aw``),
``fault_first_trim`` and ``commit_resolve_kill``. The speculation tests are
``random_spec``, ``kill_gather``, ``kill_latency`` and ``reset_traffic``,
and the FP reduction tests are the three ``random_fp_reduction`` tests. A
run of seed S was given ``+seed=S +verilator+rand+reset+2
+verilator+seed+(1000+S)`` and had the timeout of its test in
``dv/tests/tests.tsv``. No run timed out, and no run stopped on the cycle
watchdog.

Of the 1,680 runs, 2 failed, both of ``random_spec``. The following table
gives the runs and failures of each test.

.. list-table:: Seed sweep on 84f029c, runs per test
   :header-rows: 1
   :widths: 60 20 20

   * - Test
     - Runs
     - Failed
   * - ``random_mem``
     - 40
     - 0
   * - ``mem_strided``
     - 40
     - 0
   * - ``mem_strided`` with ``+w_after_aw``
     - 40
     - 0
   * - ``mem_indexed``
     - 40
     - 0
   * - ``mem_indexed`` with ``+w_after_aw``
     - 40
     - 0
   * - ``mem_segment``
     - 40
     - 0
   * - ``mem_segment`` with ``+w_after_aw``
     - 40
     - 0
   * - ``mem_backpressure``
     - 40
     - 0
   * - ``mem_backpressure`` with ``+w_after_aw``
     - 40
     - 0
   * - ``mem_matrix_strided``
     - 40
     - 0
   * - ``mem_matrix_indexed``
     - 40
     - 0
   * - ``mem_matrix_segment``
     - 40
     - 0
   * - ``mem_matrix_segment_indexed``
     - 40
     - 0
   * - ``mem_faults``
     - 40
     - 0
   * - ``mem_faults_forms``
     - 40
     - 0
   * - ``reset_traffic_stores``
     - 40
     - 0
   * - ``store_load_order``
     - 40
     - 0
   * - ``gather_index_widths``
     - 40
     - 0
   * - ``fault_first``
     - 40
     - 0
   * - ``fault_first_gather``
     - 40
     - 0
   * - ``poison_index``
     - 40
     - 0
   * - ``poison_store``
     - 40
     - 0
   * - ``poison_store_forms``
     - 40
     - 0
   * - ``ldb_single``
     - 40
     - 0
   * - ``ldb_double``
     - 40
     - 0
   * - ``ldb_double_first``
     - 40
     - 0
   * - ``ldb_two_classes``
     - 40
     - 0
   * - ``ldb_double_unused``
     - 40
     - 0
   * - ``stb_single``
     - 40
     - 0
   * - ``stb_double``
     - 40
     - 0
   * - ``buffer_collisions``
     - 40
     - 0
   * - ``stride_x0``
     - 40
     - 0
   * - ``stride_x0`` with ``+w_after_aw``
     - 40
     - 0
   * - ``fault_first_trim``
     - 40
     - 0
   * - ``commit_resolve_kill``
     - 40
     - 0
   * - ``random_spec``
     - 40
     - 2
   * - ``kill_gather``
     - 40
     - 0
   * - ``kill_latency``
     - 40
     - 0
   * - ``reset_traffic``
     - 40
     - 0
   * - ``random_fp_reduction``
     - 40
     - 0
   * - ``random_fp_reduction_spec``
     - 40
     - 0
   * - ``random_fp_reduction_kill_all``
     - 40
     - 0

The following table groups the failures by their first message. The
smallest failing seed of each signature is kept in the suite. Commit 84f029c
predates the load table fix described below, and both failing seeds pass on
commit 905105e, which holds it, so neither is listed in section 1.

.. list-table:: Seed sweep on 84f029c, failure signatures
   :header-rows: 1
   :widths: 35 30 10 25

   * - Signature
     - Test
     - Failed runs
     - Seeds
   * - Assertion ``a_reader_flush``
     - ``random_spec``
     - 2
     - 316 (cycle 2853), 321 (cycle 2129)

This is the assertion at which ``random_spec_s2`` stops. No other test
failed a run.

On the RTL of commit b1e09fd, which holds the load table fix and is the
present RTL, 260 more runs passed: ``random_spec`` seeds 400 to 479, and
seeds 400 to 419 of ``kill_gather``, ``reset_traffic``,
``reset_traffic_stores``, ``random_mem``, ``random_fp_reduction_kill_all``,
``commit_resolve_kill``, ``fault_first_trim``, ``ldb_double`` and
``stb_double``, with the same plusargs. The whole top-level suite passed on
the same simulator except ``reads_outstanding`` (section 1).

The host model now draws commit, resolve and kill in one cycle. Seeds 1 to
240 of ``random_spec`` were run with it and, on the same RTL, with the
previous host model, which never committed in the cycle of a resolve. 20
seeds failed with the present model and 23 with the previous one. Every
failure but one was one of the four memory read-out assertions above, and
each of the four occurred with both models. The remaining failure (seed 5
with the previous model) was the ROB assertion that a write-back named an
entry outside its window. A probe of the register file write ports showed
the load write port writing p4 with ROB id 29 at cycle 1085, 30 cycles after
that id (a ``vsm.v``, which writes no register) was committed. By then p4
belonged to a younger instruction, so the fault corrupted a register.

One fault of the load table was found and fixed. A flush set the table
count to the distance from the head to the oldest flushed load, and that
distance was subtracted at the width of the count rather than of the slot
index. When the oldest flushed load sat in a slot below the head, past the
end of the ring, the count came out 32 too high, and the read-out went on to
drain stale entries whose rows, old destination registers and ROB IDs
belonged to loads that had left the table. The distance is now taken modulo
the table depth. The unit test ``flush_ring_wrap`` flushes a load past the
end of the ring from every head slot, and it stops in ``a_rows_in_ring``
without the fix.

The seeds once listed in section 1 for these assertions were not traced.
On main commit 8a1e5ef, just before the fix, each of them already passed
with the cycle count it has after the fix, and the change that moved them
was not looked for. Seeds 1 to 120 of ``random_spec`` were then run on that
commit, and 7 failed (2, 17, 47, 78, 101, 111 and 118, seed 2 being a row of
the suite) in ``a_hdr_room``, ``a_rows_in_ring``, ``a_old_in_order`` and the
reader assertion ``a_reader_flush``. With the fix, seeds 1 to 279 pass with
the present host model and seeds 1 to 240 with the previous one, so every
seed named in this section passes, seed 5 included.

The last seed of ``reset_traffic_stores`` with no read at its reset (seed
68) stalled in the harness, not in the unit. The test holds a branch open
for the whole round so that no store commits, and then waited for a read.
Every load left in the round was younger than a store whose bounding range
it overlapped, so it waited for that store to be written, which the open
branch prevented. Resolving the branch at that point let the stores commit
and the held load send its read. The loads of the held round now read the
1 GiB page and its stores write the 4 KiB pages. Seeds 1 to 150 then
passed, with 1 to 48 reads in flight at each of their 300 resets.

The model reports an address fault ahead of a poisoned store data word at
the same element (``doc/interface.rst`` section 6). The poison tests mark
their store data words as such for the model, but ``poison_store`` and
``poison_store_forms`` place no address fault on the poisoned element, so
that precedence is checked in ``model_selftest`` only.

Bits are flipped in the load and store buffers only in data bits, because
the tests find a word in its row by content and the check bits cannot be
found that way. A read time-out cannot be placed in the cycle of a late
response from the top, so that collision is checked in the RAS and memory
unit tests only.

3 Features not built
====================

The following parts of the requirements' flow are not done. Every
instruction of the V extension that the interface calls legal executes.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Full-design synthesis
     - The flat ``make synth`` of ``ncv_top`` was stopped by the operating
       system at 10.2 GB. The bottom-up run, ``make synth-hier``, synthesizes
       each unit alone and then links and times the whole netlist
       (``syn/README.rst`` section 2.1). It has not been run to its end. All
       eleven units have been synthesized alone (section 6.1), but on
       different commits, and the netlists of ``ncv_mem``, ``ncv_ialu`` and
       ``ncv_fpu`` were built from RTL that has changed since, so the linked
       run refuses them. The paths between
       units are therefore not timed.
   * - Full-design layout
     - Only ``ncv_ras`` (on commit 1da7325, before the RAS event classes)
       and ``ncv_dispatch`` have been laid out (``make pnr UNIT=<unit>``,
       ``syn/README.rst`` section 6.3). Two layouts of the present
       ``ncv_ras`` were stopped in detailed routing before they finished. ``ncv_rob`` takes a reduced ROB depth
       and ``ncv_ialu`` and ``ncv_fpu`` one lane for their layouts, and these
       three layouts have not been run. The one-lane ``ncv_ialu`` and
       ``ncv_fpu`` still hold 82,730 and 81,054 cells. ``ncv_issue``,
       ``ncv_mem`` and ``ncv_perm`` do not yet take their sizes from
       ``Cfg``, so they cannot be laid out at reduced size, and ``ncv_agu``,
       ``ncv_vrf`` and ``ncv_rename`` have not been laid out.
   * - Gate-level checks
     - Only the ``ncv_ras`` netlist has been simulated (``make gate-ras``).
       Its unit test passes on the netlist from random initial state with
       four seeds, and Icarus shows that reset clears every register from
       unknown state (``syn/README.rst`` section 6.5). No other netlist has
       been simulated, and no run has used cell or wire delays.

4 Targets
=========

The following table gives each target of the requirements with its
measured figure and the make target that measured it. The bandwidth, FMA
chain, kill, gather and reads-outstanding figures were measured by
``make test`` on commit 905105e.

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
     - -160.2 ps
     - Unit synthesis before placement (``make synth UNIT=<unit>``,
       ``syn/README.rst`` section 6.1 with the commit of each unit) meets at
       WC in nine units. ``ncv_mem`` misses by 153.3 ps, from ``flush_i``
       into the address-queue count of the store table, measured on commit
       2c4f742, and meets BC. ``ncv_issue`` misses by 160.2 ps from
       ``vrf_wb_i`` to ``select_rob_id_o``, an output that is unloaded in the
       whole design, and meets with 109.3 ps on every other end point. No
       path runs from ``flush_i`` to the address-unit and permutation
       micro-ops. Only the linked full-design run (``make synth-hier``)
       signs off the clock, because the unit port budgets are not shares of
       one cycle. It has not been run to its end, so the paths between
       units are not timed. An earlier partial link of six units found one
       path from ``ncv_issue`` into ``ncv_vrf`` missing by 63.2 ps, on
       netlists of both units that predate their present read request path.
       The layouts are listed under the full-design layout row above.
   * - Mutants
     - 52 of 54 killed
     - ``make mutants`` in ``bash .ci/run`` on commit 905105e, 2,748 s at
       six jobs on a loaded machine. Every targeted row is killed. Row 25
       survives and is waived as equivalent by argument. ``eqy`` proved it
       on the earlier rename stage but fails on 21 of 1,599 partitions of
       the present one. Row 28 (top-level test) was not run in that run
       because its simulator build passed the wall-clock limit, which now
       gives the build 3600 s (``dv/mutants/README.rst`` section 4).
   * - Coverage
     - 99.2 % lines, 98.6 % branches
     - Meets 90 % of each (``make coverage`` on commit 2425290, top-level
       suite only, failing tests not merged). 142 of the 143 simulator tests
       passed and were merged (``reads_outstanding`` is the one not merged),
       and every cover point of the verification plan was hit. Every
       exclusion in ``dv/coverage/exclusions.tsv`` (152 points) carries its
       reason. The instrumented build took 30 minutes and the test runs
       231 s at three jobs, on a loaded machine. ``make coverage`` is kept
       out of CI as a release check, because ``bash .ci/run`` alone took
       more than 90 minutes on the same loaded machine (commit 905105e), so
       CI with coverage would not stay within 90 minutes there.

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
       A divide beat stops the FP pipe. The divider of each lane takes 14
       iteration cycles for an FP64 element (7 for an FP32 pair) besides its
       prepare and round states, and divide throughput is not measured by a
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
       data beat. The earlier count, a sum over the 32 slots, gave a
       different count at one flush of ``random_spec_s2`` during the change
       that replaced it (d5f52c1), and the ``a_data_room`` assertion
       followed. The difference has not been reproduced on committed RTL. A
       probe over the 32 slots compared the sum with the running counts in
       every cycle and with the positional count at every flush, and checked
       each store's data start, its data ROB ID against its header and the
       header of every first beat. On b4bdd68, the last RTL with the sum
       (built with the not-built list of its parent, which that commit
       dropped), it ran on the ``random_spec_s2`` row and ``random_spec``
       seeds 1 to 40. On ac0641d with the sum put back, it ran on the 69
       simulator rows of that commit, ``random_spec`` seeds 1 to 300 and
       seeds 100 to 130 of eight other memory and speculation tests, 578
       runs in all. No count differed and no slot was found in a wrong
       state, so the cause is not known. The runs that failed (4 on b4bdd68
       and 14 on ac0641d) stopped on checks outside the store counts. Both
       counts are now asserted against the sums over the slots
       (``doc/microarchitecture.rst`` section 9.3). The memory unit case
       ``store_flush_accounting`` flushes a store mid-beat, with no beat in
       and in the cycle of a commit, while the slot ring and both buffers
       wrap.
   * - Integer unit netlist
     - ``ncv_ialu`` is synthesized with the front end's instance caching
       (``SLANG_ARGS_ncv_ialu`` in ``syn/syn.mk``), so the four lanes of each
       kind share one module. The option is marked experimental by the front
       end. The netlist was checked only by comparing the cell counts by type
       of the coarse netlist with and without it, not by an equivalence proof
       or a gate-level simulation.
   * - Issue-queue area
     - The issue unit holds about 34,800 flops, most of them queue payloads of
       about 600 bits per entry and the six-beat operand streams of the FP
       sequencer.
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
