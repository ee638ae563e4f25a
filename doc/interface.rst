==========================================
nanchang-vpu Interface Specification
==========================================

1 Overview
==========

nanchang-vpu is a RISC-V V 1.0 vector unit with VLEN 512 and ELEN 64 that sits
beside one host core. The host decodes vector instructions, executes
``vset{i}vl{i}`` itself and dispatches every other vector instruction to the
unit together with its scalar operands, vtype, vl, vstart and rounding modes.
Instructions are dispatched speculatively. The host later commits each one in
program order, or kills everything younger than a branch tag. The unit reports
a completion for every instruction, in program order, with its exception
status, accrued flags and scalar result. Vector memory traffic leaves on one
AXI4 master port after translation through the host MMU. Error reporting and
the watchdog limit sit behind an APB slave.

Every port belongs to the one clock ``clk_i``. The unit is specified for
400 MHz.

2 Parameters
============

The top level ``ncv_top`` takes the configuration struct and the port structs
as parameters. The defaults are declared in ``ncv_pkg``, and only the default
configuration is supported.

.. list-table:: Top-level parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Content
   * - ``Cfg``
     - ``NcvCfg``
     - VLEN 512, ELEN 64, 4 lanes, XLEN 64, 32/64 registers, 32 ROB entries,
       4 checkpoints, 4 x 8 issue entries, 48 read and 16 write IDs,
       16 TLB entries, 2 TLB miss slots, 64-beat load and store buffers,
       512-entry store address queue, 56-bit physical and 64-bit virtual
       address, 256-bit AXI data
   * - ``dispatch_req_t``
     - ``ncv_dispatch_req_t``
     - Dispatch payload (section 4)
   * - ``cmpl_t``
     - ``ncv_cmpl_t``
     - Completion payload (section 6)
   * - ``mmu_req_t``, ``mmu_rsp_t``
     - ``ncv_mmu_req_t``, ``ncv_mmu_rsp_t``
     - Translation request and response (section 7)
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``ncv_axi_req_t``, ``ncv_axi_rsp_t``
     - AXI4 master channels (section 8)
   * - ``apb_req_t``, ``apb_rsp_t``
     - ``ncv_apb_req_t``, ``ncv_apb_rsp_t``
     - APB slave (section 9)

A store buffer beat is 256 bits, half a vector register. A store with
vstart < vl takes two beats for each register of its source group, whatever
vl, so 32, 16 and 8 stores at LMUL 1, 2 and 4 fit in the buffer while the
write channels stall. At most eight of the stores held can be masked.

3 Ports
=======

The following table lists every port of ``ncv_top``.

.. list-table:: Port list
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Unit reset, active low, asynchronous assertion
   * - ``axi_rst_ni``
     - in
     - 1
     - Reset of the AXI ID quarantine state, asserted together with the
       interconnect's reset
   * - ``dispatch_valid_i``
     - in
     - 1
     - Dispatch request valid
   * - ``dispatch_ready_o``
     - out
     - 1
     - Dispatch request accepted when high with valid
   * - ``dispatch_req_i``
     - in
     - ``dispatch_req_t``
     - Instruction and operands
   * - ``commit_i``
     - in
     - 1
     - Commit the oldest reported, uncommitted instruction
   * - ``kill_valid_i``
     - in
     - 1
     - Kill request
   * - ``kill_all_i``
     - in
     - 1
     - With ``kill_valid_i``: kill every uncommitted instruction
   * - ``kill_tag_i``
     - in
     - 2
     - With ``kill_valid_i`` and not ``kill_all_i``: branch tag to kill from
   * - ``resolve_valid_i``
     - in
     - 1
     - Branch resolved as predicted
   * - ``resolve_tag_i``
     - in
     - 2
     - Tag of the resolved branch
   * - ``cmpl_valid_o``
     - out
     - 1
     - Completion valid
   * - ``cmpl_ready_i``
     - in
     - 1
     - Completion taken when high with valid
   * - ``cmpl_o``
     - out
     - ``cmpl_t``
     - Completion payload
   * - ``mmu_req_valid_o``
     - out
     - 1
     - Translation request valid
   * - ``mmu_req_ready_i``
     - in
     - 1
     - Translation request taken
   * - ``mmu_req_o``
     - out
     - ``mmu_req_t``
     - Virtual page, access type, miss slot
   * - ``mmu_rsp_valid_i``
     - in
     - 1
     - Translation response valid (no backpressure)
   * - ``mmu_rsp_i``
     - in
     - ``mmu_rsp_t``
     - Physical page, page size, permissions, fault
   * - ``tlb_flush_i``
     - in
     - 1
     - Invalidate every micro-TLB entry
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 AW, W, AR channels and B, R ready
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 B, R channels and AW, W, AR ready
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB request
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB response
   * - ``ras_irq_o``
     - out
     - 1
     - RAS interrupt, level, high while an enabled status bit is set
   * - ``mem_idle_o``
     - out
     - 1
     - Memory idle (section 10)

3.1 Port timing
---------------

Every port is timed against the rising edge of ``clk_i``, and the budgets
below apply to every data port, the resets included. The integrator must
deliver each input and take each output within them. They are the input and
output delays of ``syn/constraint.sdc``, against which the linked netlist is
timed (``syn/README.rst``).

.. list-table:: Port timing budgets at 400 MHz
   :header-rows: 1
   :widths: 30 15 55

   * - Budget
     - Value (ps)
     - Meaning
   * - Input arrival, latest
     - 750
     - An input may settle up to 750 ps after the edge.
   * - Input hold, earliest change
     - 200
     - An input holds its value until at least 200 ps after the edge.
   * - Output required, latest
     - 750
     - Every output is settled 750 ps before the next edge.
   * - Output hold
     - 50
     - Every output holds its value until at least 50 ps after the edge.
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
     - Cell assumed to drive every input
   * - Output load
     - 2 fF
     - Load assumed on every output

4 Dispatch
==========

An instruction is transferred when ``dispatch_valid_i`` and
``dispatch_ready_o`` are both high at a clock edge. The host must hold the
payload stable while valid is high and ready is low, except after a cycle with
a kill or a commit, when it may withdraw or replace the waiting instruction,
and after a resolve or kill, when it must remove the tag it resolved or
killed from the tag set of the waiting instruction. The unit accepts at most
one instruction per cycle. ``dispatch_ready_o`` is low during reset and until
the register file has been cleared. The clear takes 32 cycles and starts when
the two-cycle reset synchronizer releases, and ``dispatch_ready_o`` rises
after the 35th rising edge of ``clk_i`` that follows the release of
``rst_ni``.

.. list-table:: Dispatch payload (``ncv_dispatch_req_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``insn``
     - 32
     - Instruction word (major opcode OP-V, LOAD-FP or STORE-FP)
   * - ``rs1``
     - 64
     - x[rs1], or f[rs1] for .vf forms (FP32 values NaN-boxed as the host
       holds them)
   * - ``rs2``
     - 64
     - x[rs2] (stride of strided memory forms)
   * - ``vtype``
     - 9
     - {vill, vma, vta, vsew[2:0], vlmul[2:0]} from the host's vtype CSR
   * - ``vl``
     - 10
     - vl CSR
   * - ``vstart``
     - 9
     - vstart CSR
   * - ``frm``
     - 3
     - frm CSR
   * - ``vxrm``
     - 2
     - vxrm CSR
   * - ``tags``
     - 4
     - Checkpoint tag set

Every instruction that survives to completion is reported exactly once, in
program order, so the host matches each completion to its oldest unreported
surviving instruction. The ROB index in the completion is the entry the
instruction occupied. Indices are given in rename order, modulo 32, and the
first instruction after a reset takes index 0. After a kill the sequence
continues from the oldest discarded entry.

The unit decodes and checks every instruction. An illegal instruction
completes with cause 2 and has no other effect. The legality rules are those
of the RISC-V V extension 1.0 (sections 3 to 7 and the instruction
descriptions), with these choices of the implementation.

* Every FP operand must be FP32 or FP64, so an FP instruction at SEW 8 or
  16 is illegal. The exceptions are the conversions whose only FP operand is
  2*SEW wide, which are legal at SEW 16 (``vfwcvt.f.xu.v``,
  ``vfwcvt.f.x.v``, ``vfncvt.xu.f.w``, ``vfncvt.x.f.w``,
  ``vfncvt.rtz.xu.f.w`` and ``vfncvt.rtz.x.f.w``).
* Every vector FP instruction (funct3 OPFVV or OPFVF, including moves,
  compares and ``vfmv.f.s``) is illegal when ``frm`` is 5, 6 or 7, also at
  vl = 0. The V extension reserves this case.
* ``vset{i}vl{i}`` encodings are illegal in the unit.
* Encodings of later extensions (Zvfh, Zvbb, Zvfbfwma) are illegal.
* Reductions, ``vcpop.m``, ``vfirst.m``, ``vmsbf.m``, ``vmsif.m``,
  ``vmsof.m``, ``viota.m`` and ``vcompress.vm`` are illegal when vstart is
  not 0, as the V extension requires. Every other instruction accepts any
  vstart and runs from it.

An instruction with vl = 0 or vstart >= vl allocates no register, writes no
vector register and completes with vstart 0. Scalar results are still
returned: ``vmv.x.s`` and ``vfmv.f.s`` return element 0 of vs2 whatever vl is,
``vcpop.m`` returns 0 and ``vfirst.m`` returns all ones. Whole-register loads,
stores and moves ignore vl. Agnostic tail and inactive elements are written
with all ones. Mask destinations are always tail-agnostic. Elements below
vstart are prestart elements and keep their values, also for ``vmv.s.x`` and
``vfmv.s.f``. A scalar move restarted with 0 < vstart < vl therefore leaves
element 0 alone and writes the agnostic tail from element vstart on.

A fault-only-first load traps only on a fault at element 0. A page or access
fault at a later element i raises no exception and trims vl to i, while a
hardware error (cause 19) traps at any element. A load that traps at element
i, or is trimmed to vl = i, writes the elements below i as the same load with
vl = i would. Every element of the destination group from i on keeps its old
value, whatever the tail and mask policies, in every field of a segment load.
A load whose data word is found uncorrectable in the load buffer is the
exception, because its data has arrived. It writes its whole destination as
it would without the error, writes poisoned every 64-bit destination word
that takes a byte of the failing buffer word (section 6), and traps with
cause 19 at the lowest active element that has a byte in that word. A
fault-only-first load does the same at any element and does not trim vl. A
poisoned index or mask word is handled as a fault at its element, as above.
A store that traps at element or segment i writes every field of the
segments below i and no byte of segment i or above. Its bursts that entered
the store address queue before the trap was found are still sent, with
strobes only for bytes below segment i. After a poisoned data word these are
all its bursts, and after an address fault those translated ahead of the
faulting one.

5 Commit, kill and resolve
==========================

5.1 Branch tags
---------------

The host has four branch tags. On the first vector instruction after it
predicts one or more branches, it sets the bit of each of their tags in the
dispatch tag set. The unit stores the one rename snapshot taken before that
instruction in every checkpoint named. It cannot tell which of these
branches is older, so a kill of one of their tags frees the checkpoints of
all of them (section 5.2). A host that still holds one of those branches
sets its tag again on the next instruction it dispatches, or a later kill of
that tag has no effect. The host reuses a tag only after it has resolved or
killed it. It commits an instruction only once it has resolved every tag
that the instruction carried, in an earlier cycle or in the cycle of the
commit, and it never kills a tag whose instruction it has committed.

5.2 Operations
--------------

The following table gives the effect of each host operation.

.. list-table:: Host operations
   :header-rows: 1

   * - Operation
     - Inputs
     - Effect
   * - Commit
     - ``commit_i``
     - Commits the oldest instruction that has been reported and not yet
       committed. The commit may come in the cycle the completion is taken.
       A commit with no such instruction is a host error.
   * - Kill by tag
     - ``kill_valid_i``, ``kill_tag_i``
     - Discards the instruction that opened tag T and every younger
       instruction, restores the rename map from checkpoint T and frees
       every checkpoint opened by that instruction or a younger one.
   * - Kill all
     - ``kill_valid_i``, ``kill_all_i``
     - Discards every uncommitted instruction and frees every checkpoint.
   * - Resolve
     - ``resolve_valid_i``, ``resolve_tag_i``
     - Frees checkpoint T. The instructions that carried T are unaffected.

A kill discards the instruction's register writes, its pending loads and its
buffered store data. Its AXI read IDs are reclaimed only when their responses
arrive (section 8.3). A discarded instruction is never reported.

5.3 Operations in one cycle
---------------------------

Commit, resolve and kill have inputs of their own, and the host may use all
three in one cycle. The unit applies the resolve first, then the commit,
then the kill or kill-all. An instruction dispatched in the same cycle is
younger than all three (section 12).

The following table gives the outcome of every combination. A trap commit
is the commit of an instruction whose completion carries an exception, a
hardware error or a trimmed vl (section 5.4).

.. list-table:: Commit, resolve and kill in one cycle
   :header-rows: 1

   * - Combination
     - Outcome
   * - Commit and resolve
     - The resolve frees checkpoint T, then the oldest reported instruction
       is committed. It may be the instruction that opened T, provided every
       other tag it carried was resolved earlier.
   * - Commit and kill by tag
     - The commit applies first. The kill then discards the opener of T and
       every younger instruction.
   * - Commit and kill-all
     - The commit applies first, and the kill-all discards every other
       uncommitted instruction.
   * - Resolve and kill by tag, two tags
     - Both apply. If the opener of the resolved tag is younger than the
       opener of the killed tag, the kill discards it as well.
   * - Resolve and kill-all
     - The kill-all frees every checkpoint, the resolved one included.
   * - Commit, resolve and kill or kill-all
     - Resolve, commit and kill apply in that order, as in the rows above.
       The committed instruction may be the opener of the resolved tag.
   * - Trap commit with a resolve, a kill, a kill-all or a resolve and a
       kill
     - The trap commit discards every younger instruction and frees every
       checkpoint, so the resolve and the kill have no further effect. The
       committed instruction may be the opener of the resolved tag. With a
       kill-all the host must not dispatch in that cycle (section 12).

Two combinations are not allowed. The host must not resolve and kill the
same tag in one cycle, because a branch has one outcome. It must not commit
the instruction that opened the tag it kills in that cycle, because the kill
discards that instruction. The unit's behaviour is not defined for either.

5.4 Commit of an instruction with an exception
----------------------------------------------

Reporting stops after an instruction whose completion carries an exception, a
hardware error or a trimmed vl, and resumes only when the host commits or
kills it. Committing such an instruction keeps its partial state (elements
below the reported vstart, or the trimmed vl elements), restores the rename
map from the committed state and discards every younger instruction. Every
instruction dispatched up to and including the cycle of that commit is
discarded, and the host redispatches them afterwards with the new vstart or
vl.

5.5 Progress
------------

An instruction in the unit waits only for older instructions, for the host
and for the AXI and MMU responses. A load can wait until an older store has
been committed and written (section 8.2), and reporting stops behind an
instruction with an exception until the host commits or kills it
(section 5.4). The host must therefore follow two rules, or the unit can
stall for good.

* The host resolves or kills every tag without waiting for the completion
  of the instruction that opened it or of any younger instruction.
* The host commits every reported instruction whose tags are resolved
  without waiting for the completion of a younger instruction.

A branch that tests a vector result (the scalar of ``vfirst.m``, for
example) depends only on instructions older than the one that opens its tag,
so it meets the first rule.

6 Completion
============

Completions are reported in program order on a valid-ready interface. An
instruction is reported only after its last vector register read and its last
vector register write, and once no exception can still arise for it. A store
is reported once every element is translated and all its data and addresses
are buffered. Nothing of a store reaches AXI before it is committed.

.. list-table:: Completion payload (``ncv_cmpl_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``rob_idx``
     - 5
     - ROB index of the instruction
   * - ``exc``
     - 1
     - Exception or hardware error
   * - ``cause``
     - 5
     - 2 illegal instruction, 5 load access fault, 7 store access fault,
       13 load page fault, 15 store page fault, 19 hardware error
   * - ``vstart``
     - 9
     - Element index of the fault when ``exc`` is set, otherwise 0. For
       cause 2 the field is 0 and the host leaves its vstart CSR unchanged.
       For cause 19 it is the faulting element of a memory access, and 0 for
       every other instruction, whose destination is written whole.
   * - ``vl_trim``
     - 1
     - Fault-only-first load trimmed vl
   * - ``vl``
     - 10
     - New vl when ``vl_trim`` is set
   * - ``fflags``
     - 5
     - FP flags raised by this instruction (NV, DZ, OF, UF, NX)
   * - ``vxsat``
     - 1
     - Fixed-point saturation raised by this instruction
   * - ``hw_err``
     - 1
     - Hardware error (cause 19)
   * - ``scalar_valid``
     - 1
     - ``scalar`` holds a result for x[rd] or f[rd]
   * - ``scalar``
     - 64
     - Scalar result (FP32 results NaN-boxed)

The host accrues ``fflags`` and ``vxsat`` into its CSRs when it commits the
instruction. A hardware error is reported when an instruction consumed a word
whose SECDED check found a double-bit error. Its destination is committed
poisoned. When the poisoned word supplied an address, index or mask bit of a
memory access, the element is handled as a fault with cause 19: no AXI
transaction is sent for it and vstart is its index. A store whose data word
is poisoned completes with cause 19 at the lowest active element that has a
byte in that word. Only the elements below it are written to memory, and an
address fault at the same element is reported instead of the hardware
error.

7 Translation
=============

The unit translates through a 16-entry micro-TLB. A miss sends a request to
the host MMU on a valid-ready interface. A request stays valid and unchanged
until it is taken, also across a kill or a TLB flush. Up to two misses are
outstanding, one per slot. Responses return on ``mmu_rsp_valid_i`` without
backpressure, in any order, each naming its slot.

.. list-table:: MMU request (``ncv_mmu_req_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``vpn``
     - 52
     - Virtual page number (virtual address bits 63:12)
   * - ``store``
     - 1
     - Write access
   * - ``slot``
     - 1
     - Miss slot

.. list-table:: MMU response (``ncv_mmu_rsp_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``slot``
     - 1
     - Miss slot of the request
   * - ``ppn``
     - 44
     - Physical page number (bits 55:12). For 2 MiB and 1 GiB pages the
       low bits are ignored.
   * - ``size``
     - 2
     - 0 4 KiB, 1 2 MiB, 2 1 GiB
   * - ``perm_r``, ``perm_w``
     - 1 each
     - Granted read and write permission
   * - ``fault``
     - 2
     - 0 none, 1 page fault, 2 access fault

The unit sends virtual address bits 63:12 unchanged and checks none of
them. The MMU must fault every address that its translation mode does not
map, non-canonical addresses included, and must return a PPN that fits in 44
bits.

A response with a fault is not entered in the TLB. An access without the
granted permission is a page fault. ``tlb_flush_i`` invalidates every entry in
the cycle it is high. A response to a request issued before a flush is still
used for its parked element, but is not entered in the TLB.

8 AXI4 master
=============

8.1 Transactions
----------------

The port is 256 bits wide with a 56-bit address. Every transaction is an INCR
burst of one to four 32-byte beats (AxSIZE 5), aligned so that it never
crosses a 128-byte boundary or a 4 KiB page. Partial beats carry byte strobes.
AxCACHE, AxPROT, AxQOS and AxLOCK are driven as 0.

Reads take ARID 0 to 47 from a free pool. Writes take AWID 0 to 15. A read
ID is not reused until its response has arrived, including after a kill.
Responses on different IDs may return in any order and interleave on R.

8.2 Ordering
------------

Loads and stores are ordered as the RISC-V V extension requires for one hart.
Elements of one instruction may be accessed in any order, except that ordered
indexed stores reach memory in element order. Active elements of a strided
access share a beat only when their bytes do not overlap, so each is accessed
once even at a zero stride, except that with rs2 = x0 the elements inside one
32-byte block are accessed as one beat.

.. list-table:: Requests on one address
   :header-rows: 1

   * - Case
     - Outcome
   * - Load younger than a store to an overlapping byte
     - The load request waits until the store's write has its B response,
       or the write has timed out (then the order is not guaranteed and the
       time-out is logged).
   * - Load younger than a store with an element not yet translated
     - The load request waits until every element of the store is
       translated.
   * - Store younger than a load
     - The store is written only after commit, so after the load's data was
       returned.
   * - Two writes to overlapping bytes (repeated scatter addresses, adjacent
       stores sharing a block)
     - The later write is sent on the AWID of the earlier outstanding write,
       so AXI same-ID ordering applies them in program order. A write that
       overlaps outstanding writes on two or more AWIDs is held until at most
       one of them is still outstanding.
   * - Two loads to one address
     - No order between them is guaranteed or needed.

8.3 Errors and the watchdog
---------------------------

RRESP SLVERR or DECERR makes the lowest active element of that beat a load
access fault (cause 5), precise, with vstart at that element. BRESP SLVERR or
DECERR cannot be precise, because the store has committed. It is logged in the
RAS block and raises the interrupt if enabled.

Every outstanding ID is aged by the watchdog. Its limit is an APB register.
An expired read of a live load faults its element as a load access fault,
and an expired read whose load was killed is not reported. An expired write
is logged with its address, and the loads it held are released. In every
case the ID is quarantined, and only its late responses free it. A read ID
returns to the pool with its RLAST beat, and a write ID with the last of the
B responses it still owes. A response for an ID that is draining after a
kill is dropped and frees the ID.

The interconnect must not return RID 48 to 63 or BID 16 to 63, because AXI4
lets a slave answer only IDs it received. The unit's behaviour for them is
not defined. A response on any other free ID is dropped and counted as
unexpected.

While an expired ID waits to be reported, BREADY (writes) or RREADY (reads)
is held low. BREADY is held for at most 17 cycles and RREADY for at most 49
cycles in a row, and every expired write ID and every expired read ID of a
live load is reported before its hold ends. Outside these holds both are
high from their rise after reset (section 11).

9 APB and RAS registers
=======================

The RAS block is an APB slave with 32-bit data. An access may start in the
first cycle after ``rst_ni`` is released. PREADY stays low during the two
cycles of the reset synchronizer, which adds wait states to such an access.
After that every access takes two cycles (no wait states), and an access to
an unmapped address returns PSLVERR. The register map, the error classes and
the log are specified in the RAS Registers specification and in the C header
``sw/ncv_ras_regs.h``.

10 Interrupt and memory idle
============================

``ras_irq_o`` is high while any enabled RAS status bit is set.

``mem_idle_o`` is high when no AXI transaction of the unit is outstanding,
except quarantined ones, and no committed store has data still in the store
buffer. An AR or AW that the interconnect has not accepted keeps it low, also
after its ID has been quarantined. The store buffer sees a commit one cycle
after ``commit_i``, so with ``commit_i`` high in cycle T for a store,
``mem_idle_o`` is low from cycle T + 2. For a store that sends a write it
stays low until the store's last write has received its B response or been
quarantined. A store that sends no write keeps it low in cycles T + 2 to T + 4
only. Such a store has no active element, or it traps at its first active
element with none of its bursts in the store address queue (section 4). A
store with vl = 0 or vstart >= vl never enters the store buffer and leaves
``mem_idle_o`` unchanged. The host uses ``mem_idle_o`` for fences and before a
unit-only reset, and must not act on it in the two cycles after it commits a
store.

11 Reset
========

``rst_ni`` resets the whole unit except the AXI ID quarantine state.
Its assertion is asynchronous and its release is synchronized inside the
unit. While it is asserted every valid and ready output is low, and no port
accepts a transfer. After release, the APB port accepts an access in the
first cycle. BREADY and RREADY rise at the third rising edge of ``clk_i``
after the release. Dispatch waits until the register file has
been cleared.

``axi_rst_ni`` resets the quarantine state of the AXI IDs. It must be asserted
together with the reset of the interconnect. A unit reset alone is allowed
only while ``mem_idle_o`` is high, which the host reaches with kill-all and by
waiting. Quarantined IDs then stay out of the pool across the unit reset until
their late responses arrive, so a late response can never be taken for a new
transaction.

The host and the MMU drop everything outstanding with the unit at a unit
reset. A response on R or B that is offered during reset waits, because
``r_ready`` and ``b_ready`` are low.

12 Concurrent requests
======================

The following table states the outcome wherever two requests can meet on one
resource in one cycle.

.. list-table:: Concurrent requests
   :header-rows: 1

   * - Case
     - Outcome
   * - Commit, resolve and kill in one cycle
     - The resolve applies first, then the commit, then the kill. Section 5.3
       gives every combination and the two that are not allowed.
   * - Dispatch in the cycle of a resolve, kill or kill-all
     - The instruction accepted in that cycle is younger than the resolve
       or kill. It survives the kill, and a tag it carries opens a new
       checkpoint.
   * - Kill or resolve of a tag held only by an instruction not yet renamed
     - Acts on it there. A kill discards it and every instruction after it.
       A resolve clears the tag from its tag set.
   * - Kill or resolve of a tag that no instruction holds
     - No effect.
   * - Commit of an instruction with an exception, and dispatch in that cycle
     - The dispatched instruction is discarded.
   * - Commit of an instruction with an exception, kill-all and dispatch in
       one cycle
     - Not allowed. The host must not dispatch in that cycle, because the
       unit cannot tell whether the instruction belongs before or after the
       kill.
   * - Same-address store and load
     - Section 8.2.
   * - Repeated scatter addresses
     - Written in element order on one AWID (section 8.2).
   * - Response on RID 48 to 63 or BID 16 to 63
     - Not allowed (section 8.3).
   * - Response for a free ID
     - Dropped and counted as unexpected.
   * - Response for a draining ID
     - Dropped, the ID becomes free.
   * - Response for a quarantined ID
     - Dropped and counted as late. The ID becomes free with its last owed
       response (section 8.3).
   * - TLB flush with a miss outstanding
     - The response completes the parked element but is not entered.
   * - Completion of an instruction in the cycle of a kill that discards it
     - Not offered. ``cmpl_valid_o`` is low for it in the kill cycle.
