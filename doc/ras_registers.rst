=============
RAS registers
=============

1 Design
========

The RAS block is an APB slave with 32-bit registers at word-aligned offsets
in a 4 KiB window. It counts and logs the errors that the register file and
the memory engines report, holds the watchdog limit of the memory engines and
drives the level interrupt ``ras_irq_o``. Every access completes in two cycles
(setup and access) without wait states. The first access may start in the
first cycle after ``rst_ni`` is released, and ``PREADY`` stays low during the
two cycles of the reset synchronizer. Read data is taken in the access phase.
A write takes effect at the end of the access phase and honours ``PSTRB``.
``PPROT`` is ignored.

An access to an offset that is not listed below, or to an address that is not
word-aligned, completes with ``PSLVERR`` asserted, reads as zero and changes
nothing. Writes to read-only registers and read-only fields are ignored
without an error. Bits not listed read as zero.

2 Register map
==============

The following table lists the registers. The C header ``sw/ncv_ras_regs.h``
gives the same map for software.

.. list-table:: RAS registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4E43_0100
     - Part 0x4E43 [31:16], major version [15:8], minor version [7:0]
   * - 0x004
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable, bit c for class c [10:0]
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky status, bit c for class c [10:0]
   * - 0x00C
     - ``WDOG_LIMIT``
     - RW
     - 0x0100
     - Watchdog limit [15:0], driven to the memory engines
   * - 0x010
     - ``QUARANTINED``
     - RO
     - 0
     - AXI IDs currently quarantined [6:0]
   * - 0x020
     - ``LOG_STATUS``
     - mixed
     - 0
     - VALID [0] (W1C), OVERFLOW [1] (RO), CLASS [11:8] (RO)
   * - 0x024
     - ``LOG_LOC``
     - RO
     - 0
     - Location of the logged error [15:0]
   * - 0x028
     - ``LOG_ADDR_LO``
     - RO
     - 0
     - Physical address [31:0]
   * - 0x02C
     - ``LOG_ADDR_HI``
     - RO
     - 0
     - Physical address [55:32] in bits [23:0]
   * - 0x040 + 4c
     - ``COUNTc``
     - RW
     - 0
     - Error count of class c [15:0], c = 0 to 10

The limit in ``WDOG_LIMIT`` is counted in ticks of the watchdog prescaler of
the memory engines, which their specification defines.

3 Error classes
===============

Each error class has one enable bit, one status bit and one counter, at the
index given in the following table.

.. list-table:: RAS error classes
   :header-rows: 1

   * - Class
     - Name
     - Event
   * - 0
     - ``VRF_CE``
     - Corrected single-bit error in a register file read
   * - 1
     - ``VRF_UE``
     - Uncorrectable error in a register file read
   * - 2
     - ``LDB_CE``
     - Corrected single-bit error in the load buffer
   * - 3
     - ``LDB_UE``
     - Uncorrectable error in the load buffer
   * - 4
     - ``STB_CE``
     - Corrected single-bit error in the store buffer
   * - 5
     - ``STB_UE``
     - Uncorrectable error in the store buffer
   * - 6
     - ``RD_TIMEOUT``
     - Read aborted by the watchdog
   * - 7
     - ``WR_TIMEOUT``
     - Write aborted by the watchdog
   * - 8
     - ``WR_ERR``
     - Write answered with SLVERR or DECERR
   * - 9
     - ``LATE_RSP``
     - Response for a quarantined ID
   * - 10
     - ``UNEXP_RSP``
     - Response for an ID that is not outstanding

A register file word read with the reserved poison check pattern is not an
error event, so a poisoned result is counted once, when the error that caused
it is first read. A word that holds a stored double-bit error is counted on
every read.

4 Counters, status and interrupt
================================

An event may stand for several errors of one class, and up to eight events
(one from each register file bank and four from the memory engines) can
arrive in one cycle. The counter of a class adds all of them and saturates at
0xFFFF. Software clears a counter by writing zero. The status bit of a class
is set by any event of that class and stays set until software writes one to
it. ``ras_irq_o`` is high while any status bit is set whose enable bit is
set.

Events are registered on entry. An event presented by a unit in cycle t is
counted, sets its status bit and is logged at the end of cycle t + 1. It is
therefore seen by a read whose access phase is in cycle t + 2 or later, and
``ras_irq_o`` rises in cycle t + 2.

5 First-error log
=================

The log holds the class, location and address of the first event that
arrives while VALID is clear. Writing one to VALID clears VALID and OVERFLOW
and re-arms the log. CLASS, ``LOG_LOC`` and ``LOG_ADDR`` keep the previous
error until the next one is captured. OVERFLOW is set when an error is not
recorded in the log. This happens for an event that arrives while VALID is
set, for a second event in the cycle of capture, and for an event that stands
for more than one error.

The location format depends on the class, as given in the following table.

.. list-table:: Log location format
   :header-rows: 1

   * - Classes
     - ``LOG_LOC``
   * - ``VRF_CE``, ``VRF_UE``
     - Physical register [8:3], beat [2], lane [1:0]
   * - ``LDB_CE`` to ``STB_UE``
     - Buffer row [7:2], lane [1:0]
   * - ``RD_TIMEOUT`` to ``UNEXP_RSP``
     - AXI ID [5:0]

``LOG_ADDR`` holds the physical address for the bus classes that carry one
and is zero for register file errors. A register file event that covers
several lanes of one beat names the lowest lane and counts every lane. When
one beat has both a corrected and an uncorrectable lane, only the
uncorrectable lanes are reported, and the corrected lane is not counted.

6 Requests that meet
====================

The following table gives the outcome where a register access and an event
meet in one cycle, or where events meet each other.

.. list-table:: RAS requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Write to ``COUNTc`` in the cycle an event of class c is counted
     - The events are added to the written value
   * - Write of one to a status bit in the cycle an event of that class is counted
     - The bit stays set
   * - Write of one to VALID in the cycle an event is logged
     - The log is cleared and the event is captured
   * - Several events in one cycle with VALID clear
     - The event on the lowest-numbered port is captured and OVERFLOW is set
   * - Read of a register that an event changes at the end of the access cycle
     - The read returns the value before the change

7 Verification
==============

``make -C dv/unit/ras`` runs the unit test of the block against a cycle model
written from this table. It checks the reset values with an access in the
first cycle after reset, every offset of the window for ``PSLVERR``, byte
strobes, write-one-to-clear, saturation, the log and its overflow, the cases
of section 6, random traffic and a reset in mid-traffic. The test also checks
the offsets, reset values and class and counter masks of
``sw/ncv_ras_regs.h`` at compile time.
