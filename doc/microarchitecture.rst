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
     - FP64 and dual FP32 FMA, compare, sign, class, estimate and convert
       pipes, iterative divide and square root
   * - ``ncv_perm``
     - Byte crossbar and two-beat funnel, slides, gathers, compress, scalar
       moves, mask operations, integer and FP reductions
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

A resolve frees its checkpoint at the end of its cycle. Rename receives a
commit from the ROB one cycle after the host gives it, so the commit of an
opener in the cycle of its resolve finds the checkpoint already free. The
ROB checks each host commit against the open checkpoints in the commit cycle
itself and leaves out the tag resolved in that cycle. No datapath depends on
the order of resolve and commit, because a resolve only clears a valid bit
and a commit touches only the retirement map and the free-list write and
committed pointers.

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
entry per cycle. A flush clears only the valid of a selection, so it reaches
neither the pick nor the payload read, and no queue hands over an entry in a
flush cycle.

A scoreboard holds one bit per physical register and beat, set by the
write-back broadcast and cleared when the register is allocated. An issued bit
per register is set when its producer leaves its queue. A streamed entry (ALU,
MUL, FPU) wakes when every register of every source group has its issued bit
and the first beat each source needs is written. The sequencer then requests
each beat only when its scoreboard bit is set, so a consumer never overtakes a
stalled producer. The permutation unit and the address unit read out of
element order, so their entries wait until every source beat is written. A
store leaves the queue on its address operands, and the store-data sequencer
reads its data beat by beat as the data is written. A load leaves the queue
without waiting for its old destination, which the memory unit reads beat by
beat once the scoreboard has each beat (section 9.2).

A load can wait without bound behind an older store that waits for commit,
and every instruction that chains on it, directly or through other chained
producers, waits with it. A streamed instruction with a source that is not
completely written therefore takes a sequencer only when no older instruction
for the same pipe still waits in the queue, because otherwise it could hold
the sequencer that the store's older instruction needs. A dependent chain
loses nothing by this rule, because the older members of the chain have left
the queue when the younger one is selected.
The rule judges a source as written on the stored scoreboard bits only, so a
source whose last beat is broadcast in the cycle of the check counts as
incomplete for one more cycle.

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
A stream compares its register with the broadcast of the one bank that holds
its beat, rather than reading the decoded broadcast, so the write-back port
reaches the read request through a 6-bit compare.
A waiting streamed entry wakes and is selected in the broadcast cycle and
reads its first beat one cycle later. A permutation or address-unit entry
wakes on the stored scoreboard bits, one cycle after the broadcast of its
last source beat, so that the write-back port does not reach the hand-off to
those units. The following table gives the resulting TL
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
     - 2 or more after the last beat
     - 2 or more
     - normal

4.4 Operand streams
-------------------

Each sequencer keeps one stream buffer per source (vs1, vs2, old destination
and mask), which the instructions in its slots share in order. A stream
requests its next beat when the beat is written and the buffer has room for
it beside every read still in flight. All sources of one element group lie in
the same bank, so the streams of a three-source instruction meet in the bank
arbiter, and the stream that wins runs ahead. Each stream reads one beat per
cycle only once the streams sit on different banks, which needs a lead of two
beats between the first and the last stream on top of the two reads in
flight. The following table gives the buffer depths.

.. list-table:: Stream buffer depths
   :header-rows: 1

   * - Sequencer
     - vs1, vs2 and old destination
     - Mask
   * - ALU, MUL
     - 4 beats
     - 2 beats
   * - FPU
     - 6 beats
     - 2 beats
   * - Store data
     - 4 beats
     - none

With four beats the lead does not fit, so the streams fall back into step
after every conflict and a three-source instruction gets four beats in five
cycles. The ALU and MUL sequencers keep four beats, so their forms with three
vector sources (multiply-add, and forms that merge into the old destination)
are limited in the same way.

Each slot keeps, for every stream, a flag that beats are left to read and the
register of its next beat. Both are formed a cycle ahead from the request
count, the granted read only selecting the new values, and every slot looks
up the scoreboard bit of its own next beat. A stream then picks the oldest
slot with beats left and takes that slot's address and written bit, so its
read request starts at flops and not at a search through the slots. The
store-data sequencer looks up the next beat of every stored descriptor in
the same way and picks the head afterwards.

A sequencer counts its free slots without the flush, because no queue hands
over an entry in a flush cycle. A read returning in that cycle counts as
present whether or not it is discarded. The flush therefore does not reach
the ready of a sequencer, and with it the select of a streamed queue.

4.5 Hand-off to the permutation and address units
-------------------------------------------------

The permutation unit and the address unit take a micro-op in its select
cycle and decode it in the same cycle. Each queue keeps the fields it
compares on every entry apart from the payload, which is read through a
one-hot select. The load-store queue is in order, so only its oldest entry
can leave. That entry is found a cycle ahead from the next valid and age
state, and its payload is read through the registered head. The micro-op to
the address unit thus starts at flops and passes one eight-way select, while
the wake-up, the store-data room and the flush reach only the valid. The
permute queue selects its oldest ready entry, which depends on the wake-up of
the cycle, so its payload is read through the pick. Neither hand-off
takes an extra cycle.

4.6 Storage
-----------

An indexed array above 4,096 bits that is read one entry per cycle is built
from register-file macros. No array of the issue unit is above that bound
once the fields that are compared on every entry in every cycle (the ROB
index for the flush, the registers the entry waits on, the first beats and
the pipe bit) are kept apart from the payload. The following table lists the
arrays and the reason each is kept in flops.

.. list-table:: Arrays of the issue unit
   :header-rows: 1
   :widths: 26 14 60

   * - Array
     - Entries x bits
     - Reason for flops
   * - Queue keys, each queue
     - 8 x 99
     - Wake-up, hold rule and flush compare on every entry in every cycle
   * - Integer and multiply/FP payloads
     - 8 x 467
     - 3,736 bits. The sequencer loads the pick in the select cycle.
   * - Permute and load-store payloads
     - 8 x 428
     - 3,424 bits. The unit takes the micro-op in the select cycle.
   * - Sequencer slots
     - 3 x 361
     - Every slot forms its next read in every cycle, and the group former
       reads the current slot
   * - Operand stream buffers
     - 4 or 6 x 262, mask 2 x 262
     - At most 1,572 bits each. The head falls through in the cycle its read
       returns, and every entry is compared with the discarded slots.
   * - Store descriptors and data beats
     - 4 x 59, 4 x 271
     - Every descriptor looks up its next beat, and every entry is compared
       with the flush
   * - Scoreboard
     - 3 x 64
     - Read by every wake-up and stream in every cycle

A payload kept in a macro would add a cycle to every hand-off, because a
macro returns its read data in the cycle after the address.

The sizes above are those of ``NcvCfg``. Three of them are taken from the
unit's ``Cfg`` parameter and can be reduced for the layout, down to two each:
the queue depth (``queue_entries``), the source stream depth of the ALU and
MUL sequencers and the store-data beat buffer (``stream_beats``, the FPU
streams keep two beats more) and the sequencer slots (``sequencer_slots``).
The other sizes are fixed by the shared types. With two-beat streams the
sources of one element group no longer run apart on their shared bank, so a
sequencer forms about one group in two cycles. The reduced unit serves the
layout (``syn/README.rst``).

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

The arbiter resolves the ports above the last winner and all ports side by
side, and the priority mask only selects the result. A bank reads its macros
whenever a port requests it, because the arbiter then always grants. Every
port compares its row with the row in the write stage beside the arbiter,
and the grant picks that result for the write bypass. The write stage is
copied into the bypass register in every cycle, so the grant reaches no wide
enable.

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
These delays were measured by a synthesis of each lane function alone,
outside the make targets, on the RTL of commit 1145869 (integer pipes) and
commit e8d0282 (FP pipes). No make target reproduces them, and they have not
been measured again on later RTL. The other figures are the planning
estimates.

.. list-table:: Pipe stages
   :header-rows: 1

   * - Pipe
     - Queue
     - t_i (ns)
     - Stages
   * - ALU
     - integer
     - 1.08 (measured)
     - 1, plus an operand register
   * - ALU fixed point
     - integer
     - 2.19 (measured, two halves of 1.04 and 1.15)
     - 2, plus an operand register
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

The ALU pipe registers each operand beat before its lanes. The sequencer
builds the beat from its stream buffers in the same cycle, and the unit
budget of an input port (1700 ps) cannot also hold the operand select, the
1.08 ns lane and the old-destination merge. The register adds one cycle from
the operand read to the write but changes neither the throughput nor any
tolerable latency of section 4.3, because a consumer waits for the written
beat.

Each pipe accepts one beat per cycle except the iterative ones, and stalls
only when its result queue toward the register file is full.

The integer unit takes its lane count from ``Cfg.lanes``, which may be 4, 2
or 1. Four lanes are the product and the default, and at four lanes both
pipes are built exactly as described above. With fewer lanes the beat, write
and status ports stay those of the four-lane unit, and each beat is folded
over the lanes in 4 / ``Cfg.lanes`` passes, one per cycle, lanes 0 and up
first. The results of the earlier passes wait in a pass buffer, and the last
pass joins them and completes the beat. The writes, the status, vxsat, the
poison and the flush behaviour are therefore those of the four-lane unit,
and only the throughput drops. The ALU pipe keeps the beat in its operand
register, with ``alu_beat_ready_o`` low, until the last pass has left it.
The multiply pipe raises ``mul_beat_ready_o`` with the last pass, so the
beat is held at the port for the earlier ones. A divide beat runs the
divider once per pass. Only the last pass of a beat waits for room in the
write queue. A unit of fewer lanes is not laid out. At one lane it is
still past what the flow routes, so the layout takes the lane modules
instead (``syn/README.rst``, section 5).

The table below gives the beat intervals of the integer pipes.

.. list-table:: Integer pipe beat interval in cycles
   :header-rows: 1

   * - ``Cfg.lanes``
     - ALU and fixed point
     - MUL
     - DIV
   * - 4
     - 1
     - 1
     - one divider run
   * - 2
     - 2
     - 2
     - two divider runs
   * - 1
     - 4
     - 4
     - four divider runs

The FP unit takes its lane count from ``Cfg.lanes``, which is four in the
full design. A unit of one or two lanes is not laid out, because the layout
takes the lane modules instead (``syn/README.rst``, section 5). Its ports
are those of the full unit, and it
takes each beat in passes of ``Cfg.lanes`` lane words, lowest lanes first.
A pipelined beat enters the stages one pass per cycle and is taken, with
``beat_ready_o``, together with its last pass. A divide or square-root beat
runs its passes one after another in the lane units and is taken when its
last pass starts. The results and flags of the earlier passes wait in a
register at the end of the pipe, and the beat is merged, written and
reported only with its last pass, so results, flags, status and order are
those of the full unit. A flush drops the passes of a discarded beat
wherever it finds them, and the next beat starts again at its first pass.
The following table gives the rates seen by the FPU sequencer, where a
divide time is that of one lane word in the table of pipe stages.

.. list-table:: FP unit rates by lane count
   :header-rows: 1

   * - ``Cfg.lanes``
     - Passes per beat
     - Pipelined beats taken
     - Divide or square-root beat
   * - 4
     - 1
     - one per cycle
     - one divide time
   * - 2
     - 2
     - one every 2 cycles
     - two divide times
   * - 1
     - 4
     - one every 4 cycles
     - four divide times

The sequencer sees the lower rate as a refused beat and holds it. The passes
read the held beat again, which relies on the handshake rule that a refused
beat stays valid and unchanged until it is taken or its instruction is
flushed.

The permutation unit reads its sources through two VRF ports of its own.
Slides pass each destination beat through a two-beat funnel built on a byte
crossbar, which selects any byte of two consecutive source beats. Integer
reductions accumulate one source beat per cycle element-wise in a carry-split
adder, then fold the accumulator in halves down to one element and combine it
with element 0 of vs1.

The permutation unit also takes its lane count from ``Cfg.lanes``. Four lanes
are the product, and a unit of one or two lanes is built only for layout
(``syn/README.rst``, section 5). Its ports, read streams, mask register,
write queue, gather and compress path and the four FP partial-sum slots keep
their full width. Each destination beat of a slide, a scalar move into a
vector, a mask instruction, ``viota.m``, ``vid.v`` or a reduction is built in
4 / ``Cfg.lanes`` passes of ``Cfg.lanes`` lane words, one pass per
cycle and lowest lanes first. The earlier passes wait in a pass buffer, and
the last pass writes the beat and pops its operand beats. The integer
reduction accumulator is one pass wide and takes every pass of each source
beat before it is folded, which gives the same result because the integer
reduction operators are associative and commutative. The FP reduction adder
has ``Cfg.lanes`` lanes and runs each of its beat operations in passes into
the same slots and words, so the order of section 6.1, the results and the
flags are those of the four-lane unit. Gathers and ``vcompress`` are not
folded and run as in the four-lane unit. The rates of the other instructions
are given in the following table, where a widening reduction counts each half
of a source beat as a beat.

.. list-table:: Permutation unit rates by lane count
   :header-rows: 1

   * - ``Cfg.lanes``
     - Cycles per destination beat
     - Cycles per source beat of a reduction, ordered FP sums excepted
     - Cycles per active element of an ordered FP sum
   * - 4
     - 1
     - 1
     - 4
   * - 2
     - 2
     - 2
     - 5
   * - 1
     - 4
     - 4
     - 7

6.1 FP reductions
-----------------

The permutation unit has its own FP adder. Each lane holds one FP64 and two
FP32 adders, and only the adders of the element format take operands. The
adder has three pipeline stages (align, add, normalize and round). It rounds
and handles special values as the FMA does: a NaN result is the canonical NaN, subnormal inputs and
results are handled in full, and every rounding mode and flag is supported.
The same datapath computes the minimum and maximum. FP reductions read vs1
once and vs2 one beat per cycle, and write vd as the integer reductions do.
Element 0 of vd receives the result, and the other elements of the one
destination register follow the tail policy.

Every add is an addition in the element format (FP32 or FP64, FP64 for the
widening forms) rounded with ``frm``. An inactive element, and an element at
or past vl, is skipped. It never enters an add and never raises a flag. The
widening forms convert each active FP32 element exactly to FP64 before it is
added. The conversion raises no flag and keeps the quiet bit of a NaN, so a
signalling NaN stays signalling after it and raises NV at the first add it
meets. Every active element meets at least one add, the last one being the add
of vs1[0], so the result and the flags equal those of ``vfwcvt.f.f.v``
followed by the adds. Scalar vs1[0] is bits [SEW-1:0] of vs1, or bits [63:0]
for the widening forms.

The ordered sums (``vfredosum``, ``vfwredosum``) keep one accumulator that
starts as vs1[0]. The active elements are added to it one at a time in
increasing element index, and each add waits for the previous result.

The unordered sums (``vfredusum``, ``vfwredusum``) keep partial sums P[s][w]
in four slots s of one beat each. A slot is split into words w of the
accumulator width, word w occupying bits [W x w + W - 1 : W x w] of the beat.
Element i goes to the slot and word given in the following table.

.. list-table:: Partial sum of element i
   :header-rows: 1

   * - Form
     - Word width W
     - Group g
     - Word w
     - Slot s
   * - ``vfredusum``, SEW 64
     - 64
     - i div 4
     - i mod 4
     - g mod 4
   * - ``vfredusum``, SEW 32
     - 32
     - i div 8
     - i mod 8
     - g mod 4
   * - ``vfwredusum``
     - 64
     - i div 4
     - i mod 4
     - g mod 4

Group g is source beat g for the single-width forms. For ``vfwredusum`` it
is half g mod 2 of source beat g div 2, the half that the sequencer presents
to the lanes after conversion (section 4.2). Every partial sum starts empty.
Active elements are taken in increasing index. The first one that reaches an
empty partial sum is stored unchanged (after conversion in ``vfwredusum``),
and each later one is added to it, so
P[s][w] = ((x0 + x1) + x2) + x3 for the active elements x0 to x3 of that slot
and word in increasing index.

After the last source beat the partial sums are combined in the order of the
following table. The operation a (+) b is a rounded add when both operands
hold a value. When only one does, the result is that operand unchanged, with
no rounding, no canonicalization and no flag, and when neither does, the
result is empty. An IEEE addition is commutative, canonical NaN included, so
the order of the two operands within a node does not matter.

.. list-table:: Fold of the unordered sums
   :header-rows: 1

   * - Step
     - Operation, for every word w
   * - 1
     - Q0[w] = P[0][w] (+) P[1][w], then Q1[w] = P[2][w] (+) P[3][w]
   * - 2
     - R[w] = Q0[w] (+) Q1[w]
   * - 3
     - R[w] = R[w] (+) R[w + 4] for w < 4 (SEW 32 only)
   * - 4
     - R[w] = R[w] (+) R[w + 2] for w < 2
   * - 5
     - R[0] = R[0] (+) R[1]
   * - 6
     - Result = vs1[0] (+) R[0]

For FP64 step 3 is skipped, so lanes 0 and 2 and lanes 1 and 3 are added in
step 4 and the two sums in step 5. For FP32 step 3 adds the words of lane l
to those of lane l + 2 half by half, step 4 adds lane 1 to lane 0 half by
half, and step 5 adds the upper half of lane 0 to the lower. When no element
is active, R[0] is empty and the result is vs1[0] unchanged without any flag,
as for the ordered sums.

``vfredmin`` and ``vfredmax`` use the slots and the fold of the unordered
sums with the add replaced by the minimum or maximum of ``vfmin.vv`` and
``vfmax.vv``. A NaN, quiet or signalling, loses against a number, two NaNs
give the canonical NaN, -0.0 is below +0.0 and a signalling NaN raises NV. The value and the
flags do not depend on the order. When no element is active, the result is
vs1[0] unchanged without any flag.

The flags of an instruction are the OR of the flags raised by every add,
minimum and maximum it performs. They are reported once, in the
``fflags`` field of its completion. DZ is never raised.

An instruction with vl = 0 completes at allocation, as in section 2, and
writes nothing and raises no flag. A nonzero vstart is illegal (cause 2). The
result is poisoned, and the instruction completes with a hardware error, when
any of the following lane words is poisoned: the lane word holding vs1[0], a
lane word of vs2 holding an active element, or, in a masked form, the lane
word of v0 holding the mask bit of any element below vl.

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

9 Memory system
===============

The memory system has two units. The address unit (``ncv_agu``) turns each
memory instruction into element requests, translates them and allocates load
buffer rows. The memory engines (``ncv_mem``) own the AXI4 port, the load and
store buffers, the read and write ID pools and the watchdog. The two units
talk over one valid-ready channel that carries an instruction header and then
its requests in element order. A transfer stays valid and unchanged until it
is taken, and the memory engines take and drop a transfer whose instruction is
flushed in that cycle.

9.1 Address unit
----------------

The load-store queue issues in program order, and the address unit handles
one instruction's elements at a time. It sends the header straight from the
current instruction, so the first request is generated in the cycle the
header goes out and reaches the channel register one cycle later. Unit-stride,
whole-register and mask accesses are byte runs cut into INCR bursts of at most
four beats that never cross a 128-byte boundary. Strided requests are one beat
each and merge the pieces of consecutive elements that fall in one 32-byte
block, provided the elements cannot overlap and the stride lies between
-64 and 63 bytes, because the header carries seven stride bits for the memory
engines to follow. An element or segment is sent as one piece per block it touches, up to
three for a segment of 64 bytes. Indexed requests name one element piece, and
a gather piece whose block is already being read by a lower piece of the same
access is marked shared and sends no read. The memory engines return gather
data as described in section 9.2 and write scatter and segment store data as
described in section 9.3.

The micro-TLB is fully associative with 16 entries for 4 KiB, 2 MiB and 1 GiB
pages. A miss parks its element in one of two miss slots and later elements
that hit proceed. The last request of an instruction waits until no miss of
it is outstanding, so a younger instruction never starts while an older one
has an untranslated element. A fault is kept as the lowest faulting element.
Past a load fault the remaining bursts still take their rows, and only the
final one is sent, as a skip carrying the last flag.

An element whose mask bit comes from a poisoned v0 word counts as active,
whatever the bit holds, and faults with cause 19. A unit-stride burst that
holds such an element is sent first as a fault request that takes no rows
and is never last (a note), and the burst
is then offered again. When clean active elements lie below the faulting
element, the second request is the body of the burst: the beats below the
faulting element's first byte, plus the beat in which it starts when the
base is not aligned. The body takes the rows of the whole burst. Otherwise
the burst is dropped as after any fault. The note goes first, so the memory
engines hold the fault before any row of the body can be read out, and they
discard the bytes at and past the fault that the last beat of a body holds.
With clean active elements below it, the faulting element is the first
element of the lowest poisoned word at or above the burst, so it is found
by a search over the eight words, and the body length is registered in the
cycle of the note.

The entry count and the miss slots are taken from ``Cfg.tlb_entries`` and
``Cfg.tlb_misses``. The entry count must be a power of two, because the
round-robin victim pointer wraps only there, and the MMU slot field allows
one or two misses. The unit test runs at 16 entries with two misses and at
4 entries with one.

Strided and indexed requests carry a block-aligned address, and each names
its element piece by element and piece number (blocks counted from the
element's first block). The offset field gives the byte at which the element
starts in its first block. Every indexed piece carries it, and so does a
strided request that starts with a later piece, so element byte j of a later
piece lies at block byte offset + j - 32 * piece. The memory engines place
such a piece without its lower piece, which can arrive later when it is parked
on a TLB miss. Unit-stride requests and strided requests that start with the
first piece of an element carry offset 0.

Load rows are taken from the ring tail when a burst is generated, before
translation, so a parked element keeps its place in element order.

The address unit is built from the following blocks.

.. list-table:: Address unit blocks
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ncv_agu``
     - Instruction intake, header, burst kind, row allocation
   * - ``ncv_agu_mask``
     - Mask read from v0, active and poisoned elements and beats
   * - ``ncv_agu_run``
     - Unit-stride burst walk, segment range, lowest active element
   * - ``ncv_agu_stride``
     - Strided walk and merging of pieces in one block
   * - ``ncv_agu_index``
     - Index beat reads, indexed walk and read sharing
   * - ``ncv_agu_tlb``
     - Micro-TLB
   * - ``ncv_agu_miss``
     - Miss slots, MMU requests and TLB fills
   * - ``ncv_agu_chan``
     - Channel register and header hand-off to the memory engines
   * - ``ncv_agu_thermo``, ``ncv_agu_ffs``
     - Thermometer code and find-first-set

9.2 Load path
-------------

A load request takes a read ID from the pool of 48 in the cycle it is
accepted and drives AR in that cycle. Only a request that the bus does not
take at once waits in the AR register, so AR is combinational from the
channel register and the ID pool. The load hold reaches AR only through a
register (section 9.5). This is a timing exception at the AXI port, taken
because the load loop of section 9.7 has no cycle for a register there.

Every R beat (valid, ID, data, response and last) is registered at the entry
of the read engine, before the read ID lookup, as the B response is. The
register is emptied in every cycle, so it needs no skid slot. RREADY is
driven from a flop that is low in reset and high from the first cycle after
it, gated only by the expiry hold of section 9.6, which is formed from
registers. The read-out never holds a beat back. The registered beat is
written with check bits into the load buffer row named by its ID. The
read-out drains the oldest load's destination beats in order and writes the
VRF one beat per cycle.

The following table gives the load stages, counted from the last R beat of a
destination beat, taken from the bus at cycle n, when the read-out is waiting
for it.

.. list-table:: Load stages
   :header-rows: 1
   :widths: 15 15 70

   * - Stage
     - Cycle
     - Work
   * - Request
     - 0
     - Channel transfer taken, load hold checked, read ID allocated, AR
       driven (held in the AR register while ARREADY is low)
   * - R entry
     - n
     - Beat registered
   * - Buffer write and select
     - n + 1
     - Read ID lookup, SECDED encode and row write. The row of the beat is
       compared with the rows the read-out waits for, so the read-out
       selects the destination beat in this cycle, reads both buffer banks
       and finds its bytes and faults. A beat with SLVERR or DECERR is
       selected one cycle later.
   * - Align and write
     - n + 2
     - SECDED decode, funnel shift by the base offset, merge with the old
       destination or ones. The beat is offered to the VRF write port in
       this cycle when the two-entry write queue is empty, and queued
       otherwise.
   * - Status
     - n + 3
     - After the last beat is handed to the VRF, the status goes to the ROB

The load buffer holds 64 rows of 288 bits in two banks of 32 rows, even rows
in one bank and odd rows in the other. Each bank is seven fakeregfile_32x46
columns. A macro read of a row written on the same edge returns the old
contents, so a register holds the beat written in the cycle and replaces the
read data of that row. A destination beat whose data starts at a nonzero base
offset spans two rows, which the read-out reads in one cycle.

The row states (pending, filled, in error, skipped) are registered, and the
read-out selects from them. A row is pending from the AR of its read until
its beat arrives or the read expires. A skip request of a strided or
unit-stride load marks its rows skipped, because no read will come for
them. The address unit takes those rows at the latest in the cycle the
request reaches the load table. A load that has taken no rows names the
row tail in its skip, which can be a live row when the ring is full, so
its skip marks nothing. Each load table entry holds a flag that its load
has taken a row, and the marking tests that flag. The per-load row count
is kept modulo 128 and reads zero after 128 rows of a long strided load,
so it never stands for the flag. The registered R beat reaches the select only through its
row, looked up by ID and compared with the one or two rows of the beat the
read-out waits for. The byte selection and the fault search use the
registered error state alone, so an R beat in error is selected one cycle
after its lookup. The gather stage uses the registered states alone, so a
strided, indexed or segment element is taken at the earliest two cycles
after its last piece is taken from the bus.

A queued beat always goes to the VRF before the beat behind it. While the
queue holds a beat, the aligned beat is pushed behind it, and only an empty
queue lets the aligned beat pass straight to the port. In that case the write
data runs from the buffer macro through the decode, the shift and the merge
to the VRF write port in one cycle.

Rows form a ring. The address unit allocates from the tail, and the read-out
frees every row it has passed. It passes a row only once no read can still
write it, because an R beat is written into the row its ID names, whichever
load holds the row by then. A row keeps its state until it is allocated
again, so the read-out treats a row of the head load as ready only once the
load has taken it. The ring is kept as two counts modulo 128, rows taken and
rows freed, whose difference is the occupancy. Each load table entry records
the taken count at its header, so a flush returns the tail to that count of
the oldest flushed load. A flush of the head load also returns the rows the
head has freed, which leaves the ring empty. Flushed rows go back at once,
because the kill sets the read IDs of the flushed loads draining and their
late beats are dropped by ID, as are those of an expired read (section 9.6). The free row count that the
address unit reads is a registered up/down counter, stepped in every cycle by
the rows taken and the rows freed. Only a flush loads it from the two counts.

The load table holds one entry per load from its header to its last
destination beat. It has 32 entries, one per ROB entry, so a header never
finds it full. Masks (512 bits each) sit in a side table of 8 entries that
only masked loads use, so a ninth masked load in the table waits at its
header. The record and mask of the head load are copied into registers when
the load becomes the head, so the read-out does not go through a table
lookup. The head record is cleared at reset, because the read-out decodes
it in every cycle, also while the table is empty. The records (32 of 179 bits) stay in flip-flops because a flush
compares the ROB ID of every entry and two entries are read in every cycle,
the next head record and the load of the old destination reader. The masks
(8 of 512 bits) stay in flip-flops because they would fill 12
fakeregfile_32x46 columns at a quarter of their depth. The flush search marks
the hit entries and takes the one whose older neighbour is not hit, without a
priority chain over the table. The count of loads left is the distance from
the head to that entry around the ring, taken modulo 32, because the entry
can lie in a slot below the head. The hold on
the pieces of a gather (see below) is registered from the table state of the
next cycle, and a load that leaves counts for one more cycle. Strided loads and gathers are assembled one element per cycle from
their single-beat rows by a gather stage in front of the merge. The stage
walks up to one beat ahead of the read-out and places elements in two beat
registers, one for even and one for odd beats. The elements of beat k + 1 are
therefore taken while beat k leaves the extract stage and goes to the merge.
The beat registers stay in flip-flops because each element writes its own
bytes and a beat is cleared as it leaves, which a macro written whole cannot
do.

A gather records each piece it receives on the channel in an element table
(``ncv_mem_ldindex``). The table has two banks with one entry per element
(512) each, holding the row and block offset of the element's first piece and
the rows of its second and third pieces, in three tables of eight
fakeregfile_128x64 macros each, with a flag per piece in flip-flops. The
flags stay in flip-flops because a bank is cleared whole in one cycle. Only a
segment of more than 32 bytes has a third piece. Gathers take the banks in
turn, and the load table entry keeps the bank of its gather. A flush returns
the next bank to the one the oldest flushed load saw at its header.

Every table and flag array is split into even and odd elements, four macros
per half. In every cycle the gather stage reads the entries of its present
element and of the next one from the registered walk position, and in the
next cycle it picks one of them by whether the walk stepped. The step
depends on the row fill state and the entry just read, so it never reaches a
table address or the recorded flags. Pieces of an unordered gather can
arrive out of element order, and a shared piece names the row of the piece
whose read it shares. The stage takes an element once its pieces are
recorded and their rows are filled. An element that crosses into a second
block whose row is not the next row of the ring takes a second cycle,
because both rows may sit in one buffer bank. The stage frees the rows below
the last row it has read, since a later element can only share that row.
Every row it frees has been read, and is therefore filled. Past a fault it
reads nothing, although reads sent ahead of the fault, for pieces passed by
a lower piece parked on a TLB miss, can still be outstanding. The last
destination beat of a gather therefore waits until no row of the load that
the stage has not freed is pending, because the pop frees them all. The
check is registered, one cycle behind the row states.
The pieces of a gather wait on the channel only while the gather two ahead of
it, which holds the same bank, is still in the load table. Elements at or past the
lowest fault keep the old destination as for the other forms. Because an
active element waits for its own piece or its fault, every fault below an
element is known by the time the element is taken.

The following table lists one entry of the element table.

.. list-table:: Gather element table
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Bits
     - Content
   * - First piece
     - 6 + 5
     - Load row and byte offset in the block
   * - Second piece
     - 6
     - Load row of the next block
   * - Third piece
     - 6
     - Load row of the block after that
   * - Recorded flags
     - 3 per element
     - Set as each piece is taken, cleared with the whole bank when its
       gather leaves the load table or is flushed

Segment loads of every form go through the gather stage, which walks
segments and, inside each segment, its nf + 1 fields, one field element per
cycle. A plain strided or indexed load is walked as a segment of one field,
and a unit-stride segment load as a strided one whose stride is the segment
size S = (nf + 1) << eew. Field f of segment i lies at byte f << eew of the
segment, in the piece that byte falls in, and goes to register group
vd + f * EMUL. The stage keeps two beat registers (even and odd) for each of
up to eight fields, so the read-out takes beat k of every field, field after
field, before beat k + 1 of any. The old destination reader follows the same
order. Rows of a segment are passed once its last field is read, so a
segment load never holds more rows than a plain load of the same pattern.
Rows passed by the walk of a strided, indexed or segment load are freed in
the next cycle, whether or not a beat leaves. The walk completes a field
beat only after the last field of its last segment, which at EEW 8 can need
64 rows, so rows held until the beat leaves could stop the walk for good.

An inactive segment, masked off or at or past the lowest fault, is passed
in one step without a read of its rows. The step waits until the row of its
last piece is taken, because the walk must never pass a row that the address
unit has not allocated. It also waits until every row it passes is
quiet. A quiet row is filled, or it is not pending and no read will come
for it. No read comes for a row marked skipped, for any row once the load's
last request is in, or for a row at or past the fault, because the address
unit sends no read behind a fault. The one read that follows its fault
notice is the body of a burst with a poisoned mask bit, and the walk reaches
the faulting element only after the clean active element below it, which
waits for that body. A row taken but not yet requested can
still get a read from a burst parked on a TLB miss, and a pending row can
be the masked-off block of a burst whose other blocks are active. An active
segment waits for the fill of every field, so the walk passes only quiet
rows. A row returned with a read pending, or a read sent into a row that the
read-out has returned, stops the simulation in the assertions
``a_freed_not_owed`` and ``a_read_into_taken_row`` of ``ncv_mem_readout``.

The walk derives the rows of a strided load from the header alone. A
segment takes one row per block it touches, and the next segment shares its
last row only when stride_small is set and it starts in that block. The
address unit must therefore merge pieces of consecutive segments into one
request only when stride_small is set, which is the case when the stride
lies in [-64, 63] and segments do not overlap. A row count that disagrees with the address unit stops the
simulation in the assertions ``a_walk_rows_taken`` and ``a_walk_rows_match``
of ``ncv_mem_ldgather``.

A load buffer error in any field faults its segment. The walk meets the
segments in order and every field of a segment before the next one, so the
lowest error is known before the first field beat holding that segment is
taken, and every field keeps the old destination from that segment on. A
fault-only-first segment load with a fault past segment 0 trims vl to the
segment. Poisoned words are reported at the lowest poisoned segment, because
field beats leave interleaved.

The following table lists the order in which a segment load with nf = 2 and
EMUL = 1 writes its six destination beats.

.. list-table:: Segment load beat order
   :header-rows: 1
   :widths: 20 20 20 40

   * - Order
     - Field
     - Beat in field
     - Register
   * - 0, 1, 2
     - 0, 1, 2
     - 0
     - vd, vd + 1, vd + 2 (lower half)
   * - 3, 4, 5
     - 0, 1, 2
     - 1
     - vd, vd + 1, vd + 2 (upper half)

Reads outstanding are limited by the 48 read IDs and by the 64 rows, one per
beat in flight. A stream of four-beat bursts therefore keeps at most 16 reads
outstanding, and 48 reads need bursts of about one beat, as page-crossing
loads, strided loads with a block per element and gathers have.

The old destination is read through the unit's own VRF read port into a
four-entry queue that runs ahead of the read-out. Bytes below vstart and at or
past the lowest fault keep the old value. Tail and inactive bytes take ones or
the old value by policy. An R error faults the lowest active element with a
byte in that row as a load access fault. A fault-only-first load with a fault
past element 0 reports a trimmed vl instead. A poisoned word in a loaded
element completes the load with cause 19 at that element.

A load leaves the issue queue without waiting for its old destination, which
lets a gather enter the load table behind the gather that writes its old
group. The reader takes each old beat only once the issue scoreboard has it
stored, one cycle after its write-back broadcast, and places the read in a
request register. The queue room is tested as that register fires, which
keeps one beat per cycle with four entries. The producer of an old
destination is older than the load. A flush that discards the producer
therefore discards the load as well, and a producer that is itself a load is
ahead in the load table and is read out first. A waiting load never holds a
table entry or buffer row that its producer needs. A read of a beat that is
not stored stops the simulation in the assertion ``a_old_read_written`` of
``ncv_mem_ldold``.

The load path is built from the following blocks.

.. list-table:: Load path blocks
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ncv_mem_rdeng``
     - Read ID allocation, AR, R entry register, R beats into the load
       buffer, row states
   * - ``ncv_mem_ldtable``
     - Load table, mask side table, channel faults and rows per load,
       element table bank owner
   * - ``ncv_mem_readout``
     - Read-out select, byte selection, row ring and free row counter
   * - ``ncv_mem_ldold``
     - Old destination reads ahead of the read-out
   * - ``ncv_mem_ldgather``
     - Strided, gather and segment walk and beat assembly
   * - ``ncv_mem_ldindex``
     - Gather element table
   * - ``ncv_mem_ldwb``
     - Align, merge, write queue, status and buffer errors

9.3 Store path
--------------

A store takes a slot in the store table at its header and keeps it until its
last B response. The table has 32 slots and an 8-entry mask side table used
only by masked stores. The masks (8 of 512 bits) stay in flip-flops because
three of them are read in every cycle, those of the two stores a data beat
can belong to and that of the store forming a W beat. A full table holds the
next store header back. The store-data sequencer delivers register beats in
program order, and the first beat of a store waits until its header is in
the table.

The following table lists the store buffers.

.. list-table:: Store buffers
   :header-rows: 1
   :widths: 25 25 50

   * - Buffer
     - Size
     - Content
   * - Store data buffer
     - 64 beats of 288 bits
     - Register beats with check bits, at most 16 per store, in two banks of
       seven fakeregfile_32x46 columns so that a W beat reads its two source
       beats in one cycle
   * - Address queue
     - 512 entries of 78 bits
     - One translated entry per burst, strided block or indexed piece, in
       eight fakeregfile_128x64 macros. A store has at most one entry per
       data byte, so the oldest store always fits. An entry is written in
       the cycle after its request is taken.
   * - Drain job queue
     - 2 entries
     - Address queue entries of committed stores on their way to the write
       engine
   * - Job register
     - 1 entry
     - The drain job waiting for a write ID, with its store's record, write
       limit, data base and region mask
   * - W job queue
     - 4 entries
     - Bursts whose AW has been issued, each with a copy of its store's
       record, write limit and data base, which stay fixed until the store's
       last W beat
   * - W queue
     - 2 beats
     - Formed W beats

The architecture sets the entry at 64 bits, which an indexed piece cannot
fit. Its block takes 51 of the 56 physical address bits, and the piece must
also name its segment (up to 511 at EEW 8), the segment's first byte in its
block (5 bits) and, for a wider segment, which of its blocks it is. An EEW 8
scatter alone has 512 x 32 such pairs of index and byte, so at least 65 bits
are needed however they are packed. The other forms fit in 64 bits, but the
queue has one entry layout. The entry is therefore 78 bits (block, burst
length, first window beat and walk start), held in two columns of
fakeregfile_128x64 macros.

Requests always belong to the newest store header, so the header's record is
also kept in a register of its own, and the request path does not go through
the slot mux. The address queue is kept as a head pointer and a fill count,
and the data buffer as a head and a tail pointer. The address queue keeps a
count rather than a tail because the request ready is taken from it.
Entries and data beats are appended in store order, so a flush keeps those
ahead of the first entry and first beat of the oldest flushed store. The
address queue and the walk start of its entries are in ncv_mem_staq.

A flush takes effect in the store table in its own cycle. Its ROB ID is
compared with every slot in place, without a rotation to the head. The
stores a flush reaches are consecutive in program order, so the oldest of
them is the slot reached whose predecessor is not reached, or the head slot
itself. That slot, as a one-hot vector, selects with an AND-OR the values
held for it: the position of its first data beat, which becomes the data
buffer tail, the mask pointer of its header and the address queue count
that a flush from it leaves. The position is recorded with the first beat.
The count (the entries ahead of the store's first one) is set with the
header and counted down as the drain reads, so no subtraction follows the
select. The slot also selects its distance to the head, to which the
header, data and status counts are cut where they would pass it. Whether a
count passes is compared on every slot ahead of the flush, so no step after
the select depends on the selected distance.

Both counts are checked in simulation against the slots. In every cycle the
address queue count, with the entries the drain has already read of its
current store, must equal the sum of the entry counts of the stores from the
drain slot to the newest header, and the data buffer count must equal the sum
of the beat counts of the stores from the free slot to the newest store with
data. At a flush, the kept entries and beats must equal the same sums over the
stores older than the oldest flushed one. Each store's entries and beats must
start where those of the store before it end, and a first data beat must
belong to the next store header. The oldest flushed store is also found by a
scan of the slots in program order from the head, and the one-hot select,
the values it picks and the cut counts must agree with that scan. The count
held by each slot in the table must equal the distance from the address
queue head to the first entry of its store. Each of the two beat records
must equal the header fields of its slot whenever that slot holds a header.

A store reports its status once its last request and its last data beat are
in. Its write limit (vl, or the trapping element) is registered with the
status, before the store can commit. The lowest active element with a byte
in a poisoned word is found as each beat arrives and is merged into the
store's record in the next cycle, and a status that leaves in that cycle
takes the merged value. The lowest such element of the store completes it
with cause 19 at that element. Only the elements below it reach memory, as for an address
fault, and an address fault at the same element is reported in its place.

A beat belongs either to the next store without data or to the store whose
data is arriving. The header fields that place its poison (EEW, vstart, vl,
mask slot and field size) are held in a register for each of the two, the
element is found for both, and the beat index selects between the results,
so the beat does not select a slot. The next store's record is loaded as the
data count moves and takes a header written for its slot in the same cycle.
A flush that cuts the data count loads the current record from the store
ahead of the oldest flushed one with the same one-hot select.

After the host commits the store, the drain reads its address queue entries
one per cycle. The write engine sends an AW once the write ID pool grants an
ID. A unit-stride store without fields forms each W beat from two data beats,
shifting by the base offset and setting strobes for active elements below the
fault. Every other form is walked one field element per cycle, and each field
element is placed at its byte in the beat with its strobes set when its
element (segment) is active and below the fault. A double-bit error found in
the data buffer sends that W beat with all strobes cleared and is logged in
RAS. The check bits are decoded in the cycle the W beat is formed, and the
event leaves from a register in the next cycle. Poison is not counted again
there, because the VRF read that produced it
was counted. A walked store counts each data word once, however many W beats
read it.

The data of a segment store arrives field after field, each field a group of
EMUL registers, so field f of segment i is read from data beat
(f << s) + ((i << eew) >> 5), where 2^s is the number of beats per field. A
segment of nf + 1 fields of EEW bytes spans at most 64 bytes, so at most three
blocks. The address queue entry of a walked request names where its walk
starts, as the following table gives.

.. list-table:: Walk start of an address queue entry
   :header-rows: 1
   :widths: 25 75

   * - Form
     - Start
   * - Strided, with or without fields
     - Segment elem_first, which starts at walk_pos (base offset plus
       element times stride, modulo 32) in its first block. A request that
       starts with piece p starts 32 p bytes lower and at the first field
       with a byte in its block.
   * - Indexed, with or without fields
     - As strided, with the segment start in its first block taken from the
       request's offset. A piece holds exactly one segment's bytes.
   * - Unit-stride segment
     - The field element holding the burst's first byte, element
       k = reg_offset >> eew of the byte run. Its segment k / (nf + 1) is
       found as (k x R) >> 11 with R = ceil(2048 / (nf + 1)), exact for k
       below 512, in the cycle the request is taken. Its field and start
       follow from the segment's first byte in the write cycle.

The walk of a strided job goes on to the next segment only when the header's
stride_small is set and that segment starts in the same block, because only
then does stride_low hold the stride. The address unit merges pieces of
consecutive segments under the same rule (section 9.1), so a 64-byte segment
at a stride of 64 bytes or more never shares a request with its neighbour,
although it may share a block. A unit-stride segment burst walks its beats in turn and closes a W beat whenever the next
field element starts in the next beat. An element that crosses a block is
placed in two beats, the upper part from a negative start. A strided or
indexed piece ends its job at the block end, and the next piece of the segment
is its own request.

A trap at segment i (address fault, poisoned index or poisoned data) leaves
every field of the segments below i written and nothing from segment i on.
Requests already queued past the trapping segment send their beats with no
strobes.

9.4 Write IDs and ordering
--------------------------

The write ID pool holds 16 IDs and up to 16 writes on the bus. Overlap is
tested on byte strobes within the 128-byte region of a burst. A unit-stride
burst is marked with its active bytes, an indexed piece with the bytes of its
segment in the block, and every other walked request with its whole beats. A
write that overlaps writes on exactly one ID is sent on that ID, so AXI
same-ID ordering keeps overlapping writes in program and element order. A
write that overlaps writes on two IDs waits until one of them remains. A
write that overlaps nothing takes a free ID.

The write engine registers each drain job before the pool sees it, together
with its store's record, write limit, data base and the byte mask of its
region, so the pool compares registered values only. These stay fixed from
commit until the store's last W beat. While a job waits in the register, its
store is reported W busy to the store table. The drain has already passed
the store by then, and the store's data beats and slot would otherwise be
freed under the waiting job.

An ordered scatter sends its pieces in element order, and the drain issues
them in queue order, so two pieces of one store that meet at one address go
out on one ID, the later after the earlier. The pool records a write in the
cycle after its AW is issued, and the next job is checked in that cycle, so
a piece issued directly behind an overlapping piece also sees it. An
unordered scatter may send a piece parked on a TLB miss after higher pieces,
so its repeated addresses are written in no guaranteed order, as the V
specification allows.

A B response is registered before it reaches the pool and the per-store
tracking, so its ID and its store are released one cycle after the response.
The tracking keeps one entry per write on the bus with its store and its
place on the ID, and a store waits for B while any entry names it.

9.5 Load hold
-------------

A load request is held while any store in the store table has a written range
that meets the burst. The range of a store is the bounding block range of its
translated bursts. It is kept from the first request until the last B
response, or until the write times out, which releases the hold. Because the
address unit starts an instruction only after the last request of the one
before, an older store has all its requests in the table when a younger load
request arrives.

The comparison with the store ranges is kept off the AR port. While no store
in the table has a range, a load request goes out without it. While one has, a
load request is compared in its first cycle on the channel, and the result is
registered in the store table and used in the next. A load burst never
crosses a 128-byte boundary, so its last block is formed from its first
without a carry out of the two low bits. A request waiting on the channel stays
unchanged unless a flush comes, which restarts the check, and the table can
only release ranges in that time. A load stream without stores in flight
therefore keeps the loop of section 9.7, and a load behind a store in flight
pays one cycle per request.

9.6 Watchdog and quarantine
---------------------------

A shared prescaler ticks every 16 cycles, and an epoch ends every
``WDOG_LIMIT`` ticks. Each busy ID has a two-bit age that advances at each
epoch, and the ID expires at its second epoch boundary, between one and two
limits after it became busy. The read IDs take the epoch one cycle late, in
step with the registered R beats, so a beat taken from the bus in the cycle
its ID expires still frees the ID. An expired read marks the rows it still
owes filled in error, from the row its next beat would fill to the end of its
burst, so the read-out faults its lowest active element among them. Rows it
has already filled are left alone, because the read-out may have returned
them to the ring and a younger load's read may be pending on them. The
marking comes one cycle after the expiry is picked, when the ID is already
quarantined and delivers nothing, and it is decoded from registers (the
first row, the next row and the burst length). An expired write
is logged with its address, and its holds on younger loads are released.
Either way the ID is quarantined until its late responses free it, a read ID
with its RLAST beat and a write ID with the last B response it owes for its
outstanding writes. A response for a free ID is dropped and counted as
unexpected. A kill sets the busy read IDs of killed loads draining, and they
return to the pool when their last beat arrives.

The pools and the quarantine are reset only with the interconnect. BREADY and
RREADY come from flops that the unit reset clears, and the B and R entry
registers take a response only in a cycle of a handshake at the port, so no
response reaches a pool during a unit reset. An AR or AW that waits for its
ready keeps ``mem_idle_o`` low, and so does a read request at the channel,
which can leave as ARVALID in its own cycle. A unit reset therefore never
withdraws an address from the bus.

Each pool reports one expiry per cycle, lowest ID first. The read pool picks
among busy IDs before the kill compare, and a picked ID whose load is killed
in that cycle is quarantined without a report. The write pool reports only
in a cycle without a B response, because the write engine sends one RAS
class per cycle. While a busy ID has expired and waits for its
report, its pool holds BREADY or RREADY low. No response is taken during the
hold, so no ID is freed or leaves quarantine, and each ID is reported at
most once before the hold ends. One response taken before the hold may still
reach the pool in its first cycle, because the write engine registers B. The
following table gives the bounds, which hold for every ``WDOG_LIMIT``.

.. list-table:: Expiry report bounds
   :header-rows: 1
   :widths: 20 20 30 30

   * - Pool
     - Ready held
     - Hold length, at most
     - IDs reported in one hold
   * - Write
     - BREADY
     - 17 cycles
     - 16
   * - Read
     - RREADY
     - 49 cycles
     - 48

An expired ID is reported before its hold ends, so at most 16 (write) or 48
(read) cycles after it expires. R beats on other IDs never delayed a read
report. The read hold keeps a reported ID from being freed by its late beat,
allocated and expiring again ahead of a higher ID that is still waiting.

9.7 Load-path loop budget
-------------------------

A stream of LMUL 8 loads renames load k + 4 only after load k commits. The
loop from load k's last R beat back to the first AR of load k + 4 must fit in
64 cycles, which the architecture states as 15 + d + a + 40 <= 64 with
d = 5 and a = 3. The following table places each cycle of the loop.

.. list-table:: Load loop
   :header-rows: 1
   :widths: 15 25 60

   * - Part
     - Cycle
     - Work
   * - d
     - 1
     - Last R beat registered at the read engine entry
   * - d
     - 2
     - Read ID lookup, buffer write, read-out select and buffer read
   * - d
     - 3
     - Decode, align and merge, beat offered past the empty write queue,
       VRF write arbitration and encode
   * - d
     - 4
     - VRF macro write, load status
   * - d
     - 5
     - Completion and commit, rename of load k + 4
   * - a
     - 1
     - Issue select
   * - a
     - 2
     - Address unit, TLB compare and burst generation
   * - a
     - 3
     - Channel register, load hold, read ID and AR

The memory engines own cycles 1 to 3 of d, the load status of cycle 4 and the
AR of a. The R entry register takes cycle 1, and an empty write queue
offers the aligned beat in the cycle of the align, so d is 5 cycles and the
loop 15 + 5 + 3 + 40 = 63 cycles. A buffer read after the row is marked
filled, or an AR register behind the channel register, would each add a
cycle to the loop, which is why neither is there. For the same reason the
row of the registered R beat is compared in the cycle of its lookup instead
of being selected from the registered row states (section 9.2). No further
stage may be added on this path.

The following table gives the stream figures of the memory engines alone,
measured by ``make unit-mem`` on commit 27b6203. The whole-unit figures are
the targets of the verification plan, section 5.

.. list-table:: Load stream figures
   :header-rows: 1
   :widths: 45 25 30

   * - Case
     - Figure
     - Make target
   * - vle64 at LMUL 8, 512 beats, 40-cycle memory, memory engines alone
     - 557 cycles
     - ``make unit-mem``
   * - vlse64 at LMUL 8, 1024 elements at a 64-byte stride, memory engines
       alone
     - 1117 cycles
     - ``make unit-mem``
   * - vluxei64 at LMUL 8, 1024 elements over 1 MiB, memory engines alone
     - 1117 cycles
     - ``make unit-mem``

9.8 Sizes from the configuration
--------------------------------

The memory engines take their table, buffer and ID sizes from their ``Cfg``
parameter, which every sub-module receives. The default configuration gives
the sizes stated in the sections above. Every other field of ``Cfg`` must
keep its ``NcvCfg`` value, and the ports keep the types of the default
configuration, so ROB IDs, AXI IDs and load rows cross them at full width.
An elaboration error stops any configuration outside the values below.

.. list-table:: Sizes taken from Cfg
   :header-rows: 1
   :widths: 22 43 35

   * - Field
     - Sizes
     - Values
   * - ``rob_entries``
     - Load table and store table slots, W bursts per store slot
     - Power of two, 2 to 32
   * - ``read_ids``
     - Read ID pool
     - 2 to 48
   * - ``write_ids``
     - Write ID pool and write tracking
     - 2 to 16
   * - ``load_beats``
     - Load buffer rows
     - 64
   * - ``store_beats``
     - Store data buffer
     - Power of two, 16 to 64
   * - ``store_addr_entries``
     - Address queue
     - Multiple of 128, at least 512

The tables keep whole ROB IDs in their entries and find a flush by comparing
them, so a table with fewer slots than the ROB of the default handles every
ID the ports can carry. A ROB of the same depth never sends a load header to
a full load table (assertion ``a_hdr_room``), and a store header waits for a
free slot as at full size. A smaller ID pool drives its IDs on ARID and AWID
with the upper bits zero, and every response must carry an ID the pool has
issued (assertions ``a_r_id_range`` and ``a_b_id_range``).

Two sizes cannot be reduced. A destination beat of 8-bit elements leaves
the read-out only once its 32 elements are in, and each element can take
two rows, so the row ring must hold 64 rows. A store drains only after its
commit, which waits for its last request, so the address queue must hold
one entry for every data byte of a register group. For the same reason the
data buffer must hold the 16 beats of a whole group.

The buffers stay in the same macros at every size. A data buffer of 32
beats has 16 words per bank, which ``ncv_ram_1r1w`` places in the lower
half of the same seven fakeregfile_32x46 columns, so a reduced unit keeps
its 60 macros and leaves the upper words unused.

The unit testbench runs at the default configuration and at a reduced one
for layout (rob_entries 8, read_ids 8, write_ids 4, store_beats 32). The
reduced run keeps at most eight loads in flight, as a ROB of eight entries
would, and expects 8 reads outstanding where the default run expects 48.
Its stream figures are lower and are not targets.
