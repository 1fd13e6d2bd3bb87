Allocator
=========

The allocator hands out near frames and far slots to the migration engine and
takes them back. Class 0 holds the near frames, and classes 1 to 7 hold far
slots of 1 to 7 contiguous 512-byte sectors. Each class keeps its free slots in
three places: a prefetch on chip (32 entries, see Prefetch depth), a free
ring in the near tier, and a bump pointer below which every slot has been
handed out at least once. Slots
at or above the bump pointer have never been used, so no ring needs
initializing after a cold start.

Every slot is checked against an allocation bitmap in the near tier, one bit
per slot, when it enters the prefetch and when it is freed. The bit is set
while the slot belongs to a page or waits in the prefetch, and clear while it
is in the ring or above the bump pointer. The check that lets a slot into the
prefetch sets its bit, so that a request can be answered without a near-tier
access. A running block therefore shows every prefetched slot as used (see
Save and restore for how the bitmap is compared with the table). A check that fails drops the slot and reports it, so a damaged
ring or a repeated free can never give one sector to two pages. Because the
prefetch holds only checked slots, a request is answered without a near-tier
access.

Slots
-----

Let N be the slot count of a class, ``FRAME_COUNT`` for class 0 and
``CLASS_SLOT_COUNT[c]`` for class c. Slot i of class 0 is frame i, at near
address ``FRAME_BASE + 4096 i``. Slot i of class c covers the sectors
``CLASS_SECTOR_BASE[c] + c i`` to ``CLASS_SECTOR_BASE[c] + c i + c - 1``.
An allocation answers with the slot index and its first sector, which for
class 0 is the frame number again. A free names the frame for class 0 and the
first sector for classes 1 to 7.

For example, with ``CLASS_SECTOR_BASE[3]`` = 1000, slot 5 of class 3 covers
sectors 1015 to 1017, and a free of class 3 at sector 1015 returns slot 5. A
free of class 3 at sector 1016 is out of range, because 1016 is not the first
sector of a slot.

Near-tier layout
----------------

The allocator owns two areas of the near tier. Both start at a 64-byte aligned
base register and are laid out class after class, each class rounded up to
whole 64-byte lines. Software must keep them clear of the metadata table, the
frames and each other.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Area
     - Address
     - Size
   * - Save area
     - ``RING_BASE``
     - 128 bytes (two lines)
   * - Ring of class c
     - ``RING_BASE + 128 + 64 R(c)``
     - ceil(N/16) lines, 4 bytes per entry
   * - Bitmap of class c
     - ``BITMAP_BASE + 64 B(c)``
     - ceil(N/512) lines, 1 bit per slot

Here R(c) is the sum of ceil(N/16) and B(c) the sum of ceil(N/512) over the
classes below c, so R(0) = B(0) = 0. A class with no slots takes no lines.

Ring entry p of class c is the little-endian 32-bit word at byte
``4 p`` of its ring. It holds a slot index in bits 28:0, and bits 31:29 must
be zero. Bit i of the bitmap of class c is bit ``i mod 8`` of byte
``i / 8`` of its bitmap.

For example, with ``FRAME_COUNT`` = 1000 and classes 1 and 2 holding 2,000
and 300 slots, ring 0 takes 63 lines, ring 1 starts at ``RING_BASE + 128 +
64 * 63`` and takes 125 lines, and ring 2 starts 188 lines after ring 0. The
bitmap of class 0 takes 2 lines, class 1 takes 4 and class 2 starts at
``BITMAP_BASE + 64 * 6``.

After a reset every ring is empty and every bump pointer is zero, so the
whole bitmap area must read as zero before the block is enabled. ``INIT`` does
not touch it, and software clears it along with the metadata table. A bit left
set would make the first allocation of its slot a double allocation, which
drops that slot.

Save area
---------

The save area holds 16 bytes per class, class c at ``RING_BASE + 16 c``, as
four little-endian 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Offset
     - Word
     - Meaning
   * - 0
     - head
     - ring position of the oldest entry, 0 to N - 1
   * - 4
     - tail
     - ring position the next entry is written to, 0 to N - 1
   * - 8
     - count
     - entries in the ring, 0 to N
   * - 12
     - bump
     - slots below this index have been handed out, 0 to N

Ring positions wrap from N - 1 to 0. A restore loads these words as they are
and does not check them. Software must give a consistent set, in which
tail = (head + count) mod N, count is at most bump, and every slot index in
the ring is below bump. Every slot below bump that is not in the ring
must have its bitmap bit set, and every other bit must be clear.

A testbench can start with frames or slots already in use without any ring.
It writes head = tail = count = 0 and bump = k for the class, sets bits 0 to
k - 1 of that class's bitmap, clears the rest, and runs ``RESTORE``. Slots 0
to k - 1 are then owned by the preloaded pages and can be freed later.

Allocation
----------

A request for class c is served from the prefetch. When the prefetch holds a
slot, ``req_ready_o`` is asserted in the same cycle and the answer follows two
cycles after the handshake. When the prefetch is empty but slots of the class
are in the ring, above the bump pointer, or on their way to the prefetch or
the ring, the request waits for the refill. Only a class with no free slot at
all answers ``ok`` = 0, also two cycles after its handshake. Answers come in
request order.

A prefetch with 15 or fewer entries, counting the slots on their way in, is
refilled from its ring. One refill reads the ring line at the head and takes
the entries from the head to the end of that line, to the end of the ring, or
to the last entry, whichever comes first. One ring refill is in flight at a
time, and the lowest class that needs one goes first. A class whose ring is
empty takes slots from its bump pointer instead, one at a time, until its
prefetch holds 8 frames (class 0) or 4 slots (classes 1 to 7). Bump refills
are kept this shallow because each one is a bitmap access that competes with
host traffic on the near port. Refills run only while ``ENABLE`` is set, or
while a request waits, because the layout and the bitmap may not be set up
before.

Each slot on its way into the prefetch is first checked against N and the
bump pointer (``ErrAllocRange``), then its bitmap bit is read. A set bit is a
double allocation (``ErrAllocDoubleUse``). In both cases the slot is dropped
and never reaches the prefetch. Otherwise the bit is set and the slot joins
the prefetch. For example, a ring holding slot 3 twice hands slot 3 to the
prefetch once and reports the second copy, and no request sees either fault.
A class keeps at most two of these checks in flight, since checks of one
bitmap line wait for each other anyway.

Free
----

A free is taken into a two-entry queue, so ``free_ready_o`` is low only while
that queue is full or the layout is settling. From there it is converted to a
slot index and checked against N and the bump pointer. It is also compared with every entry in the prefetch of its
class, because a slot in the prefetch has its bit set and the bitmap alone
would not show a second free. A match is a double free
(``ErrAllocDoubleFree``) and drops the free. Then the bitmap bit is read, and
a clear bit is a double free as well.

A free that passes goes to the prefetch when it has room and to the ring tail
otherwise. The choice is made when the free enters the checks, which reserves
its place. A free bound for the prefetch leaves its bit set and writes
nothing, and a free bound for the ring clears its bit. A ring entry is written
as one 4-byte strobed write, and the ring count grows only when its write
response has arrived, so a refill never reads an entry that has not landed.

A free waits before its checks while an older check of the same slot is still
in flight. To avoid a race, the prefetch compare then sees every slot that is
about to land in the prefetch.

``frame_freed_o`` pulses when a frame has passed its check and is free again.
``slot_freed_o`` does the same for a slot of classes 1 to 7 and gives its
class on ``slot_freed_class_o``. From the cycle after the pulse a request of
that class is not answered empty, which the migration sweep relies on to keep
its dry page table in step with the allocator.
``free_frames_o`` counts the class-0 frames in the prefetch, in the ring, on
their way from the ring or the bump pointer into the prefetch, on their way
to the ring, and above the bump pointer. A frame freed into the prefetch is
counted once its checks have passed. The count lags the events by one cycle.

Prefetch depth
--------------

The prefetch depth is the ``PrefetchDepth`` parameter of ``mtc_alloc`` and
``mtc_top``, 32 by default. Every test runs at 32. Legal values are 4, 8, 16
and 32, and any other value stops elaboration with an error.

A refill, from the ring or the bump pointer, never fills more than half the
prefetch. Below a depth of 32 a ring refill therefore reads the ring line at
the head but takes only the entries up to the next aligned block of
``PrefetchDepth / 2`` entries, and a class is refilled from its ring once its
level is below ``PrefetchDepth / 2``. The bump depths of 8 and 4 are capped
at ``PrefetchDepth / 2`` in the same way. For example, at a depth of 4 a ring
holding slots at positions 6 to 11 refills two entries at a time (6 and 7,
then 8 and 9), reading the same ring line each time, and a class with an empty
ring bump-refills up to two slots. A failed refill read then drops only the
two entries of its block, and the next block of the same line is read again.

The formal proofs of the allocator (``alloc.sby``) run at a depth of 4,
which keeps the slot rule runs short enough for CI. They do not cover the
shipped depth, where a ring refill takes up to a whole line of 16 entries.
That case is left to the unit bench and the top-level tests, which run at 32.

Bitmap ordering
---------------

Up to four checks are in flight. Each reads its 64-byte bitmap line and
writes back only the byte that holds its bit, with a single strobe. A check
waits to read until every older check on the same line has its write
response, so two checks of one line never see the same old value. Checks on
different lines overlap.

A check is answered as soon as its line has been read, and a check that
leaves the bit as it is writes nothing. A check with a write keeps its place
in the buffer until its write response arrives, which keeps the next check of
the same line waiting. Refill checks leave one place in the buffer to frees.

Errors
------

Every fault is reported on the allocator's error port with page 0. For a
slot fault the syndrome holds the class in bits 31:29 and the slot index in
bits 28:0. For a free that is not on a slot boundary of its class, it holds
the sector instead of an index, and for a ring word with bits 31:29 set, the
low bits of that word.

An error response on a bitmap read drops the slot, whether it was on its way
into the prefetch, freed or drained, and reports ``ErrNearSlverr`` with the
same syndrome. An error response on the bitmap write comes after the slot has
moved on, so it is only reported. The bit may then be stale, and the next
check of that slot drops it as a double free or double allocation, so the
slot is lost but never shared. The other near-tier error responses are also
reported as ``ErrNearSlverr``, with these syndromes:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Syndrome and effect
   * - Refill read
     - class in bits 31:29, low bits of the ring line address below. The
       entries that refill would have taken are dropped, which at the full
       depth is the rest of the line.
   * - Ring entry write
     - class in bits 31:29, zero below. The entry still counts, and the
       bitmap check catches whatever stale index it holds.
   * - Save or restore line
     - zero in bits 31:29, the line number (0 or 1) below. The command ends
       with an error.

Save and restore
----------------

Save and restore are control-unit commands, accepted only while the block is
disabled. They wait until the allocator is idle. The control unit refuses a
save, before the allocator sees it, while a migration job or a delayed free
is still pending or the metadata cache holds entries dirtied since the last
flush started. The table and the rings would disagree after the reset
otherwise.

A save drains every prefetch into the ring tails, clearing the bitmap bit of
each drained slot, waits for all ring writes to complete, and then writes the
two save lines. The allocator keeps its pointers afterwards, so the block can
be enabled again without a restore. While the drain runs, ``free_frames_o`` leaves out the
drained frames that are between the prefetch and the ring. A restore reads the two save
lines, loads the pointers and empties every prefetch. The command reports an
error when any of these near accesses answers with an error, and a restore
then keeps the old pointers of the classes in the failed line.

The ring and bitmap bases are a running sum over the classes that takes a few
cycles to settle, so the allocator accepts no request for 15 cycles after
``ENABLE`` rises and after each command starts. The layout must not change
while a migration job is still running.

After a save, and before the block is enabled again, the bitmap matches the
table. A bit is set exactly when its slot belongs to a page, every other slot
below the bump pointer is in its ring once, and no slot at or above the bump
pointer is in use. ``FREE_FRAMES`` then equals ``FRAME_COUNT`` less the frames
held by pages. A testbench audits the bitmap this way. It flushes the metadata
cache, clears ``ENABLE``, lets the jobs in flight finish, runs ``SAVE`` and
compares. That order only works when no job commits after the flush, and the
``SAVE`` is refused otherwise. Frames and slots that were retired, and the
locations of QUARANTINED pages, cannot be told apart from leaked ones this
way.
