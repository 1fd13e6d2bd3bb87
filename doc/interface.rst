Interface specification
=======================

Domestic-MTC presents a flat host memory of 4 KiB pages over an AXI4 slave
and keeps each page in one of four states. A NEAR page lives uncompressed in
a frame of the near tier. A FAR page lives as an LZ4 block in a run of
512-byte sectors of the far tier. A ZERO page has no storage and reads as
zeros. A QUARANTINED page has lost its data and answers every access with an
error. A 16-byte metadata entry per page, kept in the near tier and cached on
chip, records the state and the location. This document gives everything that
can be seen at the ports and registers. The unit structure behind it is in
the architecture notes.

Clock, reset and sizes
----------------------

The block has one clock (``clk_i``, 400 MHz) and one active-low asynchronous
reset (``rst_ni``). The reset is synchronized inside the block, so it is
released three rising edges after ``rst_ni`` goes high. The APB port runs on the
same clock and reset, so there is a single reset domain.

While reset is asserted and during the three synchronizing cycles every valid
and ready output is low (``host_awready_o``, ``host_wready_o``,
``host_arready_o``, ``host_rvalid_o``, ``host_bvalid_o``, all near and far
valid and ready outputs, ``apb_pready_o``) and ``irq_o`` is low. No port
accepts a transfer while the logic behind it is in reset. The first transfer
can be accepted in the first cycle after the synchronized reset is released.

A reset abandons everything in flight. Transactions outstanding at the
memory ports are never completed by the block, and the testbench or system
must reset the memory controllers together with the block. Registers return
to their reset values, so the block comes out of reset disabled. The metadata
cache comes out empty, and dirty entries that were not flushed are lost.
Software therefore runs a table initialization after a cold reset. Before a
planned reset it disables the block, waits for the host requests and the
migration jobs in flight, flushes the cache and runs an allocator save, and
after the reset it runs an allocator restore (Registers, Planned reset). The
save is refused when a job or a dirty entry could still be lost (Registers,
Commands).

.. list-table:: Sizes
   :header-rows: 1

   * - Quantity
     - Value
   * - Host space
     - 512 GiB, 2\ :sup:`27` pages of 4 KiB, 39-bit address
   * - Near tier
     - 128 GiB, 37-bit address, 512-bit AXI4 master
   * - Far tier
     - 256 GiB, 38-bit address, 2\ :sup:`29` sectors of 512 B, 256-bit AXI4 master
   * - Line
     - 64 B, one host beat, one near beat, two far beats
   * - Host reads outstanding
     - 64 transactions, 64 line slots of read data
   * - Host writes outstanding
     - 32 transactions, 64 line slots of write data
   * - Metadata cache
     - 4,096 entries, 4 ways, 1,024 sets (set = page bits 9:0), 16 misses
   * - Jobs
     - 4 in flight, at most 3 of them background jobs
   * - Stored stream
     - 1 to 3,584 bytes (7 sectors)

The metadata cache, its MSHRs, victim buffer and lock table, and the error
log are sized by parameters of ``mtc_top``. The values above are the
defaults, which ship and which every test runs (Architecture, section
Metadata unit sizes, and Registers, section Error log).

Ports
-----

.. list-table:: Top-level ports of ``mtc_top``
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - Clock and reset
     - ``clk_i``, ``rst_ni``
     - asynchronous assertion, synchronized release
   * - Host AXI4 slave
     - ``host_aw*``, ``host_w*``, ``host_b*``, ``host_ar*``, ``host_r*``
     - 8-bit ID, 39-bit address, 512-bit data, ``host_ruser_o`` is the poison bit
   * - Near AXI4 master
     - ``near_aw*``, ``near_w*``, ``near_b*``, ``near_ar*``, ``near_r*``
     - 8-bit ID, 37-bit address, 512-bit data
   * - Far AXI4 master
     - ``far_aw*``, ``far_w*``, ``far_b*``, ``far_ar*``, ``far_r*``
     - 4-bit ID, 38-bit address, 256-bit data
   * - APB slave
     - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i`` (12 bits),
       ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - 32-bit data, see the register map
   * - Interrupt
     - ``irq_o``
     - level, high while any enabled interrupt status bit is set

The host port has no ``*user`` signals other than ``host_ruser_o``. AWLOCK
and ARLOCK are accepted and ignored, and AWCACHE, AWPROT, AWQOS and their read
counterparts are ignored.

Host port
---------

Addresses and pages
~~~~~~~~~~~~~~~~~~~

Host address bits 38:12 are the page number and bits 11:6 the line within the
page. An AXI burst never crosses 4 KiB, so one transaction touches one page
and the range of lines from the line of its first byte to the line of its last
byte. Pages at or above the ``PAGE_COUNT`` register answer DECERR with no
memory access (zero read data, no poison). While the block is disabled
(``CTRL.ENABLE`` clear) every request answers SLVERR whatever its page, and
read beats carry poison.

Bursts
~~~~~~

INCR, WRAP and FIXED bursts of any legal length and every size from 1 to 64
bytes are supported, with any write strobes. Each of AR and AW takes a request
into a one-entry stage, and the next request of that channel is taken no
earlier than the cycle in which the staged one leaves. A staged read leaves
when a read tracker is free and the read data buffer can hold every line it
touches, and a staged write when a write tracker is free. W beats are taken in
AW order, each write's once the write data buffer can hold every line it
touches. Reads and writes are accepted one per cycle each, and R and W move
one beat per cycle. The block behaves as if it merged every write beat into a
line buffer by its strobes and then wrote whole lines, so bytes of a line that
no beat of a transaction writes are never changed. Exclusive accesses are
handled as normal accesses and answer OKAY, never EXOKAY.

Responses
~~~~~~~~~

.. list-table:: Host responses by page state
   :header-rows: 1

   * - Page state
     - Read
     - Write
   * - NEAR
     - data from the frame, OKAY
     - written to the frame, OKAY
   * - ZERO
     - zero data, OKAY, no memory access
     - a zero-fill job gives the page a frame, then the write completes, OKAY
   * - FAR
     - a demand job decodes the page and returns its lines, OKAY
     - a demand promotion brings the page near, then the write completes, OKAY
   * - QUARANTINED
     - SLVERR, poison, zero data
     - SLVERR, data dropped
   * - page at or above ``PAGE_COUNT``
     - DECERR, zero data
     - DECERR, data dropped
   * - block disabled
     - SLVERR, poison, zero data
     - SLVERR, data dropped

A read beat is poisoned (RRESP SLVERR, ``host_ruser_o`` = 1, RDATA zero)
whenever its line could not be delivered correctly: the page is or becomes
QUARANTINED during the read, the far stream fails its CRC or format checks,
the far tier answers SLVERR for the stream, the near tier answers SLVERR for
the line, or the job serving the read times out. A poisoned beat never carries
data. A read whose lines are partly poisoned returns the good lines with OKAY
and the poisoned ones with SLVERR. A write answers SLVERR when any of its lines
could not be written (near SLVERR on the write, quarantined page, a frame
wait that passed ``WRITE_WAIT_TIMEOUT`` as Jobs and locks gives, or a failed
zero fill or write promotion). A request accepted while ``CTRL.ENABLE`` is
set and still in flight when it is cleared may complete or answer SLVERR, and
a write answered SLVERR then may have written any of its lines.

Ordering
~~~~~~~~

R beats of one ID return in the order the reads were accepted, and B
responses of one ID in the order the writes were accepted. The beats of one
read are never interleaved with another read's beats. Across IDs the order is
free.

Hazards between transactions that touch a common line are resolved in
acceptance order:

* A read accepted after a write to a common line returns the write's data
  (the read waits for the write's B internally and looks the page up only
  after that).
* A write accepted after a read of a common line does not change the data the
  read returns.
* Two writes to a common line take effect in acceptance order.

A read and a write accepted in the same cycle count as the write first.
Transactions that touch no common line have no ordering between them beyond
the per-ID rule, so a host may hold BREADY or RREADY low, or hold back W
beats, without stopping reads or writes of other lines.

A request that shares a line with an older request of the other kind waits
for it, and the later requests of its own channel wait behind it. For
example, a read of a line that an accepted write still has to write waits
for that write's W beats, and also for a free write tracker if the write has
not found one yet. A host must therefore not make its W beats, BREADY or
RREADY wait for such a request, or for a later request of the same channel.

Page protocol
-------------

States and transitions
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Page state transitions
   :header-rows: 1

   * - From
     - Event
     - To
   * - ZERO
     - host write (zero-fill job)
     - NEAR
   * - NEAR
     - demotion of a compressible page
     - FAR
   * - NEAR
     - demotion of an all-zero page
     - ZERO (the frame is freed)
   * - NEAR
     - demotion of a page whose stream exceeds 3,584 bytes
     - NEAR with ``incompressible`` set (cleared by the next host write)
   * - FAR
     - host read or write given a frame, or a background promotion
     - NEAR
   * - FAR
     - host read served without a frame (serve job)
     - FAR with ``referenced`` set
   * - FAR
     - CRC, format or far SLVERR error while decoding
     - QUARANTINED
   * - any
     - uncorrectable metadata entry
     - QUARANTINED
   * - any
     - quarantine command
     - QUARANTINED
   * - QUARANTINED or any
     - release command
     - ZERO (its frame and far slot are freed)

Jobs and locks
~~~~~~~~~~~~~~

Every change of a page's location is made by a job. A job holds the page's
lock from its start to its end, and there are at most four jobs, each with its
own lock. The lookup that finds a page FAR (host read or write) or ZERO (host
write) takes the lock in the same operation, so two requests can never start
two jobs on one page. A request that finds the page locked by a promotion,
serve or zero-fill job waits for the unlock and then looks the page up again.
A page locked by a demotion stays usable. A host write that looks the page
up after the lock and before the commit aborts the demotion, and the page
stays NEAR with its frame. A write that looks the page up after the commit is
handled as a write to the page in its new state.

A host write is looked up only once all its W beats have been taken. Until
then it takes no lock and neither holds nor asks for a frame. A demotion
waits until no write that has looked its page up still waits for its last
near B. The demotion asks the host port again until the answer is empty, so a write
that looks the page up after the lock also holds it back, although that
write has already decided the abort.
A steady run of such writes keeps the demotion waiting until its
``JOB_TIMEOUT``, and it ends aborted either way.

A host write waits for a frame from its first answer of no free frame until
its lookup ends. Meanwhile a host read of a FAR page starts its job only when
at least two lock entries are free. Otherwise it is answered Retry for no free
lock entry and looks the page up again at the next unlock (or after
``RETRY_BACKSTOP``), so the last entry is left to the write and to a demotion
that can free a frame for it.

A write that waits for a frame answers SLVERR once its wait passes
``WRITE_WAIT_TIMEOUT``. The wait of a write counts every cycle from its AW on
in which any write, itself included, waits for a frame. A write queued behind
a waiting one (for line slots, for an older write to a common line or for a
write tracker) waits for the same frames, which is why its time in the queue
counts as well. With no frame freed, every write of such a queue answers
about one ``WRITE_WAIT_TIMEOUT`` after its AW. Note that the count runs
whatever holds the write back, its own W beats included, so a write whose
count has already passed the limit answers SLVERR at its first answer of no
free frame. At most one write gives up in a cycle (the one on the
lowest-numbered write tracker), and the others follow in the next cycles.

.. list-table:: Jobs
   :header-rows: 1

   * - Job
     - Started by
     - Success
     - Failure
   * - demand promotion (read)
     - host read of a FAR page
     - lines returned to the read as they are decoded and checked, page NEAR
     - CRC, format or far SLVERR: poison, page QUARANTINED. Near SLVERR on a frame write: page stays FAR, the frame is retired, the read still gets its decoded lines with OKAY.
   * - serve
     - host read of a FAR page while no frame is free or a host write waits for one
     - lines returned, page stays FAR, ``referenced`` set
     - as for the promotion, without a frame
   * - demand promotion (write)
     - host write to a FAR page
     - page NEAR, then the write completes
     - as for the promotion, the write answers SLVERR
   * - zero fill
     - host write to a ZERO page
     - frame written with zeros, page NEAR, then the write completes
     - Near SLVERR: page QUARANTINED with no location, the frame retired, the write answers SLVERR
   * - demotion
     - CLOCK sweep, free frames below the low watermark
     - page FAR, ZERO or NEAR+incompressible, the frame freed where it is no longer used
     - page stays NEAR
   * - background promotion
     - CLOCK sweep, FAR page referenced, free frames above the high watermark
     - page NEAR
     - as for the demand promotion, without a host read

A demand job may take a stream buffer away from a background promotion,
which is then abandoned with its page still FAR. Every job has a watchdog of
``JOB_TIMEOUT`` cycles counted from the time it holds a stream buffer or the
compressor, or for a zero fill from its first zero write. A demotion's wait
for the page's writes has its own watchdog of the same length. A job that
passes its watchdog ends with ``JOB_TIMEOUT``, leaves its page in the state it
had, and poisons the lines it had not yet returned. Every host write waiting
on a zero fill or a write promotion whose watchdog fired answers SLVERR,
because a replay would find the page unchanged and start the same job again.

A zero fill that fails on a near SLVERR cannot leave the page ZERO, because
the waiting write would then replay, start a new zero fill and hide the error.
The page is quarantined instead (it held no data), the write answers SLVERR,
and software releases the page to ZERO when it wants it back. After a
watchdog the page may stay ZERO, because its waiting writes are answered
rather than replayed.

Metadata answers
~~~~~~~~~~~~~~~~

The metadata unit answers every request once, with Ok, Retry (and a reason),
Job, Failed or Aborted. Which of these a requester can see follows from the
operations it sends.

.. list-table:: Metadata answers by requester
   :header-rows: 1

   * - Requester
     - Operations
     - Possible answers
   * - host port
     - lookup read, lookup write
     - Ok, Job (a read that starts a demand promotion), Aborted (a lookup
       whose tracker already knows its outcome), Retry for a miss, a full
       MSHR file, a busy or pinned set, a locked page, no free lock entry or
       no free frame
   * - migration engine
     - sweep peek, sweep lock, set referenced, commit, unlock
     - Ok, Failed (sweep lock, commit, unlock), Aborted (commit), Retry for a
       miss, a full MSHR file or a busy or pinned set
   * - control unit
     - quarantine, release, flush, init
     - Ok, Failed (init), Retry for a miss, a full MSHR file, a busy or pinned
       set or a locked page

A host lookup is answered Aborted when its tracker had already heard, before
the lookup reached the metadata pipeline, that its own demand job started
(a read) or that its page's promotion failed (a write). Such a lookup changes
nothing, and the tracker completes from what it heard (Migration engine,
Writes waiting for a failed promotion). A host lookup is never answered
Failed. Failed means that an operation named
a lock it does not hold or a state the page no longer has, or that the table
init failed, and the host port sends none of those operations. A lookup that
cannot finish answers Retry, and a lookup of a QUARANTINED page answers Ok
with that state, so the access itself answers SLVERR (Responses).

A migration request is never told to retry on a lock. The requests of a job
(set referenced, commit, unlock) concern the page that the job holds locked,
and they are not checked against the lock. A sweep peek reads the state
whether or not the page is locked, and a sweep lock that finds the page
locked answers Failed, after which the sweep moves on. Only host lookups and
control commands wait for an unlock.

Both rules are checked by assertions in ``mtc_meta`` in every simulation.
The ``meta_answers`` proof of ``make formal`` shows them for the pipeline of
a 64-entry cache from the operations of each port alone (k-induction over 4
steps). Given a host port that may also send a sweep lock, or a migration
engine that may also send a release, the same harness finds a
counterexample 4 cycles after reset. The cover points have no bins for these
two answers.

Frames and far slots
~~~~~~~~~~~~~~~~~~~~

A frame or far slot is returned to the allocator only when every write to it
has its B and no host transaction still holds a translation to it. A host
read holds its translation until its near R data is in, and a host write
until its last near B. A frame or slot whose write failed or never answered
is retired (logged, never reused). So at any time each frame and each far
sector belongs to at most one page, and a late write can never reach a
frame's next owner.

Metadata entry
--------------

The entry of page ``p`` is the 16 bytes at ``TABLE_BASE + 16 p`` in the near
tier, little-endian (entry bit 7:0 is the byte at the lowest address).

.. list-table:: Metadata entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - state
     - ZERO = 0, NEAR = 1, FAR = 2, QUARANTINED = 3
   * - 2
     - referenced
     - CLOCK reference bit
   * - 3
     - incompressible
     - NEAR: the page did not fit in 7 sectors. QUARANTINED: the frame field is valid.
   * - 28:4
     - frame
     - near frame, valid in NEAR
   * - 57:29
     - sector
     - first far sector, valid in FAR
   * - 60:58
     - size_class
     - sectors used, 1 to 7, valid in FAR
   * - 72:61
     - length
     - stored stream length in bytes, valid in FAR
   * - 104:73
     - crc
     - CRC-32 of the stored stream, valid in FAR
   * - 119:105
     - reserved
     - must be zero
   * - 127:120
     - check
     - SECDED code over bits 119:0

An all-zero entry is a valid codeword for a ZERO page, so a cleared table
describes an empty memory. Any change to a cached entry, the referenced bit
included, makes it dirty, so it is written back when it is evicted or
flushed.

SECDED code
~~~~~~~~~~~

The code is an extended Hamming (128,120) code. Number the positions of a
Hamming word 1 to 127. Data bit ``i`` (0 to 119) sits at the ``i``-th
position, counting from zero, that is not a power of two (data bit 0 at
position 3, bit 1 at 5, bit 2 at 6, bit 3 at 7, bit 4 at 9 and so on, data
bit 119 at 127). Check bit ``k`` for ``k`` = 0 to 6 is the XOR of the data bits
whose position has bit ``k`` set. Check bit 7 is the XOR of the 120 data bits
and check bits 0 to 6.

On a read the block recomputes the seven position bits and XORs them with the
stored ones to get the position syndrome ``s``, and takes the parity ``q`` of
all 128 bits. ``q`` = 0 and ``s`` = 0 is a clean entry. ``q`` = 1 is a single
error, corrected at position ``s`` (a check bit when ``s`` is zero or a power of
two). ``q`` = 0 with ``s`` nonzero is a double error and uncorrectable. The
logged syndrome is ``{q, s}`` in bits 7:0.

Checks on a fill
~~~~~~~~~~~~~~~~

After correction an entry is also treated as uncorrectable when

* reserved is nonzero,
* it is NEAR and frame is at or above ``FRAME_COUNT``,
* it is FAR and size_class is 0, length is 0, length exceeds 512 times
  size_class, or the sectors ``sector`` to ``sector + size_class - 1`` are not a
  slot of the class region (see the allocator section).

A single-bit error is corrected, counted, and the corrected entry is written
back later (it is marked dirty). An uncorrectable entry, a near SLVERR on the
fill, or a failed check makes the page QUARANTINED with its location fields
cleared. The error is logged with the syndrome, and the QUARANTINED entry is
written back. An entry with a single-bit error that then fails a check counts
only as uncorrectable (``META_UNCORR``), not in ``META_CORR``. No far read is
ever sized from an entry that failed these checks.

Where a part of the table cannot be written (a write-back fails four times),
the block remembers the failed table block, which is the aligned 4 KiB of the
near tier that holds the entry. With ``TABLE_BASE`` at 0x800, for example,
the first block holds the entries of pages 0 to 127. Entries in a failed block
then always read as QUARANTINED and are never written back.

The block keeps up to eight runs of consecutive failed blocks, each held as
its first and last block. A failed block inside a run changes nothing, one
next to a run (one below its first or one above its last block) extends that
run, and any other block takes a free run. Two runs are never joined, so a
region whose blocks fail out of address order (blocks 6, 8 and then 7, for
example) can take two runs. When all eight runs are in use, a block that
touches none of them joins the run with the smallest gap to it, or on a tie
the run below it, and the blocks between then count as failed too. Up to
eight runs therefore cost only their own pages, and only the ninth can cost
healthy pages (those whose entries lie in the blocks it takes in between).
Only the block whose write-back failed is logged. A successful ``INIT`` clears
the failed blocks.

Far-tier streams
----------------

A FAR page is stored as one LZ4 block (the raw block format, no frame header)
that decodes to exactly 4,096 bytes. The block occupies ``length`` bytes
starting at byte address ``512 × sector`` of the far tier. The CRC-32 uses the
zlib convention (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF,
final inversion) over the ``length`` stored bytes. The block writes streams
with full 32-byte beats; bytes past ``length`` in the last beat are zero. It
reads ``ceil(length/32)`` beats and ignores the bytes past ``length``.

The decoder accepts a stream when ``LZ4_decompress_safe`` with an output
capacity of 4,096 bytes would return 4,096 and the CRC matches, with two
exceptions. It rejects a zero offset, which liblz4 1.10 accepts, and it
applies check 10 below to every match, where the library lets a short match
that starts at or below byte 4,064 end in the last 5 bytes once it has left
its fast loop.

Lines are returned to the host only after the whole stream has arrived and
its CRC has matched. A stream whose CRC matches can still break a format rule
when it was written wrongly. The lines decoded before the fault are then
returned only when the whole stream has arrived and its CRC has matched before
the decoder reaches the fault, and otherwise every line of the read is
poisoned. A line that holds literals of the faulting sequence may be returned
or poisoned. For example, a stream with a correct CRC that decodes 600 bytes,
then has a zero offset and 2,400 more bytes after it, poisons line 0 too,
because the decoder reaches the fault before the last beat arrives.

Format errors
~~~~~~~~~~~~~

The decoder walks the sequences in stream order and stops at the first one
that breaks a rule, so every sequence before it is decoded and nothing after
it is looked at. Within that sequence the checks are made in the order of the
table below, and the first one that fails gives the code. In the table ``L``
is the stored length, ``op`` the number of bytes decoded before the sequence,
``n`` its literal count, ``e`` the stream position just past its literals and
``m = op + n`` the page position where its match starts, all counted from
0. A length field is
the run of extension bytes that follows a token length of 15. Every 255 byte
adds 255 and continues the field, and the first byte below 255 ends it.

.. list-table:: Format checks of one sequence, in order
   :header-rows: 1
   :widths: 8 62 30

   * - Order
     - Check
     - Code
   * - 1
     - literal length field, byte by byte: a field byte placed above
       ``L - 16``, or a byte whose count takes ``op + n`` past 4,096
     - ``FMT_INPUT_OVER`` or ``FMT_LITERAL_OVER``, whichever byte comes first
   * - 2
     - the literals run past the stream (``e > L``)
     - ``FMT_INPUT_OVER``
   * - 3
     - the literals run past the page (``m > 4,096``)
     - ``FMT_LITERAL_OVER``
   * - 4
     - the literals end exactly at ``L``, which makes this the last sequence,
       and ``m`` is not 4,096
     - ``FMT_SHORT``
   * - 5
     - ``m > 4,084``, or 1 to 7 stream bytes are left after the literals
     - ``FMT_END_RULE``
   * - 6
     - the offset is 0
     - ``FMT_ZERO_OFFSET``
   * - 7
     - the offset is larger than ``m``
     - ``FMT_OFFSET_RANGE``
   * - 8
     - match length field, byte by byte: a field byte placed above
       ``L - 5``, or a byte whose count takes the match end past 4,096
     - ``FMT_INPUT_OVER`` or ``FMT_MATCH_OVER``, whichever byte comes first
   * - 9
     - the match ends past 4,096
     - ``FMT_MATCH_OVER``
   * - 10
     - the match ends past 4,091
     - ``FMT_END_RULE``

A field byte above its limit is never counted, and a byte that takes the
count past 4,096 ends the job at once, even when more field bytes follow.
Note what the order means where several rules break at once:

* A literal run with no length field that passes both ``L`` and byte 4,096
  gives ``FMT_INPUT_OVER`` (check 2). One with a length field gives
  ``FMT_LITERAL_OVER``, because its count already passes 4,096 in check 1.
* A last literal run that ends at ``L`` but at page byte 4,090 gives
  ``FMT_SHORT``, not ``FMT_END_RULE``.
* A zero or out-of-range offset wins over a match that passes 4,096 and over
  a match length field that runs past ``L - 5``.
* A match starting past 4,084 gives ``FMT_END_RULE`` whatever its offset.

For example, a stream of the token 0xF0, 17 bytes of 255 and then 16 more
bytes (``L`` = 34) gives ``FMT_LITERAL_OVER``, because the 17th field byte,
at position 17, takes the count to 4,350 and sits at or below ``L - 16``.
With 14 bytes after the field instead (``L`` = 32) that byte lies above
``L - 16`` and the code is ``FMT_INPUT_OVER``.

Other faults of a stream are found in time, not in stream order. A far
SLVERR is found when its beat arrives, a CRC mismatch once the last beat has
arrived, and a format fault when the decoder reaches it, which can be before
the stream has fully arrived. The job reports the first fault it finds, and
faults found in the same cycle rank ``JOB_TIMEOUT``, ``FAR_SLVERR``, ``CRC``,
then the format code. A stream with a correct CRC and no far SLVERR therefore
always reports the code of the table (unless its job times out first), while
a corrupted stream can show either its CRC error or a format error.

Memory ports
------------

A DECERR from either memory is handled as SLVERR.

Near port
~~~~~~~~~

Every near burst is INCR with size 6 (64 bytes) and never crosses 4 KiB.
Metadata fills read one line and pick the entry out of it, write-backs write
the entry's 16 bytes with strobes, and host writes carry the strobes of the
bytes the host wrote. ``near_rready_o`` and ``near_bready_o`` are always high
after reset, whenever a near transaction is outstanding. The ID carries the requesting unit in bits 7:6 (0 metadata, 1
host, 2 allocator, 3 migration) and a unit tag in bits 5:0. Responses may
return in any order across IDs and must be in order per ID. W beats follow the
order of their AWs. WVALID never waits for AWREADY, so the near memory may
take the beats of a write before, with or after its AW, and it may wait for
WVALID before it raises AWREADY. No output of the block depends
combinationally on one of its inputs (``make elab`` checks this).
The near-port arbiter holds the grant of a stalled AR or AW, so an address
never changes under its valid. Its order and latency are given in the
Architecture document, section Near port sharing.

.. list-table:: Near-tier layout (all bases are registers)
   :header-rows: 1

   * - Region
     - Address
   * - metadata entry of page p
     - ``TABLE_BASE + 16 p``
   * - line l of frame f
     - ``FRAME_BASE + 4096 f + 64 l``
   * - free rings, save area and allocation bitmap
     - see the allocator section

Far port
~~~~~~~~

Every far burst is INCR with size 5 (32 bytes) and never crosses 4 KiB. A job
uses its job number (0 to 3) in far ID bits 1:0, and bit 2 marks a
background job (see the migration engine section), so a job's beats come back
in order. ``far_rready_o`` is always high after reset, because a job issues reads
only once it holds a stream buffer.

Errors
------

Every error the block detects is counted, logged (except corrected metadata
errors), and raises its interrupt status bit. The log holds 64 entries of
page, code and syndrome, with a count of entries lost while it was full.

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - Effect on the page
   * - 1
     - META_CORRECTED
     - single-bit error in a metadata entry (counted, not logged)
     - none
   * - 2
     - META_UNCORRECTED
     - double-bit error in a metadata entry
     - QUARANTINED
   * - 3
     - META_RANGE
     - entry failed a range check
     - QUARANTINED
   * - 4
     - META_FILL_SLVERR
     - near SLVERR on a metadata fill
     - QUARANTINED
   * - 5
     - META_WB_SLVERR
     - a metadata write-back failed four times
     - entries of that table block read as QUARANTINED
   * - 6
     - CRC
     - stream CRC mismatch
     - QUARANTINED
   * - 7 to 13
     - FMT_*
     - stream format violation (zero offset, offset range, literal overrun,
       match overrun, input overrun, end rule, short block), see Format errors
     - QUARANTINED
   * - 14
     - FAR_SLVERR
     - far SLVERR on a stream read, or a far write of a demotion
     - QUARANTINED on a read, stays NEAR on a demotion
   * - 15
     - NEAR_SLVERR
     - near SLVERR on a job's own traffic
     - unchanged (the job fails before it commits), except a failed zero fill,
       which quarantines the page
   * - 16
     - JOB_TIMEOUT
     - a job passed ``JOB_TIMEOUT``
     - unchanged
   * - 17 to 19
     - ALLOC_DOUBLE_FREE, ALLOC_DOUBLE_USE, ALLOC_RANGE
     - allocator fault, the slot is dropped
     - none
   * - 20
     - CAPACITY
     - the frame wait of a write passed ``WRITE_WAIT_TIMEOUT`` (logged with
       the page of the write)
     - none, the write answers SLVERR
   * - 21
     - RETIRED
     - a frame or slot whose write failed is taken out of use
     - none
   * - 22
     - HOST_NEAR_SLVERR
     - near SLVERR on host traffic
     - none, the beat is poisoned or the write answers SLVERR

A host read gives one ``HOST_NEAR_SLVERR`` report however many of its lines
the near tier answers with SLVERR. The report is made at the first failed
line and carries the page of the read, with ``QUARANTINED`` clear and a zero
syndrome, and it counts once in the ``NEAR_SLVERR`` counter. Every beat of a
failed line is poisoned, and the other lines of the read return their data
with OKAY. For example, a 64-line read with near SLVERR on lines 3, 17 and 40
logs one entry and returns three poisoned beats, while two reads that each
meet failed lines log one entry each.

Requests that meet
------------------

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Meeting point
     - Outcome
   * - same line, read and write
     - acceptance order (see Ordering)
   * - same line, two writes
     - acceptance order
   * - same page, two host requests that both need a job
     - the first lookup starts the job, the second waits for its unlock and replays against the new state
   * - same page, host write and demotion
     - the demotion waits for every write that has looked the page up and is aborted by one looked up after the lock and before the commit (see Jobs and locks)
   * - same page, host read and demotion
     - the read is served from the frame, the demotion goes on, and the frame is freed only after the read's near traffic has completed
   * - same page, sweep promotion and demand request
     - whichever takes the lock first runs, the other sees the page locked (demand) or changed (sweep, which skips it)
   * - same page, quarantine or release command and a job
     - the command waits for the job's unlock
   * - same cache set, more than 4 pages
     - entries are evicted and refilled, ordering of different pages is free
   * - same metadata entry, write-back and fill
     - the fill is served from the victim buffer and never overtakes the write-back, and only one write-back per entry is outstanding
   * - same frame or far slot
     - never shared (see Frames and far slots)
   * - same host ID
     - per-ID order, see Ordering
   * - same near or far ID
     - the block keeps responses per ID in order and needs the memory to do the same

.. include:: registers.rst

.. include:: allocator.rst

.. include:: migration.rst
