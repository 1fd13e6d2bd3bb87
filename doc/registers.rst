Registers
=========

Software sees the block through a 4 KiB APB window with 12-bit byte addresses
and 32-bit data. Registers are 32 bits wide and word aligned. Fields wider than
32 bits take two registers, the low word first. The C header ``sw/mtc_regs.h``
carries the same offsets and field masks.

After reset the block is disabled (``CTRL.ENABLE`` = 0), every layout register
is zero and the policy registers hold the reset values listed below. Software
programs the layout, clears the allocation bitmap, runs ``INIT`` (or
``RESTORE`` after a planned reset), and then sets ``CTRL.ENABLE``. While the block is disabled, host requests answer
SLVERR with poison.

Access rules
------------

Every access takes exactly one wait state: ``PREADY`` is low in the first
access cycle and high in the second. A write takes effect in its first access
cycle (``PENABLE`` high, ``PREADY`` low), and that is the cycle meant wherever
an event is said to fall in the same cycle as a write. Writes honour ``PSTRB``
per byte on read-write and RW1C registers, so a status bit in a byte whose
strobe is low is not cleared. On command, pop and clear registers any write
acts, whatever its strobes and data.

``PSLVERR`` is asserted, and the write has no effect, in these cases:

* any access to an address not listed below,
* a write to a layout register while ``CTRL.ENABLE`` is 1 or a ``SAVE`` or
  ``RESTORE`` command is running,
* a write of ``CMD`` while a command is running, or with an unknown opcode,
* a write of ``CMD`` with ``SAVE`` or ``RESTORE`` while ``CTRL.ENABLE`` is 1,
* a write of ``CTRL`` that sets ``ENABLE`` while a ``SAVE`` or ``RESTORE``
  command is running.

Registers marked WC are read-only counters that any write clears. Writes to
read-only registers are ignored and answer OKAY. Write-only registers
read as zero. Address bits 1:0 are ignored.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D54_4301
     - Block identifier ("MTC" and version 1)
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``, bit 1 ``MIGRATE_ENABLE``
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``BUSY`` (a command is running), bit 1 ``LOG_VALID`` (the error
       log holds an entry), bit 2 ``JOBS_BUSY`` (a migration job holds a job
       slot, or a frame or far slot waits in the delayed free path)
   * - 0x00C
     - ``FREE_FRAMES``
     - RO
     - 0
     - bits 25:0, free near frames as counted by the allocator
   * - 0x010
     - ``CMD_PAGE``
     - RW
     - 0
     - bits 26:0, page for ``QUARANTINE`` and ``RELEASE``
   * - 0x014
     - ``CMD``
     - RW
     - 0
     - bits 2:0 ``OP``. A write starts the command, and a read returns the
       last opcode written
   * - 0x018
     - ``CMD_STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bit 1 ``DONE``, bit 2 ``ERROR``, bits 6:4 ``OP`` of the
       last command, bits 10:8 metadata answer status
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - one bit per interrupt class, see below
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same layout as ``IRQ_STATUS``
   * - 0x030
     - ``LOG_HEAD``
     - RO
     - 0
     - head entry of the error log: bits 4:0 ``CODE``, bits 6:5 ``SOURCE``,
       bit 7 ``QUARANTINED``, bits 14:8 ``COUNT`` (entries held, 0 to 64),
       bit 31 ``VALID``
   * - 0x034
     - ``LOG_PAGE``
     - RO
     - 0
     - bits 26:0, page of the head entry
   * - 0x038
     - ``LOG_SYNDROME``
     - RO
     - 0
     - syndrome of the head entry
   * - 0x03C
     - ``LOG_POP``
     - WO
     - 0
     - a write removes the head entry (no effect when the log is empty)
   * - 0x040
     - ``LOG_OVERFLOW``
     - WC
     - 0
     - reports lost because the log was full (saturating)
   * - 0x080
     - ``PAGE_COUNT``
     - Layout
     - 0
     - bits 27:0, host pages served (higher pages answer DECERR)
   * - 0x084
     - ``TABLE_BASE_LO``
     - Layout
     - 0
     - bits 31:4 of the metadata table base, with bits 3:0 read as zero
   * - 0x088
     - ``TABLE_BASE_HI``
     - Layout
     - 0
     - bits 4:0 hold address bits 36:32
   * - 0x08C
     - ``FRAME_BASE_LO``
     - Layout
     - 0
     - bits 31:12 of the near frame base, with bits 11:0 read as zero
   * - 0x090
     - ``FRAME_BASE_HI``
     - Layout
     - 0
     - bits 4:0 hold address bits 36:32
   * - 0x094
     - ``FRAME_COUNT``
     - Layout
     - 0
     - bits 25:0, near frames (class 0 slots)
   * - 0x098
     - ``RING_BASE_LO``
     - Layout
     - 0
     - bits 31:6 of the allocator ring area, with bits 5:0 read as zero
   * - 0x09C
     - ``RING_BASE_HI``
     - Layout
     - 0
     - bits 4:0 hold address bits 36:32
   * - 0x0A0
     - ``BITMAP_BASE_LO``
     - Layout
     - 0
     - bits 31:6 of the allocation bitmap, with bits 5:0 read as zero
   * - 0x0A4
     - ``BITMAP_BASE_HI``
     - Layout
     - 0
     - bits 4:0 hold address bits 36:32
   * - 0x0C0 + 8c
     - ``CLASS_SECTOR_BASE[c]``
     - Layout
     - 0
     - bits 28:0, first far sector of the region of class c (c = 1 to 7,
       so offsets 0x0C8 to 0x0F8)
   * - 0x0C4 + 8c
     - ``CLASS_SLOT_COUNT[c]``
     - Layout
     - 0
     - bits 29:0, slots of class c (offsets 0x0CC to 0x0FC)
   * - 0x100
     - ``LOW_WATERMARK``
     - RW
     - 0
     - bits 25:0, demotions run while free frames are below it
   * - 0x104
     - ``HIGH_WATERMARK``
     - RW
     - 0
     - bits 25:0, background promotions run while free frames are above it
   * - 0x108
     - ``BW_BYTES``
     - RW
     - 0x0000_1000
     - bits 31:0, background bytes added to the bandwidth cap's bucket every
       1,024 cycles (see the migration engine section)
   * - 0x10C
     - ``BW_BURST``
     - RW
     - 0x0000_4000
     - bits 31:0, depth of the bandwidth cap's bucket in bytes
   * - 0x110
     - ``WRITE_WAIT_TIMEOUT``
     - RW
     - 0x0001_0000
     - bits 31:0, frame wait in cycles after which a host write answers
       SLVERR (Interface specification, Jobs and locks)
   * - 0x114
     - ``JOB_TIMEOUT``
     - RW
     - 0x0000_1000
     - bits 31:0, job watchdog bound in cycles
   * - 0x118
     - ``RETRY_BACKSTOP``
     - RW
     - 0x0000_0100
     - bits 15:0, cycles after which a metadata waiter re-issues
   * - 0x11C
     - ``SWEEP_START``
     - RW
     - 0
     - bits 26:0, first page of the CLOCK sweep
   * - 0x120
     - ``SWEEP_INTERVAL``
     - RW
     - 0x0000_0010
     - bits 15:0, cycles between two steps of the sweep hand
   * - 0x200 + 4n
     - ``COUNTER[n]``
     - WC
     - 0
     - event counters, see below

Layout registers are read-write while the block is disabled and no ``SAVE`` or
``RESTORE`` is running. The address fields are aligned by construction: the
table base to 16 bytes, the frame base to 4 KiB, and the ring and bitmap bases
to 64 bytes. The layout of the ring area and the bitmap follows from these
registers as given in the allocator section.

The class regions must not overlap and must lie inside the far tier. Slot i of
class c covers sectors ``CLASS_SECTOR_BASE[c] + c*i`` to
``CLASS_SECTOR_BASE[c] + c*i + c - 1``.

Commands
--------

A command is started by writing its opcode to ``CMD``. ``CMD_STATUS.BUSY`` is
set in the cycle after the write and cleared when the command ends, at which
point ``DONE`` is set and the ``CMD_DONE`` interrupt status bit is raised.
``DONE`` and ``ERROR`` stay set until the next command is started.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - OP
     - Name
     - Action
   * - 1
     - ``QUARANTINE``
     - The page in ``CMD_PAGE`` becomes QUARANTINED, keeping its location
       fields.
   * - 2
     - ``RELEASE``
     - The page in ``CMD_PAGE`` becomes ZERO. Its frame and far slot, where
       valid, are freed through the delayed free path.
   * - 3
     - ``FLUSH``
     - Every dirty metadata entry is written back. Ends when every write has
       its B.
   * - 4
     - ``INIT``
     - The metadata cache is invalidated and pages 0 to ``PAGE_COUNT`` - 1 get
       zero entries. Exactly the 16 bytes of each of these entries are
       written, whatever the offset of ``TABLE_BASE`` within a line.
   * - 5
     - ``SAVE``
     - The allocator returns its prefetched slots to their rings and writes
       its ring pointers to the save area. Disabled block only, and refused
       while work could still be lost at a reset (see below).
   * - 6
     - ``RESTORE``
     - The allocator reads its ring pointers back from the save area and
       empties its prefetch. Disabled block only.

Opcodes 1 to 4 are sent to the metadata unit. When it answers retry (a job
holds the page, for example), the control unit waits ``RETRY_BACKSTOP``
cycles, at least one, and sends the request again. The bits 10:8 of
``CMD_STATUS`` then hold the status of the final answer (0 Ok, 3 Failed).
``ERROR`` is set when that status is not Ok, or when ``SAVE`` or ``RESTORE``
met a near-tier error response. Note that ``RELEASE`` returns before its frame
and slot are back in their rings, because the delayed free path waits for
outstanding traffic to them.

Planned reset
~~~~~~~~~~~~~

A planned reset takes these steps:

1. Clear ``CTRL.ENABLE``. Background jobs that have not yet been given the
   compressor or a stream buffer end without a commit.
2. Wait until every host read and write accepted before step 1 has its
   response, then poll ``STATUS`` until ``JOBS_BUSY`` reads 0. The jobs that
   were already running commit their pages first.
3. Run ``FLUSH``.
4. Run ``SAVE``.
5. After the reset, program the same layout, run ``RESTORE`` and then set
   ``ENABLE``.

We wait for the host first because a request in flight may not have looked
its page up, and a lookup after the ``SAVE`` can start a job that the reset
loses. With ``ENABLE`` clear the sweep starts no demotion. Unless a running
job or a ``RELEASE`` frees a frame, every write that waits for one at step 1,
or is queued behind such a write, answers SLVERR as the Interface
specification gives (Jobs and locks). Step 2 can therefore take about one
``WRITE_WAIT_TIMEOUT``, however many writes wait.

``SAVE`` is refused while ``JOBS_BUSY`` is 1, or while the metadata cache may
hold an entry that was made dirty after the start of the last ``FLUSH``. A
table read, a write-back or a ``RELEASE`` free still pending in the metadata
unit refuses it too. A refused ``SAVE`` does not reach the allocator. It ends
in the cycle after it starts, with ``ERROR`` set and 1 (Retry) in bits 10:8 of
``CMD_STATUS``. Software then waits for ``JOBS_BUSY`` to clear, runs ``FLUSH``
again and retries the ``SAVE``.

For example, take software that runs ``FLUSH`` while a demotion still holds
the compressor and only then clears ``ENABLE``. The demotion commits its
entry after the flush has scanned that set, so the following ``SAVE`` is
refused. A second ``FLUSH`` writes the entry back and the retried ``SAVE``
is accepted. An ``INIT`` leaves the cache empty, so a ``SAVE`` can follow it
directly.

Error log
---------

Every error report from the host port, the metadata unit, the migration engine
and the allocator is logged, except corrected metadata errors
(``ErrMetaCorrected``), which are only counted. Up to four reports can arrive in
one cycle and all are captured in source order (host, metadata, migration,
allocator). When the log is full, further reports are dropped and counted in
``LOG_OVERFLOW``.

The log holds 64 entries. Its size is the ``ErrLogEntries`` parameter of
``mtc_top`` and ``mtc_ctrl``, which may be set to a power of two from 8 to 64
for the layout configuration and the reduced test. ``COUNT`` then runs from 0
to that size. The four banks of the log each hold a quarter of the entries,
which is why 8 is the smallest size.
The control unit bench runs at 64 entries. We also ran it by hand at 8,
with its fill test cut to 12 reports (8 logged, 4 counted as overflow), and
it passed.

Software reads ``LOG_HEAD``, ``LOG_PAGE`` and ``LOG_SYNDROME``, then writes
``LOG_POP`` to move to the next entry. ``VALID`` is 0 when the log is empty, and
the other fields then read as zero. A pop and new reports in the same cycle
are both applied.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Meaning
   * - 1
     - ``ErrMetaCorrected``
     - single-bit metadata error corrected (counted, not logged)
   * - 2
     - ``ErrMetaUncorrected``
     - double-bit metadata error, page quarantined
   * - 3
     - ``ErrMetaRange``
     - metadata entry failed its range checks, page quarantined
   * - 4
     - ``ErrMetaFillSlverr``
     - near SLVERR on a metadata fill
   * - 5
     - ``ErrMetaWbSlverr``
     - near SLVERR on a metadata write-back
   * - 6
     - ``ErrCrc``
     - far stream CRC mismatch
   * - 7
     - ``ErrFmtZeroOffset``
     - LZ4 match offset of zero
   * - 8
     - ``ErrFmtOffsetRange``
     - LZ4 match reaching before byte 0
   * - 9
     - ``ErrFmtLiteralOver``
     - literals past 4,096 bytes
   * - 10
     - ``ErrFmtMatchOver``
     - match past 4,096 bytes
   * - 11
     - ``ErrFmtInputOver``
     - length field or literals past the stored length
   * - 12
     - ``ErrFmtEndRule``
     - LZ4 end-of-block rule broken
   * - 13
     - ``ErrFmtShort``
     - block ends short of 4,096 bytes
   * - 14
     - ``ErrFarSlverr``
     - far-tier SLVERR
   * - 15
     - ``ErrNearSlverr``
     - near-tier SLVERR on migration or allocator traffic
   * - 16
     - ``ErrJobTimeout``
     - job watchdog expired
   * - 17
     - ``ErrAllocDoubleFree``
     - free of a slot whose bitmap bit is clear
   * - 18
     - ``ErrAllocDoubleUse``
     - ring entry whose bitmap bit is already set
   * - 19
     - ``ErrAllocRange``
     - slot index outside its class or not yet handed out
   * - 20
     - ``ErrCapacity``
     - host write gave up waiting for a frame
   * - 21
     - ``ErrRetired``
     - frame or slot retired after a failed or missing write response
   * - 22
     - ``ErrHostNearSlverr``
     - near-tier SLVERR on host traffic, logged once per failed read

Code 23 is reserved and never logged. The stream rules behind codes 7 to 13,
and the code given when one stream breaks several of them, are listed under
Format errors.

``SOURCE`` is 0 for the host port, 1 for the metadata unit, 2 for the
migration engine and 3 for the allocator. The syndrome is the unit's own detail
(the SECDED syndrome for metadata errors, the slot index for allocator faults).
Host reports carry a zero syndrome. A host read whose lines fail on the near
tier is logged once, with the page of the read, at its first failed line.

Interrupts
----------

A report raises the status bit of its code's class. Bits 0 to 9 follow the
order of counters 0 to 9. ``irq_o`` is a level, high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. Writing 1 to a
status bit clears it. A report in the same cycle as the clearing write leaves
the bit set.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set by
   * - 0
     - ``META_CORR``
     - ``ErrMetaCorrected``
   * - 1
     - ``META_UNCORR``
     - ``ErrMetaUncorrected``, ``ErrMetaRange``
   * - 2
     - ``CRC``
     - ``ErrCrc``
   * - 3
     - ``FMT``
     - every ``ErrFmt*`` code
   * - 4
     - ``NEAR_SLVERR``
     - ``ErrNearSlverr``, ``ErrHostNearSlverr``, ``ErrMetaFillSlverr``,
       ``ErrMetaWbSlverr``
   * - 5
     - ``FAR_SLVERR``
     - ``ErrFarSlverr``
   * - 6
     - ``ALLOC``
     - ``ErrAllocDoubleFree``, ``ErrAllocDoubleUse``, ``ErrAllocRange``
   * - 7
     - ``TIMEOUT``
     - ``ErrJobTimeout``
   * - 8
     - ``CAPACITY``
     - ``ErrCapacity``
   * - 9
     - ``RETIRED``
     - ``ErrRetired``
   * - 10
     - ``LOG_OVERFLOW``
     - a report lost because the log was full
   * - 11
     - ``CMD_DONE``
     - the end of a command

Counters
--------

Counters are 32 bits and saturate at 0xFFFF_FFFF. A write of any value to a
counter clears it. Events in the same cycle as the clearing write are counted
from zero. Several reports of one kind in a cycle add together.

.. list-table::
   :header-rows: 1
   :widths: 8 10 22 60

   * - n
     - Offset
     - Name
     - Counts
   * - 0
     - 0x200
     - ``META_CORR``
     - ``ErrMetaCorrected`` reports
   * - 1
     - 0x204
     - ``META_UNCORR``
     - ``ErrMetaUncorrected`` and ``ErrMetaRange`` reports
   * - 2
     - 0x208
     - ``CRC``
     - ``ErrCrc`` reports
   * - 3
     - 0x20C
     - ``FMT``
     - ``ErrFmt*`` reports
   * - 4
     - 0x210
     - ``NEAR_SLVERR``
     - ``ErrNearSlverr``, ``ErrHostNearSlverr``, ``ErrMetaFillSlverr`` and
       ``ErrMetaWbSlverr`` reports
   * - 5
     - 0x214
     - ``FAR_SLVERR``
     - ``ErrFarSlverr`` reports
   * - 6
     - 0x218
     - ``ALLOC_FAULT``
     - ``ErrAllocDoubleFree``, ``ErrAllocDoubleUse`` and ``ErrAllocRange``
       reports
   * - 7
     - 0x21C
     - ``JOB_TIMEOUT``
     - ``ErrJobTimeout`` reports
   * - 8
     - 0x220
     - ``CAPACITY``
     - ``ErrCapacity`` reports
   * - 9
     - 0x224
     - ``RETIRED``
     - ``ErrRetired`` reports
   * - 10
     - 0x228
     - ``PROMOTION``
     - promotions committed
   * - 11
     - 0x22C
     - ``DEMOTION``
     - demotions committed
   * - 12
     - 0x230
     - ``ZERO_PAGE``
     - pages committed as ZERO by a demotion
   * - 13
     - 0x234
     - ``INCOMPRESSIBLE``
     - pages marked incompressible
   * - 14
     - 0x238
     - ``ABORT``
     - demotions aborted (see Demotion outcomes)
   * - 15
     - 0x23C
     - ``EMPTY_RING``
     - demotions dropped because their class ring was empty
   * - 16
     - 0x240
     - ``SERVE``
     - far reads served from the decompress buffer (serve jobs)
   * - 17
     - 0x244
     - ``PREEMPT``
     - background promotions preempted by a demand job

The event counters 10 to 17 count the pulses of the migration engine, so their
exact meaning follows the migration engine section.
