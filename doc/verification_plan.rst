Verification plan
=================

The block is verified at the top level against one transaction-level
reference model, written from the interface specification without reading
the RTL. The decompressor and the compressor, the two hardest units, also
have benches of their own with liblz4 as the independent codec. The
metadata unit has a unit bench with its own model of the table. The shared
modules have a small bench. Expected values come from the reference model,
liblz4 or zlib, never from the design.

Benches
-------

.. list-table::
   :header-rows: 1

   * - Bench
     - Scope
     - Reference
   * - ``dv/tb/top``
     - ``mtc_top`` with host driver, near and far memory models, APB driver
     - transaction-level model of pages, entries and tiers, liblz4, zlib
   * - ``dv/tb/top_small``
     - the top-level bench built at the reduced size configuration, which
       runs ``tier_round_trip`` and ``near_first_writes_aw_after_w`` with
       bursts of at most 8 lines
     - as the top-level bench
   * - ``dv/tb/decomp``
     - ``mtc_decomp`` alone, corpus and crafted streams, fuzzing
     - ``LZ4_decompress_safe`` at 4,096 bytes, zlib ``crc32``
   * - ``dv/tb/comp``
     - ``mtc_comp`` alone, corpus pages
     - ``LZ4_decompress_safe``, ``LZ4_compress_default`` for the size ratio
   * - ``dv/tb/meta``
     - ``mtc_meta`` alone with a near memory model
     - a model of the table and the cache rules
   * - ``dv/tb/host``
     - ``mtc_host`` alone with a metadata responder and a near memory model,
       and the write buffer RAM on the register-file macro models
     - byte-level reference memory, a reference array for the RAM
   * - ``dv/tb/infra``
     - FIFO, CRC-32, SECDED codec, near-port arbiter against a memory that in
       alternate phases waits for WVALID before AWREADY
     - table-driven CRC, scoreboards

The test list is ``dv/tests.list``. ``make test`` builds every bench and runs
every line on fixed seeds with assertions on and random initial state. A line
marked ``known`` is a test that fails on the current design and is listed in
the known issues. It is run and reported, but does not fail the suite.

Corpus
------

The corpus is built by the benches themselves from ELF files and Python
sources found on the machine, cut into 4 KiB pages, plus zero, random and
repeating pages. The list of files used is printed by each run. Far pages for
the top-level tests are compressed with ``LZ4_compress_default`` and
``LZ4_compress_HC``.

The corpus changes with the build host, so the decoder's error codes are
raised at the top level by crafted streams in ``dv/cases`` instead, one text
file per stream named by the code it must raise. Their literal bytes depend
only on their place in the stream, so every machine builds the same streams.

Invariants
----------

The reference model checks these in every top-level test:

* A host read returns the last data written to that line, or poison.
* Each far sector and each near frame belongs to at most one page.
* Every job ends within its bound, and every host transaction completes
  (a cycle watchdog fails the test when nothing moves).
* Responses of one ID come back in order, and R beats of different reads are
  never interleaved.

Random corruption
-----------------

``corrupt_random`` runs host traffic over NEAR, ZERO and FAR pages with the
sweep on while the testbench corrupts what the block must not trust. It
damages metadata entries in the table (one or two bit flips, or a valid
codeword whose fields fail the fill checks), flips bits in fill beats, fails
whole fills with SLVERR, damages far beats of stored streams (a bit flip, or
SLVERR in mid-burst or on the last beat, on every read or on the first only),
and answers SLVERR to some host reads of frames and to the first line of some
demotion reads. Each kind of corruption is given pages of its own, so every
poisoned beat and every log entry can be traced to exactly one cause.

A damaged entry may never be read, so a report is accepted only for damage
that a fill beat carried, and at most once per damage. Damage placed before
the block starts must be reported once its page is filled. At the end we stop
the sweep, flush the cache, and force every damaged entry still in the table
through a fill of its own, which must report it exactly once. The pages with
damaged streams are then read alone, and each must end within 1,200 cycles of
AR and have exactly one stream error logged. Every counter must equal the
number of log entries of its codes, the log must not overflow, no job may
reach its watchdog, and every page with a logged stream or entry error must be
QUARANTINED in the table. ``make soak`` runs the same test on many seeds for
longer, together with ``corrupt_mixed``.

Write-response errors
---------------------

``corrupt_write_resp`` runs the same kind of traffic with the sweep on, while
the memory models answer write bursts with errors. The memory either stores
the data of a failed burst or drops it, chosen at random, because a real
controller can do either. The pages share 48 cache sets, so entries are
evicted and written back under traffic, and every fourth round ends with a
quiet spell for the sweep and a flush. Halfway through, a demotion storm with
promotions held off and then a read of every page free enough frames and
slots that the allocator writes its rings. The injections and what the test
expects of each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Failed write
     - Expected
   * - host line write to the frame of one of 32 incompressible NEAR pages,
       SLVERR or DECERR
     - the host write answers SLVERR and the page stays NEAR. Every line of
       the write holds either its old or its new data. Each failed write is
       reported as ``ErrHostNearSlverr`` for its page.
   * - frame write of a promotion, SLVERR or DECERR, at most one per job ID
       in 4,000 cycles
     - the frame is retired and never used again, and the page keeps its
       data
   * - frame write of a zero fill, as above
     - the page is QUARANTINED with no location, the waiting write answers
       SLVERR, and every request accepted after it fails
   * - far write of a demotion, SLVERR, at most one per job ID in 4,000
       cycles
     - the page stays NEAR with its data, and the slot is retired
   * - metadata write-back, SLVERR one to three times in a row
     - the write-back is retried, and the table ends with the newest entry.
       Nothing is reported, because ``META_WB_SLVERR`` is logged only after
       four failures.
   * - allocator ring or bitmap write, SLVERR or DECERR
     - one ``ErrNearSlverr`` report from the allocator with the class (and
       the slot for a bitmap write). A write that did not land may cause one
       allocator fault, and no slot is given to two pages. Reports are paired
       with failed writes one to one by a full matching, because a report of
       class 0 and slot 0 fits both a ring write and a bitmap write.

The reference model keeps both values of every line of a failed host write
until a read tells them apart. From then on the line has one value, so a
later read that returns the other one fails. A retired frame must never
again be read by the host or a demotion or written by the host, and a
retired sector never read or written, which the testbench checks at every AR
and AW. The table is audited after the demotion storm, while many pages are
FAR. At the end we stop the sweep, audit the table again, read every page
whole, flush the cache and audit it a third time. Every failed frame or far write must give exactly one
``ErrRetired`` report, a failed frame write one ``ErrNearSlverr`` report from
the migration engine (a preempted promotion may give none), and a failed far
write at most one ``ErrFarSlverr``. A read or write of a page that jobs move
may fail only if a failed frame write of that page was reported, and the pages
QUARANTINED in the table must be exactly the ZERO pages whose zero fill was
reported failed. The counters must match the log and no job may reach its
watchdog.

The specification leaves four outcomes open, and the test accepts each of
them. A line whose own near write failed may hold its old or its new data. A
host write with several failed bursts may be reported once or once per
burst. A read served by a promotion whose frame write failed may return
its lines with data or with poison. DECERR on a near write is taken as the
same failure as SLVERR.

The random run cannot tell which host request waited for which job, so the
outcome of a failed promotion is checked on its own by
``write_resp_failed_promotion``. It fails the first frame write of a demand
promotion once under a read of a whole FAR page and once under a write of
it. The page must stay FAR, the write must answer SLVERR, each failure must
give one ``ErrNearSlverr`` and one ``ErrRetired`` report, and the read may
return data or poison.

``failed_promotion_no_replay`` runs 48 such promotions, three under a write
for each one under a read, with ``RETRY_BACKSTOP`` 1 to 3 and the first,
second or third frame write failing, while one-line requests to NEAR pages
of the same and other cache sets keep the metadata unit busy. A lookup that the write sent before the unlock can then be
answered after it. Nothing may start a second job for the page, so each
trial must see one stream read, no frame write after the host's answer and
one ``ErrNearSlverr`` report, and after the last trial every page must be
FAR with its old stream and ``PROMOTION`` must read 0.

Mixed corruption
----------------

``corrupt_mixed`` runs both families of faults at once. The pages of
``corrupt_random`` keep their place and the pages of ``corrupt_write_resp``
are moved up by 512, so the two sets never share a page or a table line,
but they do share cache sets, jobs, the allocator and the log. Each round
sends the host traffic of both runs, and the sweep demotes and promotes
pages of both sets. Every fourth round ends with a quiet spell and a flush
under write-back errors. Halfway through, a demotion storm is followed by an
audit, a ``RELEASE`` of 40 NEAR pages of the write side and a read of every
page of the write side. The releases free more frames than the prefetch
holds, so the allocator writes its frame ring, which the hand of a sweep over
8,192 pages rarely makes it do within the run. Host and far write errors are
injected at 60 and 200 in 1,000 bursts instead of 30 and 60, because half
the traffic goes to the read side. The run fails unless every kind of fault
took effect at least once (host line, frame, far, write-back, ring and
bitmap writes, and table entries, fills, far beats and near reads).

A failed frame or far write can hit a job of any page, so the pages of the
read side accept what such a job leaves behind (poison on a read, SLVERR on
a waiting write). A failed promotion does not quarantine its page, so on
these pages the reference model no longer requires every access after the
first error to fail. Only the persistent far faults keep that rule, and the
final check still finds every page with a reported stream or entry error
QUARANTINED in the table.

Each log entry is checked by the family that can have caused it. Entry,
fill, CRC, format and quarantining far errors belong to the read side, and
``ErrRetired``, allocator reports, ``META_WB_SLVERR`` and far errors without
a quarantine belong to the write side. Host near errors go by page. A
migration ``ErrNearSlverr`` without a quarantine can come from a failed
demotion read or a failed frame write, so we count those together: there
must be at most one per failed demotion read or frame write, and at most
``PREEMPT`` fewer. A promotion that has read a damaged far beat reports only
its stream error, so the frame writes of its job slot are not failed for
``JOB_TIMEOUT`` cycles after such a read. The invariants and the final
accounting of both runs are the same as in the two tests alone, and the
table is audited after the storm and at the end. ``make soak`` runs
``corrupt_random`` and ``corrupt_mixed`` on every seed.

Bandwidth cap
-------------

``bw_cap_change`` follows the bucket of the migration engine section with a
reference model fed by the background bursts at the ports and the register
writes. The bucket is empty at reset, and a refill lands in every cycle that
is a multiple of 1,024 cycles after reset is released. A burst is charged in
the cycle its ``ARVALID`` or ``AWVALID`` is first asserted, after the refill
of that cycle. A register value holds from the cycle after its APB access,
and a ``BW_BURST`` write cuts the level in that cycle before the refill. The
specification leaves the order within a cycle open. The order we took lets a
burst use the refill of its own cycle, which is at most ``BW_BYTES`` more
than the other order allows, and only in that cycle. The refill cycle itself
is pinned only from one side. With the model's refills 16 cycles later the
check fails on seeds 1 and 3, and with them 12 cycles later it passes, so a
design that refilled up to 12 cycles early would go unnoticed. A later
refill only makes a design stingier, and the model passes with its refills
256 cycles earlier.

The jobs are rebuilt from the bursts of each job slot. A demotion holds
7,680 bytes less what it has issued, and a background promotion holds its
stream and frame bytes less what it has issued. A job start and end cannot
be seen at the ports, so the model takes the following bounds, with
``JOB_TIMEOUT`` as T, and no job may pass its watchdog:

* A job ends within T of its first burst, so it may hold what a demotion
  left unused until then.
* A job is admitted within 3T before its last burst, because a demotion may
  wait for the compressor behind two others.
* At most three background jobs hold a reservation at once.

At a cut the model takes the largest floor these bounds allow, so it never
holds less than the design. Every burst must find its bytes in the bucket,
and every job must have seen 7,680 free bytes (the level less the
reservations of jobs certainly running) at some cycle since it could have
been admitted. While ``BW_BYTES`` and ``BW_BURST`` are both 7,680, the level
never passes 7,680, so every job must start on exactly 7,680 free bytes. A
model one byte smaller then finds no admissible cycle, and one byte larger
finds a job with 7,681 bytes free, so both variants fail. We ran seed 1
with the model's depth one byte and 32 bytes smaller and larger, and all
four runs failed. Windows of 1,024 cycles that start at least 4T after the
last register write, with the level within the depth, must carry at most
``BW_BYTES`` plus ``BW_BURST``.

Charges are whole bursts, so a bucket that is one byte too generous only
shows when the level sits exactly on the 7,680 bytes of an admission.
``bw_cap_exact`` holds it there with demotions waiting behind the cap. The
depth is first 7,679 bytes, with the bucket filled before the sweep is
enabled. ``BW_BYTES`` is then written to 0 and ``BW_BURST`` raised to 7,680,
so the level stays one byte short. Last, ``BW_BURST`` is cut to 7,678 with no
job open and ``BW_BYTES`` set to 1, with ``BW_BURST`` back at 7,680. The first
refill after that brings the level to 7,679 and the second to 7,680. No
background burst may appear before the second refill, and one must appear
within 1,024 cycles after it. The bucket model, its admission check and its
overdraw check run on the same bursts. On the design the first burst comes 16
cycles after the second refill on every seed. The seed only moves the first
register writes by a few cycles, and the later phases are aligned to the
refill windows, so the three runs see the same cycles from then on.

We checked the test against two one-byte faults, each applied with ``sed``
to a copy of the RTL outside the repository and never committed. Both
change the bucket of the migration engine.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Design
     - Seeds 1, 2, 3
     - First background burst, run times
   * - as committed
     - pass
     - cycle 21,528, 2.6 s, 3.0 s and 3.2 s
   * - depth one byte larger (``ceiling`` plus 1)
     - fail
     - cycle 3,365 to 3,395 with ``BW_BURST`` at 7,679, 3.4 s, 3.9 s and 4.2 s
   * - one byte more per refill (``refilled`` plus 1)
     - fail
     - cycle 10,264, the first refill with ``BW_BYTES`` at 0, 4.3 s, 3.9 s and 4.2 s

The runs are ``make test`` rows ``top_bw_cap_exact``, ``_s2`` and ``_s3``
(times as reported by the test runner). The last phase catches both
faults alone. With the sweep enabled only for that phase (a local edit of
the test that was not committed), both faulty copies started a demotion at
cycle 20,504, after the first refill, and failed on seeds 1 to 3, while the
design passed. ``bw_cap_change`` still passes on both faulty
copies on seeds 1 to 3, because its level never rests one byte from a
threshold for long.

Cover points
------------

The cover points seen at the top level are written as covergroups and cover
properties in ``dv/cover/mtc_cover.sv``, which is bound into ``mtc_top`` in
the top-level bench. They watch the host ports, the far port and the signals
between the units (metadata answers and wake-ups, error reports, decoder
results and migration events). Nothing is counted before the first reset has
been released, because until then the block's flops hold random values.
``make coverage`` reads their counts from the merged coverage data and lists
every bin that no test hit. A bin that no test can hit yet is named, with its
reason, in ``dv/known_misses.txt``, one line per bin. ``make coverage`` fails
when a bin is missed that the list does not name, and also when a named bin is
hit or does not exist, so the list stays exact.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - every burst type (INCR, WRAP, FIXED) with every size, ARLEN/AWLEN 255
     - top
   * - every hazard pair on one line (RAW, WAR, WAW) and a read behind a write to a ZERO page with the lock table full
     - top
   * - metadata hit, miss, eviction of a dirty entry, victim-buffer hit
     - top, meta
   * - every retry reason and its wake-up, including a wake-up in the pipeline window
     - meta, top
   * - single-bit and double-bit entry errors, fill SLVERR, write-back SLVERR with a newer victim of the same page
     - top, meta
   * - every decoder error code, offsets 1 to 15 crossing a 16-byte beat, overlapping copies at offset 1
     - decomp
   * - one sequence breaking several format rules at once, for each precedence of the format checks
     - decomp
   * - four sequences merged into one beat, each copying bytes produced earlier in that beat or reading the page buffer
     - decomp
   * - far SLVERR on the last beat of a stream, far bit flips
     - decomp, top
   * - four far jobs at once with the far model reordering
     - top
   * - zero, incompressible and compressible demotion, each with a host write between compression and commit
     - top
   * - empty free ring during demotions, double free and out-of-range index in a ring
     - top
   * - reset in mid-traffic, and an access in the first cycle after reset
     - top

Directed top-level scenarios
----------------------------

Each scenario below is a directed test of its own in ``dv/tests.list``, on top
of the random tests. They come from the design review and the protocol
models.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Expected outcome
   * - back-to-back writes to one ZERO page, two reads of one FAR page
     - one job per page, every write lands, both reads return the page
   * - a sweep promotion racing a demand promotion of one page
     - one job, the page comes near once
   * - a host write between compression and commit of a demotion, for a compressible, an all-zero and an incompressible page
     - the demotion aborts, the page stays NEAR, the write is kept
   * - sweep promotions of 48 referenced FAR pages while host reads and writes reach the same pages at random times
     - every page is promoted exactly once, no frame or slot is lost
   * - host writes at random times and aimed at demotions under way, with a slow far tier
     - at least one demotion aborts, no committed stream lacks a write
   * - a demotion storm with far regions of three and four slots in classes 1 and 2, under host traffic
     - the dropped demotions are counted in ``EMPTY_RING``, the pages stay NEAR and read back, every slot of both classes is used, and the sweep fills the slots again once promotions free them
   * - demotions of 16 compressible pages while the far tier holds AWREADY low for 3,000 cycles from the first frame read
     - a second demotion reads its frame during the stall, every demotion commits within ``JOB_TIMEOUT`` of its frame read, and no error is logged
   * - ``JOB_TIMEOUT`` 1,500 with far AWREADY held low for 6,000 cycles from the first frame read, once with every B OKAY and once with a SLVERR on the B of the burst the first demotion left behind
     - both demotions log ``JOB_TIMEOUT`` within 400 cycles past their own ``JOB_TIMEOUT``, every log entry is ``JOB_TIMEOUT`` except one retire of the first slot after the SLVERR, and every page reads back
   * - rings restored with a repeated slot, indices past the region and above the bump pointer, a word with bits 31:29 set and a slot that a page owns, and two FAR entries naming one slot
     - each fault is logged once with its code and slot and the slot is dropped, and after a save the rings, the bitmap and the table give no slot to two owners
   * - a background-heavy load at several ``BW_BYTES`` and ``BW_BURST`` settings, zero included, with demand reads in the same run
     - background bytes at the ports stay within the bucket in every 1,024-cycle window, and demand reads are not held
   * - ``BW_BYTES`` written to 0 and ``BW_BURST`` cut below one job while a background job holds its page, and ``BW_BURST`` lowered under a full bucket
     - the job ends within its bound and host reads of the page answer, and a bucket model cut at each depth write finds the bytes of every background burst
   * - a background promotion under a host write stream of one line a cycle, with a demand read of another FAR page behind it
     - the promotion's frame writes pass within one round, and both streams end within 1,200 cycles
   * - far SLVERR on the last beat of a stream while the near model reorders the frame writes
     - poison, log, page QUARANTINED, the new frame is never reused while a write to it is outstanding
   * - a job watchdog ending with a frame write outstanding, a release command racing a held host write
     - the frame or slot returns to the allocator only after the write's B
   * - four far jobs at once with the far model reordering across IDs
     - every job completes, ``far_rready_o`` never drops
   * - near SLVERR on a promotion write, a zero-fill write and a demotion read
     - the job fails before it commits, the page keeps its old state
   * - metadata entries with valid check bits but a bad length or class
     - QUARANTINED, logged, no far read issued
   * - cold metadata over many more than 16 pages, a set with four locked pages
     - every request completes
   * - narrow INCR, WRAP and FIXED reads and writes with ARLEN and AWLEN 255
     - accepted and completed, data as the model predicts
   * - a promotion under saturating host writes, a far read while background promotions run
     - the promotion ends within its bound, the far read is served ahead of the background job
   * - a read behind a write to the same line of a ZERO page while every lock entry is in use
     - the read returns the write's data
   * - a table region whose write-backs always fail
     - its pages read QUARANTINED, other pages of the same sets keep working
   * - near SLVERR on every table access of the upper half of an 8,192-page table, at a base whose block index ends in 0xE1 and at a random base across a 4 GiB boundary, until all 16 blocks of that half are given up
     - the damaged pages answer SLVERR and every page of the lower half keeps its data
   * - eight damaged table regions of one to three blocks, given up a block at a time, then a ninth one block away from its nearest region
     - every page of the healthy blocks keeps its data, except that the ninth region may take the block between it and its nearest region
   * - a write-back that fails while a newer copy of the same entry is evicted
     - the table ends with the newer copy
   * - flush, allocator save, reset, allocator restore, with live NEAR and FAR pages
     - every page reads back, no frame or slot is handed out twice
   * - ``SAVE`` with a demotion in flight, and ``SAVE`` after a ``FLUSH`` that a demotion commit has overtaken
     - the ``SAVE`` is refused with status 1, and after the jobs end, a ``FLUSH`` and a retried ``SAVE`` every page reads back with ``FREE_FRAMES`` and the rings matching the table
   * - a full near tier, host reads of many FAR pages and a write to a FAR page
     - reads are served, the write completes once demotion frees a frame
   * - sixteen frames held by NEAR pages, 24 one-line reads of 48 FAR pages kept outstanding while the sweep demotes, then a one-line write to another FAR page
     - the write answers OKAY with no ``ErrCapacity``, and every read returns its data
   * - eight reads of one NEAR, FAR or ZERO page waiting on a fill that brings a double-bit entry error
     - every beat poisoned, the write answers SLVERR, no far read, one log entry with its syndrome and one count per page
   * - far pages stored as nothing but minimum sequences, at offsets 1 to 15 and at offset 1 throughout, read with a metadata miss at 60 cycles of near and far latency
     - the last line within 1,200 cycles of AR, with the data liblz4 decodes
   * - host requests, fills and evictions of one cache set in consecutive cycles, then ``QUARANTINE`` and ``RELEASE`` of NEAR pages of the set
     - after each flush ``incompressible`` and ``referenced`` in the table are as the accesses left them, and each release returns its frame
   * - ``JOB_TIMEOUT`` swept from 100 to 700 cycles, and lowered mid-job, under two and three demand reads that meet in the decoder
     - every read ends with data or poison, the pages stay FAR and read back, and every frame is NEAR, free or retired
   * - a host write to a FAR page whose promotion passes ``JOB_TIMEOUT``, and a demand read that times out in the middle of its decode
     - the write answers SLVERR and its page stays FAR, and a frame whose writes all answered OKAY is freed, never retired
   * - demand reads at stepped delays after a background stream starts, sweep locks that meet demand reads, background watchdogs, the sweep switched off mid-job and every demotion outcome
     - every read returns its data, and afterwards a bucket of exactly 7,680 bytes still admits a background job
   * - ``BW_BURST`` cut to 1,024 while two demotions hold their reservations
     - both finish, and no further job starts until the depth is restored
   * - writes with AWLEN 255 at sizes 0 to 4 on NEAR, ZERO and FAR pages
     - OKAY, and the data the model predicts
   * - far streams with a matching CRC that end short of 4,096 bytes, carry a length field of 17 to 3,500 extension bytes, or are cut short by their stored length
     - every line from the first one not decoded is poisoned, one log entry with a format code (``ErrFmtShort`` for the short blocks), page QUARANTINED
   * - demotions of a class whose two slots are taken, then a release of one of them
     - ``EMPTY_RING`` with the pages NEAR and their frames kept, then exactly one demotion
   * - host reads of 24 to 64 lines with near SLVERR on 2 to 24 of their lines, alone and two at a time
     - exactly the failed lines poisoned, one ``ErrHostNearSlverr`` entry per read with its page, source host, zero syndrome and no quarantine, the counter up by one per read
   * - 24 failed single-line host reads and 24 failed single-line host writes answered back to back
     - every failed read logged once and every failed write at least once
   * - each crafted stream of ``dv/cases`` (every format code, a CRC mismatch and a far SLVERR) in a FAR page, read whole
     - every line from the faulting sequence on is poisoned, and lines before it come back with the data liblz4 decodes where the decoder had written them before it found the fault, all within 1,200 cycles of AR. One log entry with the page and the stream's code, one count and the interrupt of its class, the page QUARANTINED, and a CRC mismatch or far SLVERR poisons every line
   * - a near memory that holds AWREADY and WREADY high, under host traffic over NEAR, ZERO and FAR pages with metadata write-backs, allocator writes and sweep demotions
     - a single-beat write's AW and W beat are taken in one cycle, every W beat lands with its own AW, and every read and the flushed table match the model
   * - ``INIT`` of 1,024 pages after a cold start, against a near memory that raises AWREADY one cycle after it has seen AWVALID and WVALID high together and holds WREADY high
     - ``CMD_STATUS.BUSY`` clears within 56 cycles per table line and 400 more, which covers one line at a time at 40 cycles of latency, every entry is zero, the line past the table is unchanged and the pages read as ZERO
   * - the first allocator bitmap write, host line write to a NEAR page, metadata write-back from a set of six pages, zero fill and promotion, then mixed host traffic over NEAR, ZERO and FAR pages, against that near memory and against one that takes every W beat of a burst before it raises AWREADY
     - each of the first writes completes within a few memory round trips, every W beat taken ahead of its AW goes to the next AW in order, and every read and the flushed table match the model. The runs with ``+policy_from`` keep the default handshake until one of the steps and switch after 1,000 cycles without a near write, so that the write of that unit is the first one the memory sees under the policy
   * - sweep demotions of 16 compressible pages against a far memory under each of those two write orders
     - the first far write completes within ``JOB_TIMEOUT`` and 2,000 cycles of the sweep start, every page goes FAR and then reads back whole
   * - every input of the host, near, far and APB ports changed between two clock edges, one at a time, to its inverse or to a random value, under host traffic over NEAR, ZERO and FAR pages with metadata write-backs, allocator writes, sweep demotions and promotions and register accesses
     - no output moves before the next edge, every output is back once the input is restored, and every input is probed at least 50 times while its channel is busy
   * - ``INIT`` with the table base 0, 16, 32 and 48 bytes into a line and ``PAGE_COUNT`` of 1 to 5, 27 to 29 and 300, over a table area filled with a pattern
     - exactly the entries of pages 0 to ``PAGE_COUNT`` - 1 become zero, no other byte changes, and the first and last pages can then be written and read
   * - a host write to a ZERO or a FAR page whose job passes its watchdog, with ``JOB_TIMEOUT`` 1, or 600 with the job's frame writes answered after 1,000 cycles
     - the write, and a second one waiting on the same job, answers SLVERR within the job's bound, ``JOB_TIMEOUT`` is logged once, the page keeps its state and NEAR pages are served meanwhile
   * - the host holds BREADY low over 34 one-line writes, holds RREADY low over a 64-line read and a read waiting for slots, or sends 33 AWs without their W beats, then reads or writes a NEAR page on lines that no held transaction touches. ``channel_independence_mix`` repeats this in 40 rounds of random length on shared pages, with reads and writes on the held lines mixed in
     - the unrelated read or write completes while the channel stays held, within two near round trips, two cycles per beat and 64 cycles. After the release every transaction completes, transactions on common lines keep acceptance order, and the flushed table matches the model. The mix sends its second unrelated batch after the transactions on held lines and fails (marked known, see the known issues), and its ``keep_rule`` runs send that batch ahead of them, as the Interface specification (Ordering) asks of a host
   * - 16 frames all NEAR, a one-line write to a FAR page answered with no free frame, then a 64-line write that needs every write slot, then one-line writes to each NEAR page, with the sweep started later. Again with the later writes to FAR and ZERO pages, and with the frame freed by ``RELEASE`` of a page that a write queued behind the 64-line one will write, or with that ``RELEASE`` alone
     - every write answers OKAY within half of ``WRITE_WAIT_TIMEOUT`` of its AW, demotions free frames, the first demand job after the sweep starts is the waiting write's promotion, the released frame goes to the waiting write within 4,000 cycles, and every page reads back
   * - one-line reads waiting for the lock of a promotion, a write promotion, a zero fill or a serve job with a 64-line read and more reads behind them, with and without free frames and with a write waiting for a frame. Then a full near tier with 64-line FAR reads, one-line reads and writes of 1 to 64 lines
     - every read returns its data and every write answers OKAY, each within four ``JOB_TIMEOUT`` periods of acceptance, and in the mix within one period per open write and one more, with no ``JOB_TIMEOUT``, ``CAPACITY`` or log entry
   * - every frame in use, a one-line write to a FAR page waiting for a frame, and a second write whose beat the host sends only after the first write's B, to another FAR page (16 rounds at offsets over two ``RETRY_BACKSTOP`` periods) or to a NEAR page that the sweep demotes, before or while the demotion runs
     - the first demand job after the sweep starts is the first write's promotion, which answers OKAY within a quarter of ``WRITE_WAIT_TIMEOUT`` of the sweep start. The demotion of the NEAR page is neither aborted nor held while the beat is held back, and the late write then answers OKAY and reads back
   * - every frame in use, a write waiting for a frame, and a later write of the same ID to a NEAR page that has its near B while its host B waits behind the first, then ``RELEASE`` of that page
     - the released frame goes to the waiting write within 4,000 cycles, and both B responses come back in order with OKAY
   * - 16 frames all NEAR, no demotion, ``WRITE_WAIT_TIMEOUT`` 4,000, and a one-line write to a ZERO page answered with no free frame. Behind it a 64-line write and another one that wait for its line slot, or two writes to its own line, or 32 more one-line writes to ZERO pages, of which the last waits in the AW stage for a tracker. ``ENABLE`` is cleared 600 cycles after the first write
     - every write answers SLVERR within 4,500 cycles of its AW and of the cleared ``ENABLE``, plus one cycle for each W beat of the writes ahead of it, ``CAPACITY`` counts every write, ``JOBS_BUSY`` clears and the flushed table is unchanged
   * - the first of those cases on the bench at the reduced sizes, where the two writes behind the one-line write are 8 lines each, so that neither fits beside it in the 8 write slots
     - as for the full sizes
   * - random reads and writes of 1 to 8 lines on the bench at the reduced sizes, over NEAR, FAR and ZERO pages with 16 to 32 frames all in use, the sweep demoting and promoting, ``WRITE_WAIT_TIMEOUT`` 4,000 and ``JOB_TIMEOUT`` 2,000. ``ENABLE`` is cleared 20,000 to 60,000 cycles into the traffic, and ``FLUSH``, ``SAVE``, reset and ``RESTORE`` follow, four seeds
     - every request accepted before ``ENABLE`` was cleared answers, and ``JOBS_BUSY`` reads 0, within one ``WRITE_WAIT_TIMEOUT`` and one ``JOB_TIMEOUT``, plus a cycle for each W or R beat still to move and 1,000 cycles. Every response matches the model, where a request in flight may also answer SLVERR or poison and a later one must. The ``SAVE`` is accepted with no frame or slot lost, and every page reads back after the restore
   * - random writes of 1 to 64 lines and reads of 1 to 64 lines over NEAR, FAR and ZERO pages with a near tier of 24 to 47 frames, every frame in use and migration running, four seeds
     - every transaction answers OKAY within 20,000 cycles of its address handshake, ``CAPACITY`` stays 0, the log stays empty, and every page reads back

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Measured by
   * - uniformly random near-tier reads, 60-cycle memory model
     - at least 0.9 lines per cycle over 4,000 one-line reads of 4,096
       random NEAR pages of a 65,536-page table, each entry warmed by one
       read
     - ``make test`` (``top_perf_near_random``)
   * - added latency on a metadata hit
     - at most 6 cycles
     - ``make test`` (top)
   * - last line of an ``LZ4_compress_default`` far page, first beat after AR
     - within 420 cycles at 60 cycles of far latency, with a metadata hit and a miss
     - ``make test`` (``top_perf_far_latency``, ``top_perf_far_latency_dense``)
   * - any stream, however malformed
     - ends within 1,200 cycles
     - ``make test`` (decomp, top)
   * - compressed size over the corpus
     - at most 1.25 times ``LZ4_compress_default``, alone and back to back
     - ``make test`` (comp)
   * - compressor rate on every corpus page and every corner page
     - 8 input bytes a cycle, so at most 512 cycles plus the pipeline depth
       from first line to result alone, and from result to result back to back
       on the corpus. The corner pages include random bytes up to the end of
       a compressible page, so the literal deadline is checked on a stream
       that is written out.
     - ``make test`` (comp)
   * - fuzzed streams
     - 200,000 with no hang, no out-of-buffer write, no data after an error,
       at least 99.9% agreement with ``LZ4_decompress_safe``
     - ``make fuzz`` (all), ``make test`` (a fixed subset)

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in
``dv/formal/proofs.list``, two at a time. Each harness in ``dv/formal``
instantiates one unit or sub-module at a small size, assumes the contract of
its neighbours at the ports and checks its properties with immediate
assertions, because that is the form Yosys takes. The same properties are
written as concurrent assertions in the RTL module, so every simulation
checks them as well. Harnesses keep the state small by tracking one watched
item (a page, a lock entry, a frame or slot, an ID) instead of all of them.
A failed, undecided or timed-out proof fails the target, except one marked
``known`` in the list, which is reported and listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 14 40 20 13 13

   * - Proof
     - Property
     - Size
     - Engine
     - Depth
   * - ``near_arb``
     - the near-port arbiter holds every granted address and every offered W
       beat, routes every R and B beat to its own source, orders W beats by
       AW grant also when beats go before their AW, takes W only from the
       presented AW's source when no write is open, grants metadata in the
       cycle after it waits, issues a host read after an idle cycle at once
       and lets a lone source issue back to back
     - full size
     - abc pdr
     - unbounded
   * - ``fifo``
     - every entry of ``mtc_fifo`` leaves exactly once, in order, with its
       data, and the count and flags agree with the entries held
     - 2-bit entries, depth 3
     - abc pdr
     - unbounded
   * - ``migrate_free``
     - a frame or slot given to the delayed free path is handed to the
       allocator exactly as many times as it was given, never lost and never
       duplicated, across requeues
     - queue depth 4, reserve 1, four job ports
     - smtbmc yices, k-induction over 10 steps
     - unbounded
   * - ``meta_lock``
     - at most one lock per page, and a lock stays on its page from its take
       until its own release (or a clear), so it is released exactly once
     - four entries, four pages, 256-entry cache
     - abc pdr
     - unbounded
   * - ``meta_answers``
     - a host lookup is never answered Failed, and the migration engine is
       never told to retry on a lock
     - pipeline of a 64-entry cache with 4 MSHRs, every other input free
     - smtbmc yices, k-induction over 4 steps
     - unbounded
   * - ``migrate_job_bound``
     - every job ends within its bound: it stays fewer than 8 cycles in each
       state and every step goes to a state of a higher encoding or ends the
       job, so it ends within 144 cycles of its start
     - one job slot, watchdog of 3 cycles
     - abc pdr
     - unbounded
   * - ``migrate_job_owner``
     - every job sends exactly one unlock, frees only a frame or slot it
       owns, and owns no frame or far slot once it ends
     - one job slot, watchdog of 3 cycles, four-valued frames and sectors
     - abc pdr
     - unbounded
   * - ``host``
     - R beats of one burst are never split, the bursts of one ID start in AR
       order, B responses of one ID leave in AW order, a read of a line with
       an older write outstanding, staged or allocated, is not looked up
       until that write can no longer change memory, and a staged AR or AW
       waits for the other stage only when that one is older and shares a
       line, and never allocates ahead of such a one
     - 4 read and 4 write trackers with 4 line slots each, two IDs, two
       pages of two lines, bursts of one or two lines
     - abc bmc3
     - 13 cycles
   * - ``alloc``
     - a slot is handed out at most once until its holder frees it, whatever
       the ring entries, the restored pointers and the start contents of the
       bitmap
     - full size except a prefetch depth of 4, one watched slot, only its
       class given slots
     - smtbmc bitwuzla, k-induction over 1 step, with the helper invariants
       of the five ``alloc_*`` proofs below assumed, in four runs
     - unbounded

The last ``make formal`` run, on a machine shared with other builds:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Proof
     - Result
     - Wall time (s)
   * - ``near_arb``
     - pass
     - 298
   * - ``fifo``
     - pass
     - 2
   * - ``migrate_free``
     - pass
     - 79
   * - ``meta_lock``
     - pass
     - 4
   * - ``meta_answers``
     - pass (run alone)
     - 17
   * - ``migrate_job_bound``
     - pass
     - 19
   * - ``migrate_job_owner``
     - pass
     - 424
   * - ``host``
     - pass (full size, 8 cycles, since reduced, see below)
     - 253
   * - ``alloc_layout``
     - pass
     - 72
   * - ``alloc_divide``
     - pass
     - 124
   * - ``alloc_ops``
     - pass
     - 135
   * - ``alloc_prefetch``
     - pass
     - 107
   * - ``alloc_bit``
     - pass
     - 71
   * - ``alloc``
     - pass (run alone)
     - 810
   * - ``alloc_slot_prefetch``
     - pass (run alone)
     - 248
   * - ``alloc_slot_mixed``
     - pass (run alone), within the 1,800 s time-out
     - 1,294
   * - ``alloc_slot_bit``
     - pass (run alone)
     - 489

The four slot runs were timed one at a time with the commands of the proof
list, on the same loaded machine but not in a full ``make formal`` run.

The ``host`` proof was timed the same way, alone, with a load average of
about 30 on the 8-core machine. At full size it reached 12 cycles with
smtbmc bitwuzla in 2,972 s. At 4 read and 4 write trackers with 4 line slots
each it reached 13 cycles with abc bmc3 in 399 s. Each tracker count is a
parameter of the harness, and the unit keeps its full size in every
simulation test.

The ``near_arb`` row is from the ``.ci/run`` on a clean clone of the
current revision, three proofs at a time beside the test builds.

The concurrent assertions that carry the same properties in simulation:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Proof
     - Module
     - Assertions
   * - ``fifo``
     - ``mtc_fifo``
     - ``PopInOrder``, ``CountMatchesModel`` (against a reference queue)
   * - ``migrate_free``
     - ``mtc_migrate_free``
     - ``FreeNothingLost``, ``FreeLeavesOnce`` (one watched entry at a time,
       the next one taken once the last copy has left)
   * - ``meta_lock``
     - ``mtc_meta_lock``
     - ``PageLockedOnce``, ``LockKeptUntilRelease``, ``ReleaseHeldLock``,
       ``TakeUnlockedPage``
   * - ``meta_answers``
     - ``mtc_meta``
     - ``HostNeverFailed``, ``MigrationNeverLocked``
   * - ``migrate_job_bound``
     - ``mtc_migrate_job``
     - ``WatchdogFires``, ``ExpiredDrainEnds``
   * - ``migrate_job_owner``
     - ``mtc_migrate_job``
     - ``FreeOwned``, ``NothingHeldAtEnd``, ``UnlockOnce``
   * - ``host``
     - ``mtc_host``
     - ``BurstNotSplit``, ``ReadIdOrder``, ``WriteIdOrder`` (every
       transaction), ``ReadWaitsForOlderWrite`` and ``WriteWaitsForOlderRead``
       (one watched pair each), ``StageOrderKept``, ``StageTouchKept``,
       ``ReadHeldByOlderTouch``, ``WriteHeldByOlderTouch``,
       ``ReadNotAheadOfTouch``, ``WriteNotAheadOfTouch`` (every staged pair)
   * - ``alloc``
     - ``mtc_alloc``
     - ``NoSecondHandOut`` (the last slot handed out of each class, until its
       free passes the checks), ``NoSlotTwiceInPrefetch``

In simulation the job bound is checked only through its watchdog, because
the time a job waits for a shared unit depends on the traffic. The proof
gives the bound under the port contract below, and the top-level tests give
the end-to-end figure.

The assumptions, each a contract of a neighbouring unit:

* ``migrate_free``: a job or a release command holds its free until it is
  taken.
* ``meta_lock``: stage 1 of the metadata pipeline takes the free entry only
  for a page its lookup found unlocked, aborts only a locked page, and
  commits or unlocks only an entry it found held. The first of these rests on
  the pipeline rule that a locked page stays resident, which the
  ``LockedResident`` and ``FillNeverHits`` assertions check in simulation.
* ``meta_answers``: the host port sends only lookups, the migration engine
  only sweep peeks, sweep locks, set-referenced requests, commits and
  unlocks, and the control unit only its four commands. ``HostOps``,
  ``MigrationOps`` and ``CtrlOps`` check this in simulation. With either of
  the first two widened (a host sweep lock, or a migration release), a
  bounded run of the same harness fails 4 cycles after reset.
* ``migrate_job_bound`` and ``migrate_job_owner``: the metadata unit, the
  allocator and the drain query answer exactly two cycles after their grant,
  every grant comes within two cycles, and each datapath step and the frame
  writes finish within four cycles, as does a far burst that a demotion left
  behind when its watchdog fired. A job starts only in an idle slot and from the page state its lock
  was taken for. An unconditional commit succeeds, because the job holds the
  lock. A compressed page that is neither zero nor incompressible is 1 to
  3,584 bytes long.
* ``host``: the host master keeps AXI stability and sends W after AW, the
  metadata unit answers every lookup two cycles after its handshake (with
  any status but a job), and the near memory answers only trackers that wait
  for it. Demand jobs forward no lines.
* ``alloc``: the configuration is fixed and gives slots only to the watched
  class. Clients hold a request or a free until it is taken, free the
  watched slot only while they hold it, and send one save or restore at a
  time. The near memory takes AW and W together, answers only requests of
  its own tag, with any response code, and places the rings and the save
  area outside the bitmap. Read data is free except the watched bit, which
  every read of its line returns as the last bitmap write of its byte left
  it.

The allocator proof needs more than the property to be inductive, so its
harness also states where the watched slot can be. We count its holders:
the client, an entry of the prefetch, the answer registers, the divider and
the check stage while a free of it passes, and a bitmap operation that has
checked the bit and will put the slot back into the prefetch. There is at
most one holder, and while there is one the bit, as the memory will hold it
once the write in flight on its byte has landed, is set.

This holder invariant and the slot rule are proved in four runs, because in
one run the induction step had not finished after 10 minutes with either
bitwuzla or yices. ``alloc_slot_prefetch`` shows that no two prefetch
entries hold the slot, ``alloc_slot_mixed`` that no prefetch entry holds it
together with another holder, ``alloc`` that no two other holders do (the
slot rule among them) and ``alloc_slot_bit`` that the bit is set while there
is a holder. Each run assumes the other three parts as they held one cycle
earlier. That is all the induction step needs, and since every part then
rests only on earlier cycles, the runs do not prove each other in a circle.
The harness checks at elaboration that its holder vector is as wide as the
list of holders, because a short one drops the top prefetch entry (entry 31)
without a warning.

The rest are bookkeeping invariants that the design keeps anyway. They are
proved in five separate runs of the same harness, each by k-induction over 1
step with only the groups before it assumed, which keeps every solver query
small:

* ``alloc_layout``: the layout registers settle to their configured values,
  and nothing moves before the layout is ready.
* ``alloc_divide``: every divider stage holds the partial quotient and
  remainder of its offset.
* ``alloc_ops``: the bitmap operation buffer (order, answers, states and
  same-line order) and the near port registers agree with the operations
  and with the harness memory.
* ``alloc_prefetch``: the prefetch pointers, valid bits and stock flags
  agree, only the watched class holds entries, and the prefetch levels count
  every entry on its way in, so no prefetch overflows.
* ``alloc_bit``: a bitmap write still in flight on the watched byte carries
  the watched bit as the memory holds it, unless it is the write of the
  watched slot itself, which sets or clears the bit.

Each proof was seen to fail on a scratch copy of the RTL with a one-line
fault, never committed:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Faults that made it fail
   * - ``fifo``
     - a pointer that wraps at the power of two instead of at the depth, a
       read pointer that moves on a pop of an empty FIFO
   * - ``migrate_free``
     - a requeue that drops its entry, a free state that hands its entry on
       twice
   * - ``meta_lock``
     - a free entry picked without looking at its valid bit, a release that
       clears the entry being taken, a page compare on the wrong bit
   * - ``migrate_job_bound``
     - a drain wait that ignores the watchdog, an unlock that is sent again
       after its answer
   * - ``migrate_job_owner``
     - a promotion that never frees the page's old far slot, a promotion that
       frees the frame it has just committed to the page
   * - ``host``
     - a read eligible for R without waiting for the older read of its ID, a
       read allocated with no hazard dependencies, a B sent without waiting
       for the older write of its ID, a staged AR held behind any older
       staged AW, a staged AW never held behind a staged AR (each found
       within 7 cycles)
   * - ``alloc_prefetch``
     - a pop from entry 31 that leaves its valid bit set (27 s)
   * - ``alloc_slot_mixed``
     - a pop at entry 30 that returns the slot of entry 31 and leaves it
       there, found as a drained slot still held in entry 31 (39 s)

The other allocator proofs have not been run against a faulty copy of the
RTL.

Protocol models
---------------

``make model`` runs two Murphi models with rumur, compiled with ``-O2
-mcx16``. Each finishes in seconds.

The page-protocol model (``model/page_protocol.m``) has one page, one frame,
one far slot, two host requests to one line and one job slot, which another
page can occupy. Each rule is one atomic step of one unit: acceptance, hazard
wait, lookup, answer delivery, wake-ups, near accesses, job steps, commits,
unlocks and the delayed free path. The sweep locks a page only behind a
bandwidth reservation, and software may write the rate to zero and lower the
depth at any time, so a job that waited for the bucket after its lock would
show up as a deadlock. One far stream error, near write error or far write
error can be injected. It checks that every read returns the last
completed write or poison (poison only after an error), that a NEAR page owns
its frame and a FAR page its far slot, that no host access goes through a
stale translation, that commits and unlocks happen only under a lock, and
that the system never gets stuck short of completing every request. It leaves
out the cache (every lookup is one pipeline operation), narrow bursts,
several lines per page, W beats, watchdogs and allocator faults. A write
carries its data from acceptance and may look its page up at any point after
its hazard wait. A demotion waits for every open host write, not only for the
writes whose lookup has started.

The metadata-pipeline model (``model/meta_pipeline.m``) is cycle by cycle:
one set of one way, two pages, two MSHRs, a two-entry victim buffer, one lock
entry, two requesters and a pipeline whose answer is decided one cycle after
issue and delivered one cycle later. The near memory answers fills and
write-backs in any order and can fail one write-back. It checks that a
resident entry is always the newest copy, that a fill never installs a stale
entry, that the table never goes backwards, that at most one write-back per
entry is in flight, and that no requester is left waiting. It leaves out the
four-failure path of write-backs, SECDED errors and range checks, and more
than one set.

Each check was seen to fail on a copy of a model with the matching rule
broken (a ZERO commit that ignores the abort flag, a lookup taken before the
hazard wait, a fill that ignores the victim buffer, a newer write-back issued
beside an older one, and a waiter deaf while its answer is in the pipeline).

What had to be decided while writing them is now in the specification:

* A waiter counts a wake-up that passes while its retry answer is still in
  the pipeline. Without this the pipeline model deadlocks (a requester
  misses the only fill that would wake it).
* A newer victim of a page is held behind the older one's write-back, also
  across a failed write-back. Issuing the newer one after the older one
  failed lets the retried older data land last and the table go backwards.
* A transaction that waited for a hazard looks the page up only after the
  hazard clears. Looking up before the wait returns zeros for a read behind a
  write to a ZERO page.
* Every demotion outcome, ZERO included, is one commit conditional on the
  abort flag. A ZERO commit that ignores the flag loses a host write.

Each of these is a directed top-level or unit test, listed in the design
review table.
