Architecture
============

The block sits between a host AXI4 port and two memory tiers. Host requests
are translated page by page through a cache of metadata entries. A NEAR page
is served straight from its frame, at one line per cycle. A FAR page is
fetched, decoded and checked by a demand job. Background jobs compress cold
pages into the far tier and bring referenced far pages back. Everything read
back from the far tier or the metadata table is checked before it is trusted.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Host port and request tracker
     - ``mtc_host``
     - AXI4 slave, 64 read and 32 write trackers, line-slot data buffers,
       hazards, per-ID ordering, host traffic to the near port, poison
   * - Metadata unit
     - ``mtc_meta``
     - entry cache, SECDED, misses, victim buffer, lock table, table
       initialization and flush
   * - Decompressor
     - ``mtc_decomp``
     - two stream buffers with CRC-32, LZ4 parser and executor, page buffer,
       bounds checks, line output and host forwarding
   * - Compressor
     - ``mtc_comp``
     - page buffer, 16-bank hash table, match finder, LZ4 encoder with CRC-32
   * - Allocator
     - ``mtc_alloc``
     - near frames and far slots, free rings in the near tier, on-chip
       prefetch, allocation bitmap
   * - Migration engine
     - ``mtc_migrate``
     - job table, far port, demand and background jobs, delayed free path,
       CLOCK sweep, bandwidth cap
   * - Control and error unit
     - ``mtc_ctrl``
     - APB registers, error log, counters, interrupts, commands
   * - Near-port arbiter
     - ``mtc_near_arb``
     - one near AXI4 master shared by four sources

Shared pieces live in ``rtl/common``: FIFOs, RAM wrappers, the reset
synchronizer, the CRC-32 engine, the SECDED codec and the arbiter. Every type
that crosses a unit boundary is in ``mtc_pkg``.

Near port sharing
-----------------

Each source drives a ``near_req_t`` bundle into the arbiter and sees only its
own 6-bit tags. The arbiter puts the source number into ID bits 7:6 and routes
R and B back by them.

The grant of each address channel is a register. In every cycle the arbiter
picks the grant for the next cycle from the requests that will still be
waiting then, which are those valid now and not taken now. AXI valids are
sticky, so such a request is certain to be there. A source's request then
reaches the near port through a 4:1 payload mux with a registered select,
and its valid and ready pass through a gate or two. We moved the pick a
cycle ahead because the round robin used to sit between a source's valid and
``near_req_o``, a path from input to output that cannot fit in the 450 ps the
unit port budgets leave.

The next grant is chosen in this order:

1. the current grant, while its request is valid and the memory does not
   take it, so the address payload never changes under a valid
2. metadata, when it waits
3. the round robin of host, allocator and demand-job requests and of
   background requests that have aged
4. the round robin of background requests
5. with nothing waiting, the source whose request is taken now, or else the
   host

The last rule parks the grant. A source that issues alone keeps the channel
and sends back to back without a bubble, and a host read after an idle cycle
goes out in the cycle it is made, so a metadata hit adds no arbiter cycle.
Every other new request is seen by the pick first and leaves one cycle later.
For example, a metadata fill raised while the channel is parked on the host
is granted in the next cycle. When several sources compete, the one taken now
is left out of the pick, and the channel moves to the next waiting source
without a bubble.

Parking alone does not keep a host read from waiting. If an allocator refill
appears one cycle before a host read, the refill already holds the next grant
when the read arrives, and the read leaves a cycle late. On the AR channel we
therefore let a fresh host read cut in. When the host had no read waiting in
the previous cycle, its read takes the channel from the registered grant,
unless that grant is metadata (also when it parked on a metadata request
taken in the cycle before) or a held stalled grant. The source that was
passed over keeps waiting and is picked for the next cycle. The host's ARVALID
is then the one input that reaches the payload select, through a single gate.
AW has no cut-in, because its grant also selects the W data.

Background migration goes last, and a background request that has waited 32
cycles joins the round robin for one grant, so a saturating host stream can
slow demotion down but never stop it. Frame writes are the exception. The
decoder keeps its history until each decoded line has been sent, so a frame
write of a background promotion that waited 32 cycles per line would hold
the decoder for about 2,000 cycles. Every frame write therefore joins the
round robin at once, as demand traffic does, and its bytes still count
against the bandwidth cap by ID bit 2. W beats follow the order in which AWs
were granted. With no earlier write open, the W channel serves the AW the
arbiter presents, so its beats can go before, with or after it. A last beat
taken ahead of its AW is kept in a flag until the AW is taken, and such a
write is never queued. Every source keeps RREADY and BREADY high, because one
stalled source would stall every other, and the port's readys are the AND of
the sources' readys, so RID and BID select nothing on the way out.

Each source offers the W beats of an AW once it has loaded that AW into its
address register, without waiting for the AW to be taken, because a near
memory may wait for WVALID before it raises AWREADY.

Host port sizes
---------------

The tracker and line-slot counts of the host port are parameters of
``mtc_host`` and of ``mtc_top``. The defaults come from ``mtc_pkg`` and are
what ships. Smaller values are used only for layout trials, the ``host``
proof and one top-level test.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
     - Reduced configuration
   * - ``ReadTrackers``
     - 64
     - power of two, 2 to 64
     - 8
   * - ``WriteTrackers``
     - 32
     - power of two, 2 to 64
     - 4
   * - ``ReadSlots``
     - 64
     - power of two, 2 to 64
     - 16
   * - ``WriteSlots``
     - 64
     - power of two, 2 to 64
     - 8

A tracker's tag travels in the 6-bit tag field of a near ID and in the
forward tag of a demand job, so we cannot address more than 64 trackers of
a kind. The slot rings wrap by dropping the carry, which is why every count
is a power of two. An illegal value stops elaboration with an ``$error``.

A transaction takes one slot for every line it touches, and it waits until
that many slots are free in a row. With fewer slots than a page has lines, a
burst that touches more lines than there are slots is never allocated, and
its channel stops. For example, at ``ReadSlots`` = 8 a 16-beat full-line
WRAP read hangs the read channel. A reduced configuration must therefore
only see bursts within its slot counts, and the assertion ``BurstFitsSlots``
fires on a staged burst that breaks this rule.

The reduced configuration of the whole block is kept as ``Name=value``
words in the make variable ``MTC_REDUCED_PARAMS``, in a plain make file that
the Makefile includes and the layout configuration can include as well. The
``top_small`` bench is built with it and runs ``tier_round_trip`` with
bursts of at most 8 lines. The reduced configuration keeps 16 read slots, so
that each of the two read data banks holds more than 4,096 bits and is built
from register-file macros as at full size, where 8 slots would make each
bank about 21,500 cells of flops in the layout.

Metadata requests
-----------------

The metadata unit takes one request a cycle from three ports (tracker,
migration engine, control unit) and answers each exactly once on the
requester's own response channel. A hit answers two cycles after the request
handshake. The pipeline never stalls. When it cannot finish a request it
answers retry with a reason, and the requester waits for the matching
wake-up.

.. list-table:: Retry reasons and their wake-ups
   :header-rows: 1

   * - Reason
     - Wake-up
   * - miss (a fill is on its way)
     - fill of the page, which may also carry the demand job started for this requester
   * - MSHR file full
     - any MSHR release
   * - set busy (victim buffer full)
     - a fill or finished write-back in the set
   * - set pinned, no free lock entry
     - any unlock
   * - page locked by a job
     - unlock of the page
   * - no free frame (a write to a ZERO or FAR page)
     - a frame returned to the allocator

A requester listens from the cycle it issues. A wake-up that passes while the
retry answer is still in the pipeline makes it re-issue as soon as the answer
arrives. Every waiter also re-issues after ``RETRY_BACKSTOP`` cycles. The
unlock of a failed write promotion, or of a zero fill that timed out, carries
a flag, and a host write waiting for that page (or hearing that wake-up while
its retry answer is on its way) answers SLVERR instead of re-issuing.

Most wake-ups only tell a waiter that its retry may now succeed, and the
re-issued lookup finds the cause in the table. Two are different, because
the table no longer shows them: the demand job that a fill started for a
read, and the failed promotion of a write. A lookup keeps either one until
its next answer, even when it was heard while a replay waited for its turn.
A read that has heard of its job takes the job at that answer whatever it
says, and it accepts the job's forwarded lines from the cycle after the
wake-up. For example, a read re-issued on the backstop while its fill is on
the way usually gets a locked answer, because its own job holds the page.

Stage 0 picks a port round robin. The grant that selects the request payload
carries a large load, so the port readys come from a second copy of the
grant with its own one-hot pointer, and assertions keep the two equal.

A read sends its fresh lookup in the cycle its tracker is allocated, so a
hit reaches near AR four cycles after the AR handshake. A write looks its
page up only once all its W beats are merged into its line slots. With no
older access to wait for, it sends its lookup in the cycle after its last
beat, from registers, so W never reaches the lookup request. The later start
keeps writes from waiting on each other, or on the host's W beats, through
the metadata unit. A write whose beats are still to come, or wait behind a
longer write for slots, holds no frame and no translation, so it neither
keeps a demotion waiting nor takes a freed frame, and every write that waits
for a frame has its data. A lookup that was
answered retry, or that waited for an older transaction to a common line, is
replayed. The read and write trackers each offer one pending lookup, and the
host port takes one of the two into a register and sends it from there in
the next cycle. A replay thus costs one cycle more than a fresh lookup, and
it goes ahead of any fresh lookup in the cycle it is shown. A fresh lookup
that loses to a replay goes pending and is replayed in turn.

We count the frame wait of a write in the host port and not in its lookup,
because the time a write spends queued behind a waiting one counts too
(Interface specification, Jobs and locks). The AW stage and every write
tracker keep a saturating 32-bit count, which steps in every cycle in which
some write waits for a frame (the ``frame_wait`` flag). The stage clears
its count when it takes an AW and hands it on to the tracker that the write
allocates. The compare with ``WRITE_WAIT_TIMEOUT`` is registered. Only the
lowest-numbered tracker that is past the limit and waits after an answer of
no free frame gives up in a cycle, because the host port can send only one
``ErrCapacity`` report a cycle into its queue.

A new AR or AW is compared with the other trackers in two steps. The
handshake cycle compares pages only, because the line range depends on the
burst size, which arrives late on the port. The staged request then compares
its registered line range in its allocation cycle. For example, a 4-byte read
at offset 0x7c of a page waits for an older write to line 1 of the same page,
and not for one to line 2.

The AR and AW stages are compared with each other too. When a request loads
into its stage, we compare its page and lines with the request in the other
stage (or with the one taken in the same cycle) and keep the result in a
flop, next to the flag that says which of the two came first. A staged
request waits for the other stage only when that one is older and they share
a line. Otherwise either one may allocate first, so a write that waits for a
free tracker while the host holds BREADY low does not stop a read of another
line, and a read that waits for slots while RREADY is low does not stop a
write. A tracker that allocated ahead of an older staged request shares no
line with it, so that request never takes it as a dependency, whatever age it
assumes for it.

Stage 0 reads the set from the four way RAMs (tag and entry) and from a
masked 1R1W register file that holds every flag of the set: valid, dirty,
referenced and incompressible for each way, and the three PLRU bits. A word
of the register file holds eight sets (152 bits on three
``fakeregfile_128x64`` macros). Both reads arrive together in stage 1. Stage
1 writes the flags back in the cycle in which stage 0 may read the same set,
and the register file returns the old word in that case. The store therefore
keeps the written flags and hands them to the next operation instead.

We clear the flags without touching the register file. One flop per word
records whether the word has been written since the last clear, and a word
whose flop is clear reads as eight empty sets. The first write of such a
word writes all of it, with zeros for the other seven sets. A reset or a
table init therefore still empties the cache in one cycle, and no flag that
stage 1 uses comes from a row that was never written.

The flush scan reads a copy of the valid and dirty bits in a second masked
register file (one ``fakeregfile_128x64``), which is written together with
the first, so the scan never takes a read from stage 0. The scan reads a
word and then steps through its eight sets, one a cycle, handing every
dirty way to the pipeline as a walk operation. After a walk operation has
passed stage 1 the word is read again. Stage 1 checks the way again before
it pushes a write-back, so a scan word that is a few cycles old can at most
cost a walk operation that does nothing. A flush with nothing dirty scans
the 1,024 sets in 1,152 cycles, and every way it hands over adds four.

A flush only covers the entries that were dirty when it started, so the
walker also keeps one bit that says an entry may have been dirtied since. The
store reports every stage 1 write that makes a clean way dirty or puts a new
row into a dirty way (a fill that replaces a dirty victim), and the walker
sets the bit on it. The store compares the flags a cycle after stage 1 to
stay off the stage 1 path. A flush start or an init clears the bit. The unit reports itself clean to the
control unit when the bit is clear and no fill, write-back or release free
is pending. The control unit refuses ``SAVE`` unless the unit is clean and
the migration engine reports no job slot held and an empty delayed free
path. Otherwise a planned reset would drop a dirty entry or a frame or slot
that is between owners.

The lock table has one entry per job slot. The lookup that finds a page FAR
(read or write) or ZERO (write) takes a free entry in the same pipeline
operation and sends a ``job_start_t`` to the migration engine. On a miss the
fill does this, so a cold far read does not pay for a second lookup. A lock
entry is free only when the migration engine reports the matching job slot
idle, which includes having no memory response still owed to it. The host
port's ``frame_wait`` flag also reaches stage 1, and while it is set a read
(from its lookup or its fill) needs a second free entry. Without this, serve
jobs under a steady stream of FAR reads can hold all four entries, the sweep
never locks a page to demote and the waiting write times out.

The pipeline is split over four modules. ``mtc_meta_arbiter`` is stage 0
and holds the stage 1 register, ``mtc_meta_match`` compares the tags and
picks the replacement way, ``mtc_meta_pipe`` decides stage 1 and registers
the answers, and ``mtc_meta_release`` queues the frees of release commands. The store, the lock table, the MSHRs and the victim buffer have
their own modules as before.

Metadata unit sizes
~~~~~~~~~~~~~~~~~~~

The counts of the metadata unit are parameters of ``mtc_meta`` and of
``mtc_top``, with the defaults below. The defaults are what ships and what
every test runs. Other values are meant for the layout configuration, the
formal harnesses and the reduced top-level test, and an illegal value stops
elaboration with ``$error``.

.. list-table:: Size parameters of the metadata unit
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
   * - ``CacheEntries``
     - 4,096
     - a power of two from 64 to 4,096 (16 to 1,024 sets)
   * - ``CacheWays``
     - 4
     - 4 only, because the pseudo-LRU tree is written for four ways
   * - ``Mshrs``
     - 16
     - 2 to 16, because a near ID holds four bits of MSHR number
   * - ``VictimSlots``
     - 8
     - 2 to 16, for the same reason
   * - ``LockEntries``
     - 4 (one per job slot)
     - 2 to 4

The set of a page is its low ``log2(CacheEntries / 4)`` bits, and the way
RAMs keep only the tag bits above them. With 256 entries, for example, the
set is page bits 5:0, the tag is 21 bits wide, and each way RAM holds 64 rows
of 141 bits. The RAM wrappers keep arrays of up to 4,096 bits as flops, so
the flag register files of a reduced cache become flops while its way RAMs
still map to macros. The fields of the package structs keep their full-size
widths (a wake-up's ``set`` is the set number zero-extended to 10 bits), and
every array, pointer and assertion inside the unit follows the parameters.

The reduced sizes are not in the test list. We ran the unit bench by hand
with 256 entries, 4 MSHRs, 2 victim slots and 4 lock entries, and again with
16 MSHRs. Every directed test passes. The random test passes every check
except its progress check, which wants at least half of the host answers to
be other than Retry and read 47% in both runs (seeds 11 to 13). Half of its
lookups go to a fixed set of 512 pages, twice the size of the reduced cache,
so most of them miss.

Lock entry ``i`` belongs to job slot ``i``, so a lock table smaller than the
number of job slots leaves the higher slots unused, and the limit of three
background jobs drops to ``LockEntries - 1`` to keep one entry for demand
work.

Note that the host port matches a set busy wake-up against page bits 9:0.
With fewer than 1,024 sets the wake-up carries the set number with zeros
above it, so a waiter whose page has a one between bit 9 and the top set bit
hears nothing and re-issues after ``RETRY_BACKSTOP``. This costs time but
loses nothing.

Jobs
----

A demand read asks for a frame and a stream buffer in the same cycle. The
frame pop always answers at once (with a slot or with none), so a job never
holds a stream buffer while it waits for a frame to be freed. As soon as the
buffer is held the job reads ``ceil(length/32)`` far beats into it and starts
the decoder, and the decoded lines wait for the pop's answer, which decides
between a promotion and a serve. Write promotions, zero fills and background
jobs take their frame first. The decoder
writes every line to the new frame through the engine and forwards the lines
a waiting read needs straight into the tracker's reserved slots, once the
stream's CRC has checked. The host port registers each forwarded line before
it counts it and writes its slot, which adds a cycle to a far read. After
every frame write has its B the engine commits the page NEAR, queues the
far slot for freeing and unlocks. With no free frame, or while a host write
waits for one, a read runs as a serve job and the page stays FAR.

A demand job that finds both stream buffers taken, or that holds one behind
another decode, takes a buffer from a background promotion. When the decoder
has not yet accepted the promotion's start, the engine withdraws it. It
drops the start's valid and asserts the decoder's withdraw input for that one
cycle, since a start on offer must otherwise stay until it is accepted. A
promotion that is already decoding is aborted when it reaches the front of
the decode order instead. In both cases the page stays FAR and ``PREEMPT``
counts the promotion. A job whose watchdog fires before its decode starts is
withdrawn the same way. The decoder never sees a withdrawn demand read, so the
engine sends the read's forward lines to the tracker poisoned itself.

A demotion locks a NEAR page for the sweep, waits until no write that has
looked the page up is outstanding, streams the frame into the
compressor and then makes one conditional commit. A write that looks the
page up after the lock and before the commit sets the lock's abort flag, and
then nothing is committed. Otherwise the page becomes ZERO, stays
NEAR as incompressible, or is written to a freshly allocated far slot and
becomes FAR once every far write has its B.

The CLOCK sweep does not wait for a missed entry. The peek starts the fill,
the hand moves on, and up to four missed pages are peeked again once their
fills arrive. The hand stops while four such pages wait, and it stays on a
candidate while all three background jobs are busy, but missed pages are
still peeked again in that time.

Freed frames and slots go through one delayed path in the migration engine.
A frame returns to the allocator only after every write to it has its B and
the tracker reports no transaction holding a translation to it.

Compressor
----------

A page enters the compressor as 64 lines, one a cycle, into one half of a
double page buffer while the previous page is compressed from the other half.
The scan starts with the first line and follows the load. We keep every later
stage at least as fast as the scan, so a page takes 512 scan cycles plus a
fixed pipeline depth, alone or back to back, with one exception described
under the cycle bound.

.. list-table:: Compressor stages
   :header-rows: 1

   * - Stage
     - Module
     - Work per cycle
   * - Scan
     - ``mtc_comp_scan``
     - one 8-byte word. The 4 key bytes at each of its 8 positions are hashed
       and looked up in 16 banks of 256 entries (at the default table size),
       and the same positions are inserted. A bank wanted by two positions serves the earliest lookup and
       the latest insert, and the other candidates are dropped.
   * - Match finder
     - ``mtc_comp_match``
     - up to 16 positions of seek or 16 bytes of match extension, from a
       window of the last 32 scanned words
   * - Encoder
     - ``mtc_comp_encode``
     - 16 bytes of LZ4 stream from one sequence record
   * - Output buffer
     - ``mtc_comp_outbuf``
     - 16 stream bytes packed into 32-byte words with their CRC-32

Each hash entry holds its key bytes and the 8-bit epoch of its page, so a hit
is verified at lookup and the table needs no clearing between pages. It is
cleared once after reset, which takes one cycle per bank entry (256 at the
default size), and the first page waits for that. After that, the scan writes an invalid epoch to one index of every
bank in each cycle that it is idle between pages. An epoch comes round again
after 255 pages, so a page only starts if the last complete scrub pass began
within the last 253 page starts. A page that runs to its end leaves the scan
idle for the tail of the match finder and the encoder, about a dozen cycles,
so only a long run of pages that end early (zero or incompressible pages) can
reach that limit, and the next page then waits at most one scrub pass.

The table size is the ``HashEntries`` parameter of ``mtc_comp`` and
``mtc_top``, 4,096 entries by default. A smaller table keeps the 16 banks
with fewer entries in each, and the bank index then takes fewer bits of the
same 12-bit hash. Legal sizes are the powers of two from 32 to 4,096 (2 to
256 entries per bank), and any other value stops elaboration. A smaller table
finds fewer matches, so the compression ratio drops, while the rate and the
stream format stay the same. Every test and every figure in this document
uses the default.

The match finder takes the earliest verified hit of the word at its position
and extends it 16 bytes a cycle, comparing the source read from the page
buffer with the window. A seek that finds no hit skips the next word as well
when that word has none either, so the seek covers up to 16 positions a
cycle while its priority pick, which feeds the page buffer address, spans
one word. The seek from every possible match end is prepared beside
the compare, so the next match can start in the cycle the current one stops.

Rate limit
~~~~~~~~~~

A match costs the finder at least one cycle, so a run of short matches covers
fewer than 8 bytes a cycle and would fall behind the scan. The finder
therefore counts its lag, the number of words it trails the scan, with a
schedule that keeps counting one word a cycle after the last word is scanned.
While the lag is 26 words or more, or the encoder queue holds 8 records or
more, it starts no match. Hits are dropped, the seek moves 16 positions a
cycle, and the finder gains one word a cycle on the scan. A match under way
extends at 16 bytes a cycle, which also gains on the scan. The limits are
registered, so the lag can pass 26 by at most 2 words. With 3 words between
issue and slot write, at most 31 of the 32 window slots are ever live, so the
window never holds the scan. Dropping hits costs compression on dense pages
only.

A match that is still running after its first compare is at least 20 bytes
long, so its token is known at that point. The finder sends a head record
(token, literals and offset) at once and a tail record with the length bytes
when the match stops. The literals in front of a long match, such as a table
followed by zero padding, are then packed while the match is being extended.

The output buffer has two halves of 3,584 bytes. A finished stream waits in
its half until release and is read out as far beats while the next page packs
into the other half, so a slow far port never holds the encoder.

Cycle bound
~~~~~~~~~~~

The cycle bound of a page is 568 cycles from its first line to its result,
and back to back 568 cycles from one result to the next. It is 512 scan
cycles plus the depth below, and ``comp_ratio`` checks it on every page of
the corpus.

.. list-table:: Pipeline depth of the cycle bound
   :header-rows: 1

   * - Part
     - Cycles
   * - line write and page start
     - 2
   * - scan issue to slot count
     - 4
   * - finder lag limit and overshoot
     - 28
   * - seek past the last match start and last record
     - 2
   * - encoder records ahead of the last one, one cycle each
     - 10
   * - encoder queue, length, extension, emit and lane stages
     - 5
   * - packing, last word, end and done
     - 4
   * - result register
     - 1

The bound assumes that a record takes one encoder cycle. Literals are packed
only when the match that ends their run has been found, at 16 bytes a cycle,
so a long literal run that ends late in the page would still be packed after
the scan. The finder therefore checks in the seek whether packing the rest of
the page as literals, from the run's anchor at 16 bytes a cycle, would end at
a schedule count of 536 or later. The schedule is the count that also bounds
the finder's lag. It follows the scanner's slot writes, so a page whose lines
arrive slowly gets a later deadline. Once the check is true and the page is
fully loaded, the finder sends the last record at once, takes no more matches
and stops the scan, and the encoder packs the run. Take a page of 3,500
random bytes followed by a repeating tail. Its run starts at byte 0, so it is
closed at a schedule count of 280, and the page comes out as 4,096 literals,
which is incompressible, although ``LZ4_compress_default`` fits it in 3,547
bytes. Only pages with a long incompressible stretch late in the page lose
compression this way, and no corpus page does.

Timing
~~~~~~

The page buffer drives the macro address pins from its own copies of the
half flops, one per read port and one for the writes, and registers its full,
zero and line-count outputs from the next state. The abort of a page (zero
page, stream too long) reaches the scan, the finder and the encoder a cycle
late, because it fans out to most of their flops. A flush stops the scan and
the encoder at once and the finder a cycle later, which keeps the flush port
off the finder's read address. The finder may even start a page in the flush
cycle. It reads the flushed half once more, and a sequence it sends in that
time is cleared from the encoder queue. No page starts in the cycle of a late
abort. A chunk that the encoder still sends in it lands in the half being
written, which holds no result, and the output buffer starts that half again
with the next page. For the same reason the window slots of the finder are
written without the abort in their enable, and the finder ignores a slot
written in an abort cycle.

The loop from the page buffer read data through the compare and the chain
pick to the next read address is what sets the finder's rate, so it stays in
one cycle. We keep it short instead. The match end is a one-hot lane from
balanced reductions, it selects the chain candidate with an AND-OR, and the
page buffer chooses each bank's line between the first line and the next
instead of adding per bank.

Decoder pipeline
----------------

The parser reads tokens from a 128-byte window of the stream and pushes up
to three sequences a cycle into a 16-entry queue. A sequence whose literal
or match length has a single extension byte costs no extra cycle, because
the byte sits in the window next to its token or offset. Longer extension
runs are summed eight bytes a cycle in their own states.

The token path has to finish in one cycle, because the three tokens of a
cycle are found one behind the other, so we keep wide adders off it. The
window is rotated by the read position rather than indexed once per byte.
Every stream bound is compared with one of two distances taken once a
cycle, from the read position to the stored length and to the end of the
arrived words. The stored length is registered for the same reason. The second and third sequences sum small output and stream
steps first and then make a single wide add to ``op_q`` and ``ip_q``. When a
literal extension ends, every 255 byte moves the next token 256 bytes on,
so the new read position is one add of the extension count and last byte
to ``ip_q + lit_q + 1``.

A long literal run can end far beyond the window, so its offset is read only
once the stream has arrived that far. While the parser waits for it, the
literals go into the queue as a sequence of their own (no match), and the
match follows later as a sequence with no literals. The executor therefore
plans a beat only when both 32-byte words of its literal window have arrived,
or the whole stream has. Every check of the literal run (page end, stored
length and end rules) is made before the literals are sent.

The first four queue entries are also held in a head window of flops,
which the executor plans from. The window is rebuilt every cycle from the
entries behind the ones popped, taken from the queue storage or straight
from the sequences being pushed, so a sequence reaches the executor in the
cycle after its push, as it would without the window. Only the pop count
arrives late, and it drives a five-way select in front of the window flops.

The executor turns sequences into 16-byte output beats in three stages:

1. Plan. The current sequence fills the beat, and while each one ends inside
   the beat, up to three more from the queue head take the rest. Each
   sequence's share is registered as a span (literal range, match range and
   offset capped at 16) with the page position its match reads from.
2. Select. The literal window and one page-buffer read per sequence are
   issued, and each byte is named as a literal, a byte of its sequence's
   read port or an earlier byte of the same beat. Four rounds of pointer
   jumping replace every in-beat source by the select of the byte it points
   to, which resolves the 15-hop chain of an offset-1 match.
3. Assemble. The bytes are gathered from the literal data and the ports into
   the 128-byte history, and whole words go on into the page buffer.

Planner
~~~~~~~

The plan stage is the one loop of the executor, because each beat starts
where the last one stopped, so it has to close in one cycle. The current
sequence sits in registers (literal pointer, literals left, offset, match
bytes left and ``op_q``). It takes up to 16 of its literals and then as many
match bytes as still fit. If it finishes inside the beat, the first queued
sequence starts at the next byte, and so on for up to three queued
sequences, so a beat carries parts of at most four sequences. A merged
sequence takes its literals only from the 64-byte literal window of the
beat (the two stream words from the current literal pointer on), and its
match only once all its literals are in.

A merged sequence can start at any of the 17 positions from 0 to 16. We
work out its share for every start position in parallel, straight from the
head window flops: literal and match counts, stop position, finish flag,
the page position its match reads from and what is left of it if it does
not finish. The stop position of one sequence then picks the option of the
next. A beat is therefore three 17-way selects deep, with no adder behind
the first one. The first merged sequence that does not finish becomes the
current sequence with its remainder, and the ones before it are popped.
When all three finish, the fourth queue entry becomes current, so the queue
pops up to four entries a cycle.

Each of the four sequences has its own read port into the page buffer, so
the buffer is kept in four copies of even and odd banks (16 macros), and
every word is written to all of them. A match whose source lies in the beat
itself needs no port, as the select stage resolves it.

For example, a beat may start with three match bytes left of the current
sequence, at offset 700. The queue head then holds one literal and a
four-byte match at offset 12, a four-byte match at offset 1, and two
literals and a six-byte match at offset 300. The beat takes bytes 0 to 2
from port A, the literal at byte 3, bytes 4 to 7 from port B, bytes 8 to 11
as copies of bytes 7 to 10, literals at bytes 12 and 13 and two match bytes
from port D. The last sequence stays current with four match bytes left,
and three entries are popped.

The fourth sequence pays on dense code pages, where most sequences carry a
few literals and a short match. On the 16 densest ELF pages the last line
comes at most 270 cycles after the first stream beat (``make test``,
``decomp_latency_dense``). The same run on the decoder with three sequences
a beat measured 290.
The parser still pushes at most three sequences a cycle, which bounds the
streams of four-byte matches only (see the decoder worst case in the known
issues).

Merged matches often copy from the beat itself. Take a beat whose current
sequence has two literals and a four-byte match at offset 1, followed by two
zero-literal four-byte matches at offset 1. The select stage first names
bytes 2 to 13 as copies of the byte before them, and after pointer jumping
all of them select literal byte 1. Without the select stage a merged match
could only copy bytes from before the beat, so such streams ran at one
sequence a cycle.

A beat never starts more than 112 bytes past the oldest line not yet sent,
so the history always holds every byte a later beat reads from the flops.

Protocol models
---------------

Two Murphi models (``make model``) check the page protocol and the metadata
pipeline before and alongside the RTL. Their scope and findings are in the
verification plan.
