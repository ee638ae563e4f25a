=========================================
nanchang-vpu Microarchitecture
=========================================

1 Design
========

The unit processes one 256-bit element group, a beat, per cycle in every
pipe. A 512-bit register holds two beats and an LMUL 8 group sixteen. Lane l
holds bits [64l+63:64l] of every beat, so element i of EEW bytes lies in beat
(i x EEW) / 32 and lane ((i x EEW) mod 32) / 8. One instruction per cycle is
accepted, renamed and entered in the reorder buffer. Execution is out of order
across four issue queues and in order within each pipe's sequencer.

The following table lists the units.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Function
   * - ``ncv_dispatch``
     - Skid buffer, decode into a micro-op, legality, vl and vstart cases,
       branch tags of instructions not yet renamed
   * - ``ncv_rename``
     - Map table, even and odd free lists, group-aware allocation, four
       checkpoints, retirement map
   * - ``ncv_rob``
     - 32 entries in program order, completion reporting, commit, precise
       traps, kill and flush control
   * - ``ncv_issue``
     - Four 8-entry queues, beat scoreboard, wake-up and select, ALU, MUL and
       FPU sequencers, store-data sequencer
   * - ``ncv_vrf``
     - Four banks of fakeregfile macros, read and write arbitration, write
       bypass, SECDED, clear after reset
   * - ``ncv_ialu``
     - ALU with fixed point, 64x64 multiply-accumulate, iterative divider
   * - ``ncv_fpu``
     - FP64 and dual FP32 FMA
   * - ``ncv_perm``
     - Byte crossbar and two-beat funnel, slides, scalar moves, integer
       reductions
   * - ``ncv_agu``
     - Element addresses, micro-TLB and MMU port
   * - ``ncv_mem``
     - AXI4 read and write engines, load and store buffers, ordering,
       watchdog
   * - ``ncv_ras``
     - APB registers, error log, counters and interrupt

2 Instruction flow
==================

The main path is a fixed sequence of registered stages.

.. list-table:: Main pipeline
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - Accept
     - 0
     - Dispatch skid buffer of two entries
   * - Decode
     - 1
     - Micro-op, legality, vl and vstart cases
   * - Rename
     - 2
     - Map reads, allocation and checkpoint. The ROB entry, the queue entry
       and the map are written at the end of the cycle.
   * - Select
     - 3
     - Oldest ready entry per queue, handed to a free sequencer
   * - Read
     - 4, 5
     - Bank arbitration and macro read, then SECDED decode into the operand
       stream
   * - Execute
     - 6 on
     - Pipe stages (section 6)
   * - Write
     - last
     - Write arbitration, ECC encode, macro write, write-back broadcast

An illegal instruction takes a ROB entry that is complete at allocation, with
cause 2, and never issues. An instruction with vl = 0 or vstart >= vl is
handled the same way without an exception. Such an instruction allocates no
register. ``vcpop.m`` and ``vfirst.m`` at vl = 0 complete at allocation with
their scalar results, while ``vmv.x.s`` and ``vfmv.f.s`` issue whatever vl is,
because they must read element 0.

3 Renaming and the reorder buffer
=================================

3.1 Allocation
--------------

Rename maps 32 architectural registers onto 64 physical registers. At reset
vN maps to pN, the even free list holds p32 to p62 and the odd list p33 to p63.
A group of two or more registers alternates parity starting even, popping the
even and odd lists in turn, so consecutive beats of the group visit banks 0,
1, 2 and 3 in turn. A single register takes the fuller list. When a list runs
short, any free register is used, which costs bank bandwidth only. Memory forms
allocate nf + 1 fields of EMUL registers each, at most eight.

The old mapping of every destination register travels with the instruction.
It is the source for elements that the instruction does not overwrite, and it
is released when the instruction commits. Every physical register is free,
mapped or awaiting release in exactly one ROB entry. Rename checks this
partition every cycle with an assertion.

3.2 Checkpoints
---------------

The first instruction renamed with a non-empty tag set opens every checkpoint
in its set with one snapshot of the map and both free-list read pointers,
taken before its own allocation. Restoring the read pointers returns every
register allocated since the snapshot, because releases are pushed at the
write pointers. A retirement map and committed pointers restore state on a
kill-all or after a trap.

3.3 Reporting and commit
------------------------

An entry is done when its unit's status event has arrived and, if it writes a
vector register, the write-back broadcast of its last beat has arrived. The
two may come in either order. Entries are reported in program order.
Reporting stops after an entry with an exception, a hardware error or a
trimmed vl until that entry is committed or killed. A commit frees the old
mappings of the entry's destination and writes the new ones into the
retirement map.

4 Issue and chaining
====================

4.1 Queues and wake-up
----------------------

The integer queue feeds the ALU sequencer, the multiply/FP queue the MUL and
FPU sequencers, the permute queue the permutation unit and the load-store
queue the address unit in program order. Each queue selects its oldest ready
entry per cycle.

A scoreboard holds one bit per physical register and beat, set by the
write-back broadcast and cleared when the register is allocated. An issued bit
per register is set when its producer leaves its queue. A streamed entry (ALU,
MUL, FPU) wakes when every register of every source group has its issued bit
and the first beat each source needs is written. The sequencer then requests
each beat only when its scoreboard bit is set, so a consumer never overtakes a
stalled producer. The permutation unit and the address unit read out of
element order, so their entries wait until every source beat is written. A
store leaves the queue on its address operands, and the store-data sequencer
reads its data beat by beat as the data is written.

A load can wait without bound behind an older store that waits for commit,
and every instruction that chains on it, directly or through other chained
producers, waits with it. A streamed instruction with a source that is not
completely written therefore takes a sequencer only when no older instruction
for the same pipe still waits in the queue, because otherwise it could hold
the sequencer that the store's older instruction needs. A dependent chain
loses nothing by this rule, because the older members of the chain have left
the queue when the younger one is selected.

4.2 Element groups
------------------

A sequencer steps through element groups. Group g holds elements g x E to
(g + 1) x E - 1, where E is 32 divided by the widest EEW in bytes among the
sources and the destination. Each operand arrives as the whole beat of its
group that contains element g x E, together with the 32 mask bits of those
elements and the per-lane poison bits. A widening instruction thus sees each
source beat twice, and a narrowing instruction fills one destination beat
from two groups. Every destination beat is written exactly once.

4.3 Bypass classification
-------------------------

Bypass paths are classified as in the thesis on area-efficient deep-pipeline
latency datapaths (chapter 3), by the tolerable latency TL, the consumer's
read cycle minus the producer's write cycle for the same beat. A path with
TL < 0 is non-causal and stalls in the sequencer. A path with TL = 0 is
timing-critical and is served by the VRF write bypass, which returns a beat
written in cycle t to a read granted in cycle t. A path with TL >= 1 is normal
and reads the bank.

A write accepted by a bank in cycle t is written and broadcast in cycle
t + 1. The scoreboard counts the broadcast in its own cycle, so a stream that
waits for that beat requests it in cycle t + 1 and is served by the bypass.
A waiting queue entry wakes and is selected in the broadcast cycle and reads
its first beat one cycle later. The following table gives the resulting TL
for every producer and consumer. The same values hold at LMUL 1 and at
LMUL 2 or more, because every pipe writes and reads one beat per cycle once
it runs. The write bypass is the only forward. There is no pipe-to-pipe
forwarding network.

.. list-table:: Tolerable latency by producer and consumer
   :header-rows: 1

   * - Producer
     - Consumer
     - TL, first beat
     - TL, later beats
     - Class
   * - ALU, MUL, FMA, FP misc, PERM, load read-out, writing one beat per cycle
     - ALU, MUL, FPU sequencer or store-data sequencer
     - 1
     - 1
     - normal
   * - The same producers after a gap in their writes (result queue full,
       memory latency, divider)
     - ALU, MUL, FPU sequencer or store-data sequencer
     - 1
     - 0 for the beat written while the stream waits, below 0 before it
     - timing-critical (bypass), non-causal (stall)
   * - Any producer
     - PERM, address unit (whole sources)
     - 1 or more after the last beat
     - 1 or more
     - normal

5 Register file
===============

Physical register p, beat b lives in bank {p[0], b} at row p[5:1]. Each bank
holds 32 rows of four 72-bit lane words, 64 data bits and 8 SECDED check
bits. Each lane slice of a bank is two fakeregfile_32x46 macros side by side,
so the register file has 32 macros. A bank performs one read and one write per
cycle. The macro returns read data in the cycle after the address, and a read
of a row written in the same cycle returns the old value.

Fourteen read ports and five write ports share the banks. Each bank grants
one read and one write per cycle with rotating priority. Read data appears on
the port two cycles after the grant, after SECDED decode. Writes are whole
lane words, because every producer merges old values itself.

A single-bit error is corrected in the read path and reported to RAS. A
double-bit error marks the lane word poisoned. Poison travels with the data
through every pipe and buffer. A poisoned result is written with a reserved
check pattern, so a later read sees poison again without a new error count.
The instruction that consumes poison completes with a hardware error.

The register file is cleared to zero with valid check bits in 32 cycles after
reset. Dispatch is held off until the clear is done.

6 Execution pipes
=================

Stage counts follow the thesis's inequality for the fewest stages per
functional unit, P >= t_i / (t - C_i - t_p), with t = 2.5 ns and
C_i + t_p = 0.3 ns. Where the table gives a measured t_i, it is the delay of
the unpipelined lane function after Yosys and ABC mapping onto the ASAP7 RVT
cells at the slow corner, timed by OpenSTA with ideal wires and a 3.9 fF load.
The other figures are the planning estimates.

.. list-table:: Pipe stages
   :header-rows: 1

   * - Pipe
     - Queue
     - t_i (ns)
     - Stages
   * - ALU
     - integer
     - 1.08 (measured)
     - 1
   * - ALU fixed point
     - integer
     - 2.19 (measured, two halves of 1.04 and 1.15)
     - 2
   * - MUL
     - multiply/FP
     - 3.4 (measured)
     - 3
   * - DIV
     - multiply/FP
     - iterative
     - iterative
   * - FMA
     - multiply/FP
     - 10.29 (measured)
     - 5
   * - FP misc and converts
     - multiply/FP
     - 1.02 and 2.58 (measured)
     - 1 and 2, delayed to the FMA depth
   * - FP divide and square root
     - multiply/FP
     - iterative
     - 17 cycles per FP64 element, 19 per FP32 pair
   * - PERM
     - permute
     - 1.8
     - 1 per beat, plus the reduction fold

The FMA needs five stages by the inequality (10.29 / 2.2 = 4.7) and has
them, plus a decode stage ahead and a merge stage behind. The compare,
min/max, sign, class and estimate lane needs one stage and the convert lane
two, but both results ride a delay line to the FMA depth, so every
pipelined FP instruction leaves the pipe in order after the same number of
cycles. The divide and square-root lane uses a radix-4 recurrence with two
steps per cycle. While a divide beat is in flight no other FP beat enters
the pipe.

The inequality allows one fixed-point stage and two multiplier stages. The
fixed-point path keeps two stages, because its 2.19 ns leaves no room for the
operand select and the old-destination merge. The multiplier keeps three,
because a two-stage split would cut the partial-product tree in the middle
of a carry-save level. The divider retires one element per lane every
SEW / 2 + 2 cycles, with all four lanes in parallel.

Each pipe accepts one beat per cycle except the iterative ones, and stalls
only when its result queue toward the register file is full.

The permutation unit reads its sources through two VRF ports of its own.
Slides pass each destination beat through a two-beat funnel built on a byte
crossbar, which selects any byte of two consecutive source beats. Integer
reductions accumulate one source beat per cycle element-wise in a carry-split
adder, then fold the accumulator in halves down to one element and combine it
with element 0 of vs1.

7 vl, vstart and policies
=========================

Elements below vstart keep their old values. Elements at or past vl are tail
elements. Inactive elements are those whose mask bit is 0 in a masked
instruction. Agnostic tail and inactive elements are written with all ones,
undisturbed ones with the old destination value. Mask destinations are always
tail-agnostic. An instruction that does not overwrite every element of its
destination reads the old destination group. Whole-register loads, stores and
moves use the whole group whatever vl is. Mask loads and stores use
ceil(vl / 8) bytes.

8 Traps, kills and flushes
==========================

A host kill, a kill-all and the commit of a trapping instruction all end in a
flush broadcast from the ROB, one cycle after the event. The broadcast names
the oldest discarded ROB entry, or all uncommitted entries. Every unit drops
the matching work in that cycle, including beats in flight in the pipes and
result queues, so ROB ids and registers can be reused in the next cycle.
Rename restores its map at the end of the kill cycle (one cycle later for a
kill-all, so that a commit of the kill cycle reaches the retirement map
first) and renames nothing in the kill cycle and the cycle after it.
Dispatch handles a kill or resolve of a tag held only by an instruction it
has not yet renamed itself, in the kill cycle.
