Migration engine
================

The migration engine runs every job of the page protocol in four job slots
(see Number of job slots), one per lock-table entry. Demand jobs (demand promotions, serve jobs and zero
fills) are started by host requests. Background jobs (demotions and background
promotions) are started by the CLOCK sweep, at most three at a time. This
section gives what the engine does that can be seen at the ports and in the
counters, and the bandwidth cap on background jobs.

A host read of a FAR page is promoted when a near frame is free and no host
write is waiting for one. Otherwise it runs as a serve job, which returns the
lines from the decompress buffer and leaves the page FAR. A background
promotion started while a write waits ends without taking a frame. A frame
freed while writes wait for one goes to a waiting write (Page protocol).

Traffic at the ports
--------------------

The engine's near bursts carry 3 in ID bits 7:6, as given for the near port,
and the engine's own tag in bits 5:0. The far port carries the engine's
traffic only.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Port
     - ID bits
     - Meaning
   * - near
     - 5:4
     - 0 for a frame write, 1 for a frame read
   * - near
     - 3
     - zero
   * - near
     - 2
     - set for a burst of a background job
   * - near
     - 1:0
     - job slot
   * - far
     - 3
     - zero
   * - far
     - 2
     - set for a burst of a background job
   * - far
     - 1:0
     - job slot

A job keeps one ID for all its bursts on a port, so its responses come back
in order. Frame reads belong to demotions only, and far writes too, so both
always have bit 2 set. Frame writes and far reads have it set for a
background promotion and clear for a demand promotion or a zero fill.

On the near port, frame writes share the AW channel round robin with host
and allocator traffic, whatever the job. Under a host write stream of one
line a cycle, a background promotion therefore sends each decoded line
within one round and its decode ends within the stream bound. Frame reads
of a demotion still wait behind host traffic for up to 32 cycles a burst,
except while free frames are short.

The decoded lines of the current decode and the 64 zero lines of a zero fill
take turns on the engine's frame write path. Zero fills of different job
slots are served in turn after the last one served, so a burst of zero fills
on two slots cannot hold off a third slot until its watchdog fires.

A demand promotion or serve job that waits for a stream buffer, or holds
one while a background promotion decodes ahead of it, preempts that
background promotion. Its decode is aborted, its frame is freed, the page
stays FAR and unlocked, and ``PREEMPT`` counts it. At most one background
promotion is being preempted at a time.

Promotions that time out
------------------------

A promotion whose watchdog fires logs ``JOB_TIMEOUT`` and leaves its page
FAR. How it ends depends on how far the decode got.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Watchdog fires
     - What follows
   * - before the decoder has taken the start
     - The start is withdrawn. For a demand read the engine itself sends
       every line of the read's forward range to the tracker poisoned, one a
       cycle, before the job ends.
   * - while decoding
     - The decode is aborted when it reaches the front, and the decoder sends
       the rest of the forward range poisoned.
   * - with frame writes outstanding
     - The job waits up to 2,048 cycles after the watchdog for their B. The
       frame goes back through the delayed free path if every write answered
       OKAY, and is retired if one failed or is still outstanding then.

Writes waiting for a failed promotion
-------------------------------------

A host write that waits for a write promotion cannot be completed once the
promotion has failed. If it replayed it would find the page FAR and start the
same promotion again. That one could time out again for as long as the far
tier stays slower than ``JOB_TIMEOUT``, or it could commit and hide the error
behind an OKAY. The job's unlock therefore tells the metadata unit that the
promotion failed, the unlock wake-up carries this, and every write waiting on
that page answers SLVERR. A write promotion counts as failed once it has
logged an error of its own, which is one of these:

* its watchdog fired (``ErrJobTimeout``), and the page stays FAR
* one of its frame writes answered SLVERR or DECERR (``ErrNearSlverr``), and
  the page stays FAR with its frame retired
* its decode failed on a CRC, a format check or a far SLVERR, and the page is
  quarantined

A lookup that the write had already sent when the failed unlock passed is
dropped by the metadata unit (answered ``Aborted``), so it takes no lock and
starts no second promotion. In the same way a read that has heard the fill
wake-up starting its own demand job takes that job, and a lookup it sent
before is dropped.

Reads waiting on the page replay as usual. A promotion that found no free
frame logged nothing, so its write replays and is answered ``RetryNoFrame``
by the metadata unit. Two examples follow. With 800 cycles of far latency
and ``JOB_TIMEOUT`` 300, a write to a FAR page answers SLVERR after one
timeout and the page stays FAR with its data intact
(``top_timeout_write_far``). A write of all 64 lines to a FAR page whose
first frame write answers SLVERR also answers SLVERR, and the page stays FAR
with its old data (``top_write_resp_failed_promotion``).

Demotions on the compressor
---------------------------

The compressor holds at most two demotions. The first one owns it from its
frame reads until it commits or fails, and its finished stream waits in one
half of the output buffer while its far writes run. As soon as the first
demotion has its result, the next demotion that wants the compressor reads
its frame and packs into the other half. It gets its own result when the
first one releases the compressor, and only then allocates its slot and
writes its stream. A slow far port therefore holds back the commits but not
the next compression. For example, with far AWREADY held low for 3,000
cycles from the first frame read, the second demotion reads its frame 620
cycles after the first one, not after the first stream's last B, and the
later demotions follow every 620 to 650 cycles (``make test``,
``top_demote_far_stall``).

No third demotion is granted while one waits behind the first, so the
encoder always has a free half. The watchdog of the second demotion starts
at its grant, so its ``JOB_TIMEOUT`` also covers the wait for the first one.
If the second demotion fails before it moves up (a near SLVERR on its frame
or its watchdog), it ends at once with its error, and the compressor is
flushed only when the first demotion releases it. The first stream is never
cut short by the job behind it.

Demotions that time out on the far port
---------------------------------------

Once a demotion's watchdog fires, the far port stops taking the stream from
the compressor and opens no further burst. It still owes the far tier what
AXI does not let it take back: an AW that is already valid stays valid until
it is taken, and every burst with an AW gets all its beats, sent without
strobes. The job gives the far port 256 cycles after the watchdog to close
its bursts. If they close in time, the job ends with ``JOB_TIMEOUT`` and the
new slot is freed when no B is outstanding, or retired when one is
outstanding or came back with an error.

If the far port is still on the job's burst after those 256 cycles (its AW
still waits for AWREADY, for example), the job logs ``JOB_TIMEOUT`` and
unlocks the page, which stays NEAR with its frame. The job slot keeps the new
slot until the far port has closed the burst and its B is back, and then
frees it if every B was OKAY or retires it otherwise. The job slot is not
offered for a new job before that. A demotion that the far port never took
up, because it was still busy with such a burst, frees its slot and ends at
the same point. Note that the 4,096-cycle wind-down bound after the watchdog
(``JobEndsWithinBound``) runs up to the unlock, and the wait for the B comes
after it.

The compressor is released when the job gives up, so the demotion behind it
moves up while the padded burst is still out, and it gives up in the same way
if the far port is still busy past its own watchdog. For example, with
``JOB_TIMEOUT`` 1,500 and far AWREADY held low for 6,000 cycles from the
first frame read, the first demotion's ``JOB_TIMEOUT`` is in the log 1,825
cycles after its frame read and the second one's 1,826 cycles after its own
(the test polls the log every 50 cycles). Every page reads back intact once
AWREADY returns, and the allocator audit finds no slot lost (``make test``,
``top_demote_overlap_watchdog``). When the B of the burst left behind answers
SLVERR, the first slot is retired instead and logged once
(``top_demote_overlap_watchdog_slverr``).

Bandwidth cap
-------------

Background bytes are the bytes of the bursts with ID bit 2 set, 64 per near
beat and 32 per far beat, counted in the cycle the burst's ``ARVALID`` or
``AWVALID`` is first asserted. Metadata traffic is never counted, including
the fills that the sweep's peeks cause.

The cap is a token bucket of bytes. It starts empty at reset and gains
``BW_BYTES`` every 1,024 cycles, up to ``BW_BURST``. Every background burst
takes its bytes from the bucket when it is issued. A job that stalled halfway
for tokens would keep its page locked and hold its frame and the compressor
or a stream buffer, so the host could wait on the cap. We avoid this by
reserving a job's bytes before the job exists. The sweep reserves 7,680 bytes
(a 4,096-byte frame transfer and the largest stream) before it locks the
page, and only while the bucket, less every reservation still open, holds
7,680 bytes. Until then the hand stops at the page it has picked, but the
page is not locked, so host requests to it go ahead. A started job never
waits for the bucket. When a background promotion takes a stream buffer its
reservation is lowered to its stream length rounded up to 32 bytes plus its
4,096-byte frame write, and whatever a job has not used is given back when
it ends.

A write of ``BW_BURST`` lowers the level to the new depth at once, but never
below the bytes still reserved by started jobs, because those jobs must run
to the end. The cap is checked against the bucket: a reference model that
keeps the same bucket, with 7,680 bytes reserved at each background job
start and each register value taken from the cycle it is written, finds the
bytes of every background burst in it. While neither register is written,
this gives the simpler form that the background bytes of the near and far
ports together are at most ``BW_BYTES`` plus ``BW_BURST`` in any 1,024
consecutive cycles.

For example, the bucket holds 16,384 bytes with ``BW_BYTES`` = 4,096 when
``BW_BURST`` is lowered to 8,192. The level drops to 8,192, one demotion is
started, and the next one waits until refills have brought the level, less
what the first still holds, back to 7,680 bytes. No 1,024 cycles then carry
more than 12,288 background bytes.

Demand jobs never wait for the bucket and never take bytes from it. Note the
consequences for software:

* A demotion still counts as background while free frames are short, although
  the near-port arbiter then treats its reads like host traffic.
* With ``BW_BURST`` below 7,680 no background job is started.
* With ``BW_BYTES`` = 0 from reset no background job is started. Setting it
  to 0 later stops new background jobs once at most ``BW_BURST`` more bytes
  have been issued.
* A background job is started only with its bytes in hand, so no page stays
  locked for the cap whatever the two registers are set to. There are at most
  three background jobs, so they leave one job slot to demand jobs, with the
  exception given under Number of job slots.
* Nothing is reserved while ``ENABLE`` is clear, and no stream buffer or
  compressor is granted to a background job. A background job still waiting
  for one then ends without a commit (a promotion frees its frame), so a
  planned reset never waits on the cap.

With ``BW_BYTES`` = 8,192 and ``BW_BURST`` = 16,384, at most 24,576
background bytes pass in any 1,024 cycles, and about one demotion of a
compressible page per 1,024 cycles in the long run.

Demotion outcomes
-----------------

A demotion ends in exactly one of the outcomes below, each counted once in
the counter named. Only the outcomes of the last row are logged.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Case
     - Counter
     - Page afterwards
   * - stream written and committed
     - ``DEMOTION``
     - FAR, the frame freed
   * - all-zero page
     - ``ZERO_PAGE``
     - ZERO, the frame freed
   * - stream longer than 3,584 bytes
     - ``INCOMPRESSIBLE``
     - NEAR with ``incompressible`` set
   * - commit answered aborted because a host write looked the page up after
       the lock, or the watchdog fired while the demotion waited for the
       page's writes
     - ``ABORT``
     - NEAR, and a slot already written is freed
   * - the class of the stream has no free slot
     - ``EMPTY_RING``
     - NEAR
   * - ``ENABLE`` cleared before the demotion took the compressor
     - none
     - NEAR
   * - near or far SLVERR, or the watchdog fired once compression had started,
       even if a host write has looked the page up after the lock
     - error counter and log
     - NEAR, and the new slot is freed or retired

A class has no free slot only when its prefetch, its ring and the slots above
its bump pointer are all empty and no freed slot is on its way back (see the
allocator section). During a demotion storm that uses up a class, every
further demotion of that class ends at ``EMPTY_RING`` with its page left NEAR
and its frame still in use, and the compressor is released at once. Nothing
waits for a slot, so no job hangs on an empty class.

Dry classes
-----------

The class of a page is known only after its compression, so every demotion
that ends at ``EMPTY_RING`` has cost a full compression. If the sweep kept
picking such pages, a dry class would take the compressor and the background
job slots away from the classes that still have slots. We avoid this with a
table of dry pages in the sweep. It has 16 entries, each holding a page
number and its class. A demotion that ends at ``EMPTY_RING`` enters its page
while an entry is free, and the sweep does not demote a page that is in the
table. An entry is removed in these cases:

* the allocator reports a slot of its class given back (by a promotion, an
  aborted or failed demotion or a ``RELEASE``), which removes every entry of
  that class,
* the sweep finds the page referenced, because a page that was used may pack
  to another class now,
* the sweep is stopped by ``ENABLE`` or ``MIGRATE_ENABLE``, which empties the
  table.

For example, with class 1 dry and class 2 short of two slots, each dry
class-1 page is compressed once and then passed over, so the background jobs
go to the class-2 pages on the next turn. When a promotion frees a class-1
slot, all class-1 pages become candidates again.

A page can also be used while its own demotion is still running. The hand
may come round to it in that time, and the peek clears the reference bit of
a locked page as well, so the use would be gone by the time the page is
entered. The sweep therefore remembers the pages of the demotions it has
locked until their unlock, and marks a page that a peek finds referenced. A
marked page is not entered when its demotion ends at ``EMPTY_RING`` and is
compressed again on the next turn.

A freed slot spends some cycles in the allocator's free checks before a
request of its class can see it, and that time depends on the traffic. An
empty answer can therefore come after the slot was freed and be reported
after the class was cleared. We order the two events with a slot-back count
per class in the sweep instead of a delay:

* the allocator reports a slot of classes 1 to 7 (``slot_freed_o``) when the
  slot retires from its checks, which is the point from which a request of
  the class no longer gets an empty answer,
* every report clears the entries of its class at once and adds one to the
  class's 4-bit count,
* the count of the class is taken with the allocator's empty answer and
  travels with the dry report, and the page is entered only if the count has
  not moved since (and no report of the class arrives in that cycle).

For example, if a promotion's class-1 slot retires in the cycle the
allocator decides a class-1 demotion is empty, the report arrives after the
answer is taken, the counts differ and the page stays out of the table.
The dry report follows the answer by one cycle, so at most one slot-back can
fall in between, which the assertion ``DryReportRecent`` checks. The
assertion ``DryClearedOnRefill`` checks that no entry of a class is left the
cycle after its slot-back.

With more than 16 dry pages the pages left out are tried again each time the
hand reaches them, as without the table. The table only decides which pages
the sweep picks. A started demotion ends as before.

While all three background jobs are busy, the hand stays on the candidate it
has found and peeks it again when a job ends. If it moved on, the candidates
just ahead of it would take the jobs on every turn and the ones behind them
would never be started. For example, with 20 dry class-1 pages, 16 are
entered and the other four are compressed on every turn, not only the three
that happen to find a free job.

The commit of a demotion is one conditional metadata operation. The lookup
of a host write that aborts the demotion (Jobs and locks) sets the lock's
abort flag, and the commit then answers aborted and leaves the page NEAR with
the write's data.

Other counters
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - ``PROMOTION``
     - demand and background promotions committed NEAR (zero fills are not
       promotions)
   * - ``SERVE``
     - serve jobs that returned their lines and set ``referenced``
   * - ``PREEMPT``
     - background promotions that lost their stream buffer to a demand job
       and were abandoned with the page still FAR

Races with the sweep
--------------------

A background promotion is started by a lock operation that names the state
the sweep saw. When a demand request has locked or changed the page in the
meantime the lock fails and the sweep moves on. When the sweep's lock comes
first, the demand request waits for the unlock and replays. A background
promotion that finds free frames at or below ``HIGH_WATERMARK`` when it
starts unlocks without taking a frame, so it never competes with a write
waiting for one.

Number of job slots
-------------------

The number of job slots is the ``Jobs`` parameter of ``mtc_migrate`` and
``mtc_top``, 4 by default, and every test runs with 4. The legal values are
2 and 4, and any other value stops elaboration with an error. Every
sub-module that holds per-job state takes the same parameter, and job numbers
in the port structs keep their full width, with the upper bits zero when
fewer jobs are built.

Two rules scale with the parameter:

* At most ``min(3, Jobs - 1)`` background jobs run at a time, so one slot is
  left for demand jobs. With 2 slots that is one background job. A slot whose
  background job was ended by its watchdog is not offered to a new job until
  its memory responses are in, and it no longer counts as a background job.
  Such a slot is neither free nor background, so three new background jobs
  can take the other slots and demand jobs can then find every slot busy
  until a job ends. With ``JOB_TIMEOUT`` = 1 and background jobs running,
  background bursts are outstanding on all four slots at once.
* The delayed free queue keeps 2 places per job slot for job frees, and a
  ``RELEASE`` command is taken only while the rest of the queue has room.

The lock table has one entry per job slot, so the metadata unit must be built
with the same number of lock entries. The sweep keeps its table of pending
demotions at 4 entries whatever the parameter, which is more than 2 slots
need.
