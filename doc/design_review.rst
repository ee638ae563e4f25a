======================
Design Review Findings
======================

1 Findings
==========

The architecture was reviewed against the requirements before design work,
and a second review worked further cases through the design. Each finding
below was shown with a concrete failing case. The table gives the case, its
severity, the fix that the design carries and the test or run that covers
it. A top-level test named here is a row of ``make test``. A unit test is
named by the make target that runs it, which ``make test`` also runs
(verification plan, section 3.1). A proof named here is a file of
``formal/`` run by ``make formal``. A mutant row is a deliberate test bug of
``dv/mutants/`` that ``make mutants`` applies to a copy of the RTL, and every
row named here is killed by the unit test of its table
(``dv/mutants/README.rst``, section 4). A Murphi model named here is run by
``make model``, which is not part of CI. A named top-level test that still
fails is listed with its reason in the known issues, so the entry covers the
finding only once that test passes. None of the tests named here is listed
there. Where no test reaches the failing case itself, the entry says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 32 28 26

   * - No.
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - critical
     - A branch tag reused after its branch resolved still named an open
       checkpoint, so a later kill of the new branch discarded correct-path
       work. Two branches predicted with no vector instruction between them
       could bind only one checkpoint.
     - Each dispatch carries a 4-bit checkpoint tag set and one snapshot is
       stored in every checkpoint named. Resolve frees a checkpoint, a kill
       frees every checkpoint opened by the instruction that opened the
       killed one or by a younger instruction, and a tag is reused only
       after it was resolved or killed.
     - ``unit-rename`` (tag kills, resolves, kill-all and dispatches that
       open several tags at once, against a model). Top-level
       ``random_spec_s1`` and ``random_spec_s2`` (wrong-path instructions
       and kills) and ``commit_resolve_kill_s1`` and
       ``commit_resolve_kill_s2``. The top-level host puts at most one tag on
       a dispatch, so two branches with no vector instruction between them
       are reached in ``unit-rename`` only. ``rename_freelist.sby`` (register
       ownership across tag kills, resolves and kill-all at a reduced size).
       Mutant rows 23 (kill-all restore) and 62 (resolve check of the ROB).
   * - R2
     - critical
     - A killed multiply still in its pipe wrote a register that the kill had
       freed and rename had handed to a new load. An instruction reported
       after its last read but before its last write could be committed and
       its group released while writes were still pending.
     - Completion waits for the last VRF read and write. Every beat carries
       its ROB id, and the Write stage drops beats of discarded instructions
       without a scoreboard update. Iterative units and the load read-out
       abort on a kill.
     - ``unit-rename`` (the ROB reports an entry only after its last
       write-back). Top-level ``kill_gather``, ``r2_kill_producer`` (a
       multiply, divide, FP divide or load killed in flight while a load and
       its consumer take its registers) and ``r2_report_last_write`` (no
       completion before the last register write of loads, divides and
       chained FMAs). ``rob_order.sby`` (an entry is reported only when its
       status and, if it writes a register, its last write-back have
       arrived, at 4 entries). Mutant row 30.
   * - R3
     - critical
     - Mixed LMUL: an LMUL 2 add reading {v8, v9} was selected while the
       producer of v9 still waited in the same queue, and held the sequencer
       that producer needed.
     - An issued bit per physical register, set when its producer is
       selected. An entry wakes only when every register of its source groups
       has an issued producer and the first beat it needs is written.
     - ``unit-issue`` (``tb_issue`` checks the issued-bit wake-up rule on
       every selection). Top-level ``r3_mixed_lmul`` (LMUL 1, 2 and 4
       consumers of a group with one producer waiting for a load, in the
       same and in another queue).
   * - R4
     - critical
     - A byte-strided store of 512 elements needed 512 one-beat writes
       against a 64-beat store buffer, could never be fully buffered and hung
       the unit.
     - Store data is kept as register beats (at most 16 per store) and a
       512-entry store address queue holds one translated entry per burst,
       strided block or indexed piece.
     - Top-level ``strided_store_long``: ``vsse8.v`` at vl = 512 with strides
       from 32 bytes to past 1 MiB, and two such stores back to back, each
       followed by loads of the same bytes. A store is reported only once
       all its addresses are buffered and is written only after its commit,
       so its 512 writes are held at once, and at strides of 128 bytes or
       more the test requires exactly 512 writes per store. Strided stores
       also run at every EEW and LMUL in ``mem_strided_s1`` and
       ``mem_matrix_strided_s1``.
   * - R5
     - critical
     - A double-bit error in an index word of a scatter sent clean data to a
       corrupted address. A poisoned v0 word let masked-off elements be
       written.
     - An element whose address, index or mask bit comes from a poisoned word
       faults with cause 19, sends no AXI transaction and sets vstart to its
       index. Only the elements below it take effect.
     - ``unit-agu`` (poisoned mask and index words fault with cause 19, and a
       poisoned v0 word inside a unit-stride burst faults at the word's
       first element while the beats below it are still accessed, at aligned
       and unaligned bases and in segment forms). Top-level ``poison_index``
       (a gather and an ordered scatter with a poisoned index word) and
       ``poison_mask`` (one poisoned v0 word under masked unit-stride and
       strided loads and stores).
   * - R6
     - major
     - A gather that used its destination as index faulted at element 3 while
       later elements returned, so the restart read corrupted indices. A
       faulting LMUL 8 load left beats unwritten and later readers hung on
       the scoreboard.
     - On a trap or trim at element i, requests past i are dropped and every
       remaining destination beat is written once, with loaded elements below
       i and old values at and past i.
     - ``unit-mem`` (translation and RRESP faults, trims included, with old
       values at and past the fault and each destination beat written
       exactly once). Top-level ``segment_fault_partway`` (a segment load
       that traps or is trimmed inside a segment keeps the old value of every
       field from that segment on, with no restart),
       ``fault_first_trim``, ``axi_errors``, ``mem_faults`` and
       ``mem_faults_forms``. Mutant rows 49 and 52 (fault of a read-out
       beat). No test runs a gather whose index group is its own
       destination, the failing case itself.
   * - R7
     - major
     - A parked store element let a younger load to the same address issue
       and read stale data. Allocating load-buffer rows at request time
       misplaced data when an earlier element was parked.
     - Load-buffer rows are allocated at element generation, before
       translation. A load waits while an older store has an untranslated
       element.
     - ``unit-mem`` (a load waits for an older overlapping store).
       ``unit-agu`` (no header before the last translated request of the
       instruction before it). ``store_order.m``. Top-level
       ``store_load_order_s1``. Mutant rows 43, 53 and 54 (load hold). No
       test forces the failing case itself, a TLB miss on an element of a
       scatter ahead of a load of the same bytes.
   * - R8
     - major
     - A store whose B response was lost held a younger load to the same
       block for ever, even after the watchdog expired.
     - A write time-out releases the holds that the write placed, and the
       event is logged with its address. Quarantined IDs do not hold memory
       idle low.
     - ``unit-mem``: ``ncv_mem_wr_ids_tb`` (the time-out is logged with the
       address of the oldest write, which then neither holds nor chains a
       new write) and the memory bench case ``lost_b`` (memory goes idle with
       the ID quarantined, which needs the store to have left the table).
       ``wr_ids.sby`` (a quarantined ID owns no write slot, and idle follows
       the busy IDs). Top-level ``lost_write`` and
       ``lost_write_chained`` (a store whose B response is lost, alone on
       its AWID or with an overlapping write chained on it: time-out within
       two limits, log, quarantine, memory idle, a younger load to the block
       held until the time-out and then completed, no later write on the
       quarantined ID, and the late responses counted and freeing the
       ID).
   * - R9
     - major
     - The load bandwidth loop was budgeted without the rename-to-AR and
       last-beat-to-rename cycles, which made it 65 cycles against 64.
     - The loop is budgeted as 15 + d + a + 40 <= 64 with d = 5 and a = 3.
       Loads without vector sources skip the Read stage, and no stage may be
       added on that path. The host of the target commits in the completion
       cycle.
     - Top-level ``bw_vle64``, which fails below 90 % of 32 bytes per cycle
       (verification plan, section 5).
   * - R10
     - major
     - Stores that woke on their data blocked the in-order load-store queue
       in a copy loop, giving about a third of the bandwidth. A loop that
       loads each index group right before its gather was estimated at 0.57
       elements per cycle.
     - Stores wake on their address operands and a separate store-data
       sequencer chains on the data. The gather target is measured with the
       index registers loaded ahead, and the figure of the simple loop is
       reported beside it.
     - ``unit-issue`` (store-data sequencer). Top-level ``copy_m8`` checks
       the results of a copy loop, and ``bw_copy`` measures its bandwidth
       (verification plan, section 5), for which the requirements set no
       target. Top-level ``gather`` measures both gather loops and fails
       below 0.75 elements per cycle for the one with indices loaded
       ahead.
   * - R11
     - major
     - Consecutive stores sharing a 32-byte block waited for each other's B
       response and lost about a quarter of the bandwidth.
     - Overlap is tested on byte strobes and a truly overlapping write is
       sent on the AWID of the write it overlaps.
     - ``unit-mem`` (``ncv_mem_wr_ids_tb`` chains adjacent stores on one
       AWID). ``store_order.m``. ``wr_ids.sby`` (a write that overlaps
       outstanding writes takes their ID). Mutant row 44. Top-level
       ``lost_write_chained`` (an overlapping store takes the AWID of the
       outstanding write). ``bw_vse64_shared`` measures the bandwidth of
       stores that share a block (verification plan, section 5), for which
       the requirements set no target.
   * - R12
     - minor
     - A scalar move at vl = 0 returned no scalar.
     - Scalar results are returned at vl = 0 (element 0, 0 for vcpop.m, all
       ones for vfirst.m).
     - Top-level ``vl_zero_vstart``.
   * - R13
     - minor
     - Reporting stopped after an excepting instruction until it was
       committed, so it never resumed if a kill removed that instruction.
     - Reporting resumes when the instruction is committed or killed.
     - ``unit-rename`` (the ROB blocks reporting behind a stop entry and
       resumes on commit or kill). ``rob_order.sby`` (report order across
       kills). Mutant row 27 (reporting in a kill cycle).
   * - R14
     - minor
     - A unit reset on the shared interconnect could leave responses
       outstanding that later arrived on reused IDs.
     - A unit reset alone is allowed only when memory idle is high. A
       response whose ID is free is dropped and counted.
     - ``unit-mem`` (``ncv_mem_rd_ids_tb``, responses for free and
       quarantined IDs). ``axi_ids.m``. ``rd_ids.sby`` and ``wr_ids.sby``
       (responses for free IDs dropped and reported as unexpected). Top-level
       ``reset_traffic`` (a unit-only reset with memory idle, followed by a
       checked run).
   * - S1
     - critical
     - A consumer chained on a load took the FMA sequencer and waited for a
       beat that an older store held back. An older FP add, which the store's
       commit waited for, found no free sequencer, and the unit hung.
     - An instruction with a source group that is not completely written
       takes a sequencer only when no older instruction for that pipe waits
       in its queue.
     - ``unit-issue`` (``tb_issue_chain``: an older FP add must get the FPU
       sequencer ahead of chained consumers that woke earlier, or the store
       it holds never commits).
   * - S2
     - major
     - A burst that overlapped two outstanding writes on different AWIDs
       could carry only one of their IDs, so the interconnect could apply the
       older write after it and leave stale data.
     - A write that overlaps outstanding writes on two or more AWIDs is held
       until at most one of them remains, and is sent on that AWID.
     - ``unit-mem`` (``ncv_mem_wr_ids_tb`` replays the counterexample of
       ``store_order.m``). ``store_order.m``. ``wr_ids.sby``. Mutant row 44.
   * - S3
     - major
     - Memory idle was high while a committed store still sat in the store
       buffer, so a host fence passed early and a unit reset could discard a
       committed store.
     - Memory idle is low from the second clock edge after the commit of a
       store until its last write has a B response or has been quarantined.
     - ``axi_ids.m`` and ``store_order.m`` (memory-idle property).
       ``unit-mem`` (memory idle after a lost B). No simulation test checks
       directly that memory idle is low while a committed store waits in the
       store buffer.
   * - S4
     - major
     - After a unit reset a late response for a quarantined ID could be taken
       as the data of a new load on the reused ID.
     - The quarantine state has its own reset, asserted only with the
       interconnect, so a unit reset keeps quarantined IDs out of the pool.
     - ``unit-mem`` (read and write ID pools keep quarantine across a
       unit-only reset, the counterexample of ``axi_ids.m``, and late R and B
       responses offered through a unit-only reset). Top-level
       ``late_b_unit_reset`` and ``late_b_unit_reset_reuse`` for writes (a late
       B offered through the reset counts ``LATE_RSP`` after it, and the next
       store avoids the quarantined ID) and ``late_r_unit_reset`` for reads.
       ``axi_ids.m``. ``rd_ids.sby`` and ``wr_ids.sby``
       (``a_quarantine_kept``), and their covers, which reach a unit reset
       with quarantined IDs. ``rd_entry.sby`` and ``wr_entry.sby`` (no
       response reaches a pool after the first cycle of a unit reset). Mutant
       rows 41 and 45 (quarantine release and count).

2 Deviations from the architecture
==================================

The design departs from the architecture in the item that the following
table lists.

.. list-table:: Deviations
   :header-rows: 1
   :widths: 20 30 50

   * - Item
     - Architecture
     - Design and reason
   * - Store address queue entry
     - 512 entries of 64 bits in four fakeregfile_128x64 macros
     - 512 entries of 78 bits in eight fakeregfile_128x64 macros. An indexed
       store piece must keep its 51-bit block, its segment index (up to 511
       at EEW 8) and its segment's first byte in the block, at least 65 bits
       however packed, unless the 56-bit physical address is narrowed. The
       layout is given in the microarchitecture, section 9.3.
