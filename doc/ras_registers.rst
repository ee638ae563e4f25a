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
     - Number of read and write IDs in quarantine [6:0]. A unit-only reset
       leaves it unchanged, because the quarantine is reset only with the
       interconnect.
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
the memory engines, one tick every 16 cycles (microarchitecture, section
9.6). An outstanding AXI ID expires between one and two limits after it
became busy, so the reset value of 256 ticks gives 4,096 to 8,192 cycles.
A limit of 0 acts as a limit of 1.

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
it is first read. A stored error is not written back corrected, so a word that
holds a single-bit or a double-bit error is counted again on every read. A
double-bit error in one of the data bit pairs (0, 59), (3, 60), (9, 61),
(19, 62), (34, 63), (35, 58), (50, 57) and (55, 56) has the poison syndrome,
so it reads as poison and is not counted. Every other double-bit error counts
as uncorrectable.

4 Error events
==============

Eight event ports feed the block. Each port reports, per cycle, the errors of
at most two classes, and every error it finds is counted in its own class.
The following table lists the ports, their classes and which class is logged
when one port reports two classes in one cycle.

.. list-table:: RAS event ports
   :header-rows: 1

   * - Port
     - Source
     - Classes
     - Logged class when two meet
   * - 0 to 3
     - Register file bank {p[0], b} for register p, beat b
     - ``VRF_CE``, ``VRF_UE``
     - ``VRF_UE``
   * - 4
     - Load buffer read-out
     - ``LDB_CE``, ``LDB_UE``
     - ``LDB_UE``
   * - 5
     - Store buffer read-out
     - ``STB_CE``, ``STB_UE``
     - ``STB_UE``
   * - 6
     - AXI read engine
     - ``RD_TIMEOUT``, ``LATE_RSP``, ``UNEXP_RSP``
     - ``RD_TIMEOUT``
   * - 7
     - AXI write engine
     - ``WR_TIMEOUT``, ``WR_ERR``, ``LATE_RSP``, ``UNEXP_RSP``
     - one class per cycle

The error units are as follows.

- Register file. Every read of a beat decodes its four lane words, and each
  lane word with a corrected error counts one ``VRF_CE`` and each lane word
  with an uncorrectable error one ``VRF_UE``. A beat with both kinds counts
  both. A read that takes its data from a write in the same cycle is not
  decoded and counts nothing. A beat is counted on every read of it, so the
  count of a flipped word depends on how often instructions read that word.
  An element-wise instruction such as ``vadd.vi`` reads each beat of its
  source once.
- Load and store buffers. Each 64-bit buffer word read out for a register
  beat (loads) or a bus beat (stores) counts one error of its class. A beat
  reads at most two buffer rows of four words, and every word of both rows
  is checked and counted, also a word that holds no byte of the access. One
  port therefore reports at most eight errors of a class per cycle. When
  consecutive beats or elements of one access read the same word, only the
  first read counts it.
- Read engine. A read aborted by the watchdog counts one ``RD_TIMEOUT`` if
  its load is live. The expiry of a read whose load was killed counts
  nothing, although its ID is quarantined like any other. The last beat of a
  response on a quarantined ID counts one ``LATE_RSP``, and every beat on a
  free ID of the pool (0 to 47) counts one ``UNEXP_RSP``. A time-out and a
  response error in one cycle are both counted.
- Write engine. An expired write ID counts one ``WR_TIMEOUT`` however many
  writes it owes, and each B response counts at most one of ``WR_ERR``,
  ``LATE_RSP`` and ``UNEXP_RSP``. A time-out is reported in the first cycle
  without a B response, so the write engine never reports two classes in one
  cycle. BREADY is held low while a time-out waits, which bounds that wait
  (``doc/interface.rst`` section 8.3).

5 Counters, status and interrupt
================================

The counter of a class adds every error of that class from every port in
the cycle and saturates at 0xFFFF. There is no other limit, so one cycle can
add 16 to ``VRF_CE`` (four banks of four lanes) or eight to ``LDB_UE``.
Software clears a counter by writing zero. The status bit of a class is set
by any error of that class, including the second class of a port, and stays
set until software writes one to it. ``ras_irq_o`` is high while any status
bit is set whose enable bit is set.

Events are registered on entry. An event presented by a unit in cycle t is
counted, sets its status bits and is logged at the end of cycle t + 1. It is
therefore seen by a read whose access phase is in cycle t + 2 or later, and
``ras_irq_o`` rises in cycle t + 2.

6 First-error log
=================

The log holds the class, location and address of the first error that
arrives while VALID is clear. When several errors arrive in one cycle, the
first is taken from the lowest-numbered port with an event, in the logged
class of that port given in section 4, at the lowest lane or word of that
class. Writing one to VALID clears VALID and OVERFLOW and re-arms the log.
CLASS, ``LOG_LOC`` and ``LOG_ADDR`` keep the previous error until the next
one is captured.

OVERFLOW is set when an error is not recorded in the log. This happens for
an error that arrives while VALID is set, for an error on another port in
the cycle of capture, for the second class of the captured port, and for
every error after the first in the captured class. A capture of a single
error leaves OVERFLOW clear.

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

``LOG_ADDR`` holds the physical address of the write for ``WR_ERR``. For
``WR_TIMEOUT`` it holds the address of the oldest of the writes that the
expired ID owes. It is zero for the other classes.

7 Requests that meet
====================

The following table gives the outcome where a register access and an event
meet in one cycle, or where errors meet each other.

.. list-table:: RAS requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Write to ``COUNTc`` in the cycle an error of class c is counted
     - The errors are added to the written value
   * - Write of one to a status bit in the cycle an error of that class is counted
     - The bit stays set
   * - Write of one to VALID in the cycle an error is logged
     - The log is cleared and the error is captured
   * - Two classes on one port in one cycle
     - Both classes are counted and set their status bits, the logged class
       of section 4 is captured and OVERFLOW is set
   * - Corrected and uncorrectable lanes in one register file beat
     - ``VRF_CE`` adds the corrected lanes and ``VRF_UE`` the uncorrectable
       ones, ``VRF_UE`` is logged at its lowest lane and OVERFLOW is set
   * - Events on several ports in one cycle with VALID clear
     - Every error is counted, the lowest-numbered port is captured and
       OVERFLOW is set
   * - Read of a register that an event changes at the end of the access cycle
     - The read returns the value before the change

8 Verification
==============

``make unit-ras`` (``make -C dv/unit/ras test``) runs the unit test of the
block against a cycle model written from these tables. It checks the reset values with an access in the
first cycle after reset, every offset of the window for ``PSLVERR``, byte
strobes, write-one-to-clear, saturation, the log and its overflow, the cases
of section 7, random traffic with two classes per port and a reset in
mid-traffic. The collisions of section 7 are also checked against fixed values
derived from this document: two classes on the read engine port, a register
file beat with two corrected and two uncorrectable lanes, eight errors of a
class in one event, 16 errors from four banks in one cycle, and 120 errors of
one class in one cycle. The test drives the event ports directly. The register
file banks and the memory engines that produce the events are run in the
top-level tests. The following table lists the top-level tests of the RAS
block.

.. list-table:: Top-level RAS tests
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Content
   * - ``reset_apb``
     - Reset values from an access in the first cycle after reset,
       read-back and ``PSLVERR`` on an unmapped offset
   * - ``secded_single``, ``secded_double``
     - One corrected and one uncorrectable register file word, counted and
       logged with register, beat and lane
   * - ``ras_collisions``
     - Corrected and uncorrectable lanes in one register file beat, and more
       than seven errors of one class in one cycle from the four banks
   * - ``ldb_single``, ``ldb_double``, ``ldb_double_first``,
       ``stb_single``, ``stb_double``
     - One flipped word in each buffer, counted and logged with row and lane
   * - ``ldb_double_unused``
     - An uncorrectable load buffer word that no active element takes a byte
       of, counted as ``LDB_UE`` without a trap
   * - ``ldb_two_classes``, ``buffer_collisions``
     - Two classes and eight errors in one buffer event
   * - ``watchdog``
     - ``RD_TIMEOUT``, quarantine, ``LATE_RSP`` and the interrupt
   * - ``lost_write``, ``lost_write_chained``
     - ``WR_TIMEOUT`` logged with the AWID and the write address, the
       interrupt, quarantine and ``LATE_RSP`` for each released B response
   * - ``ras_log``
     - Misaligned accesses, ``LOG_ADDR_HI`` and a saturated ``WR_ERR``
       counter after a store answered with SLVERR above 4 GiB

The unit test also checks the offsets, reset values and class and counter
masks of ``sw/ncv_ras_regs.h`` at compile time.
