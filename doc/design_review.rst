======================
Design Review Findings
======================

1 Findings
==========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review worked further cases through
the plan. Each finding below was shown with a concrete failing case. The table
gives the case, its severity, the fix that the design carries and the test or
run that covers it. A test named here is part of ``make test`` and a model
named here runs in ``make model``. A named top-level test that still fails is
listed with its reason in the known issues, so the entry covers the finding
only once that test passes.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 40 30 16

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
       frees the killed and every younger checkpoint, and a tag is reused
       only after it was resolved or killed.
     - Rename and ROB unit tests (``make -C dv/unit/rename test``: tag kills, resolves, kill-all); top-level ``random_spec_s1`` and ``random_spec_s2`` (wrong-path instructions and kills)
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
     - ROB unit test (reporting only after the last write-back); top-level ``kill_gather``, ``r2_kill_producer`` (a multiply, divide, FP divide or load killed in flight while a load and its consumer take its registers) and ``r2_report_last_write`` (no completion before the last register write of loads, divides and chained FMAs)
   * - R3
     - critical
     - Mixed LMUL: an LMUL 2 add reading {v8, v9} was selected while the
       producer of v9 still waited in the same queue, and held the sequencer
       that producer needed.
     - An issued bit per physical register, set when its producer is
       selected. An entry wakes only when every register of its source groups
       has an issued producer and the first beat it needs is written.
     - Issue unit test (``make -C dv/unit/issue test``), which checks the issued-bit wake-up rule on every selection; top-level ``r3_mixed_lmul`` (LMUL 1, 2 and 4 consumers of a group with one producer waiting for a load, in the same and in another queue)
   * - R4
     - critical
     - A byte-strided store of 512 elements needed 512 one-beat writes
       against a 64-beat store buffer, could never be fully buffered and hung
       the unit.
     - Store data is kept as register beats (at most 16 per store) and a
       512-entry store address queue holds one translated entry per element,
       segment or burst.
     - Not covered as stated: strided stores run at every EEW and LMUL in
       ``mem_strided_s1`` and ``mem_matrix_strided_s1``, but no test places
       512 one-beat writes of a single store
   * - R5
     - critical
     - A double-bit error in an index word of a scatter sent clean data to a
       corrupted address. A poisoned v0 word let masked-off elements be
       written.
     - An element whose address, index or mask bit comes from a poisoned word
       faults with cause 19, sends no AXI transaction and sets vstart to its
       index.
     - Address-unit unit test (poisoned mask word faults with cause 19); top-level ``poison_index`` (a gather and an ordered scatter with a poisoned index word)
   * - R6
     - major
     - A gather that used its destination as index faulted at element 3 while
       later elements returned, so the restart read corrupted indices. A
       faulting LMUL 8 load left beats unwritten and later readers hung on
       the scoreboard.
     - On a trap or trim at element i, requests past i are dropped and every
       remaining destination beat is written once, with loaded elements below
       i and old values at and past i.
     - Memory-engine unit test (``make -C dv/unit/mem test``: translation and RRESP faults, every destination beat written once); top-level ``axi_errors``
   * - R7
     - major
     - A parked store element let a younger load to the same address issue
       and read stale data. Allocating load-buffer rows at request time
       misplaced data when an earlier element was parked.
     - Load-buffer rows are allocated at element generation, before
       translation. A load waits while an older store has an untranslated
       element.
     - Memory-engine unit test (a load waits for an older overlapping store); address-unit unit test (a parked store burst holds younger loads); ``store_order.m``
   * - R8
     - major
     - A store whose B response was lost held a younger load to the same
       block for ever, even after the watchdog expired.
     - A write time-out releases the holds that the write placed, and the
       event is logged with its address. Quarantined IDs do not hold memory
       idle low.
     - Memory-engine unit test (lost B, write time-out, memory idle); top-level ``watchdog``
   * - R9
     - major
     - The load bandwidth loop was budgeted without the rename-to-AR and
       last-beat-to-rename cycles, which made it 65 cycles against 64.
     - The loop is budgeted as 15 + d + a + 40 <= 64 with d = 5 and a = 3.
       Loads without vector sources skip the Read stage, and no stage may be
       added on that path.
     - Top-level ``bw_vle64`` (prints the figure against the target)
   * - R10
     - major
     - Stores that woke on their data blocked the in-order load-store queue
       in a copy loop, giving about a third of the bandwidth.
     - Stores wake on their address operands and a separate store-data
       sequencer chains on the data.
     - Issue unit test (store-data sequencer); top-level ``copy_m8``
   * - R11
     - major
     - Consecutive stores sharing a 32-byte block waited for each other's B
       response and lost about a quarter of the bandwidth.
     - Overlap is tested on byte strobes and a truly overlapping write is
       sent on the AWID of the write it overlaps.
     - Write ID pool unit test (adjacent stores chained on one AWID); ``store_order.m``
   * - R12
     - minor
     - A scalar move at vl = 0 returned no scalar.
     - Scalar results are returned at vl = 0 (element 0, 0 for vcpop.m, all
       ones for vfirst.m).
     - Top-level ``vl_zero_vstart``
   * - R13
     - minor
     - Reporting stopped after an excepting instruction until it was
       committed, so it never resumed if a kill removed that instruction.
     - Reporting resumes when the instruction is committed or killed.
     - ROB unit test (reporting blocked behind a stop entry, resumed on commit or kill)
   * - R14
     - minor
     - A unit reset on the shared interconnect could leave responses
       outstanding that later arrived on reused IDs.
     - A unit reset alone is allowed only when memory idle is high. A
       response whose ID is free is dropped and counted.
     - Read ID pool unit test (responses for free and quarantined IDs); ``axi_ids.m``
   * - S1
     - critical
     - A consumer chained on a load took the FMA sequencer and waited for a
       beat that an older store held back. An older FP add, which the store's
       commit waited for, found no free sequencer, and the unit hung.
     - A consumer of a load that has not written its whole group takes a
       sequencer only when no older instruction for that pipe waits in its
       queue.
     - Issue unit test ``tb_issue_chain`` (fails on the design before the fix)
   * - S2
     - major
     - A burst that overlapped two outstanding writes on different AWIDs
       could carry only one of their IDs, so the interconnect could apply the
       older write after it and leave stale data.
     - A write that overlaps outstanding writes on two or more AWIDs is held
       until at most one of them remains, and is sent on that AWID.
     - Write ID pool unit test (counterexample of ``store_order.m``); ``store_order.m``
   * - S3
     - major
     - Memory idle was high while a committed store still sat in the store
       buffer, so a host fence passed early and a unit reset could discard a
       committed store.
     - Memory idle is low from the commit of a store until its last write
       has a B response or has been quarantined.
     - ``axi_ids.m`` and ``store_order.m`` (memory-idle property); memory-engine unit test (memory idle after a lost B)
   * - S4
     - major
     - After a unit reset a late response for a quarantined ID could be taken
       as the data of a new load on the reused ID.
     - The quarantine state has its own reset, asserted only with the
       interconnect, so a unit reset keeps quarantined IDs out of the pool.
     - Read and write ID pool unit tests (quarantine kept across a unit-only reset, counterexample of ``axi_ids.m``); ``axi_ids.m``

2 Deviations from the Architecture
==================================

The design departs from the architecture where the following table lists.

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
