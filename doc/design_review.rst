Design review
=============

The plan was reviewed against the requirements before design work started,
by reviewers who had no part in it, and a second time later. Each finding
below has its failing case, its severity, the fix now in the design or the
reason for none, and the test or run that covers it. A test named here is a
line of ``dv/tests.list``, a model is run by ``make model``, and a proof by
``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two writes to a ZERO page one cycle apart both see ZERO unlocked and
       start two zero-fill jobs, losing the first write and leaking a frame.
       Likewise two reads of a FAR page, or a sweep promotion racing a
       demand promotion.
     - serious
     - The lookup that finds FAR or ZERO takes the lock in the same pipeline
       operation. A sweep lock succeeds only if the state is still what the
       sweep saw.
     - ``top_zero_back_to_back``, ``top_far_two_reads``, page-protocol model
   * - DR-2
     - A host write lands on an all-zero page after its demotion read the
       frame, and the ZERO commit ignores the abort flag, so the write is
       lost. An incompressible commit likewise sets the flag after the write
       cleared it.
     - serious
     - Every demotion outcome is one commit conditional on the abort flag.
     - ``top_demote_race_compressible``, ``top_demote_race_zero``,
       ``top_demote_race_incompressible``, page-protocol model (and its
       broken copy)
   * - DR-3
     - A promotion fails on a far SLVERR on the last beat while its frame
       writes are in flight. The frame is freed at once, reused, and a late
       write lands on the next owner.
     - serious
     - One delayed free path: a frame or slot returns only when its writes
       have their B and no tracker entry holds a translation to it. A frame
       whose write failed is retired.
     - ``top_far_slverr_last``, ``top_watchdog_frame_write``,
       ``top_release_held_write``, page-protocol model
   * - DR-4
     - With cold metadata, 16 misses fill the MSHRs and a 17th is told to
       retry, but fills only wake their own pages, so it hangs. A wake-up
       passing while a retry answer is in the pipeline is lost too.
     - serious
     - Waiters are woken by the event matching their retry reason, listen
       from the cycle they issue, and re-issue on a backstop timer.
     - ``top_meta_evict``, ``top_set_four_locked``, ``top_random_mix_s1``,
       metadata-pipeline model (and its broken copy)
   * - DR-5
     - Four jobs issue far reads with only two stream buffers, so a beat for
       a job without a buffer blocks far R.
     - serious
     - A job issues far reads only once it holds a stream buffer, so far
       RREADY stays high. The watchdog counts from that grant.
     - ``top_far_four_jobs`` (far RREADY is checked in every test)
   * - DR-6
     - An 8-byte INCR read with ARLEN 255 needs 256 beats of a 64-slot
       buffer, so ARREADY stays low forever.
     - serious
     - Buffers hold 64 line slots, a transaction reserves the lines it
       touches, near bursts are full lines and narrow beats use line slots.
     - ``top_near_bursts_s1``, ``top_near_bursts_s2``
   * - DR-7
     - A promotion's frame write answers SLVERR, yet the job commits NEAR and
       frees the far copy, so the line reads back stale data.
     - serious
     - Any error on a job's own near traffic fails the job before it commits.
     - ``top_near_job_slverr``, ``top_demote_read_slverr``, page-protocol
       model
   * - DR-8
     - A FAR entry with valid check bits, class 7 and length 4,000 makes the
       job read 125 beats into a 3,584-byte buffer.
     - serious
     - The fill treats class 0, length 0 or length above 512 times the class
       as uncorrectable. Stream buffers drop beats past their end.
     - ``top_meta_range``, ``decomp_directed``
   * - DR-9
     - Verifying one candidate per cycle found matches late and grew code
       pages past 7 sectors.
     - serious
     - Hash entries hold the 4 key bytes, so all 8 candidates of a cycle are
       verified at lookup.
     - ``comp_ratio``
   * - DR-10
     - Single-port macros cannot give the decoder its reads and writes per
       cycle.
     - serious
     - The page buffer and the host data buffers are 1R1W storage, tiled from
       the register-file macros in synthesis.
     - ``make synth``, ``top_perf_far_latency``
   * - DR-11
     - The 420-cycle budget assumed a metadata hit and long sequences.
     - serious
     - The fill of a miss starts the demand job, and the decoder retires up
       to three sequences a cycle.
     - ``top_perf_far_latency``, ``decomp_latency``
   * - DR-12
     - With strict priority a stream of host writes starves a promotion's
       frame writes until the watchdog fires.
     - serious
     - Host, allocator and demand-job traffic share each near channel round
       robin, and background traffic is aged into the round robin.
     - ``top_promote_under_writes``, ``infra`` (arbiter bench), ``make
       formal`` (arbiter proof)
   * - DR-13
     - A host read of a far page waits behind background decodes for 620 to
       920 cycles.
     - serious
     - Demand jobs take the next stream buffer first and may preempt a
       background promotion.
     - ``top_far_read_background``
   * - DR-14
     - A random set of 4,096 resident pages overfills some sets, so about
       20% of reads miss.
     - minor
     - The throughput test warms 4,096 consecutive pages and prints a
       random-set and a cold figure beside it.
     - ``top_perf_near_throughput``
   * - R2-1
     - A read waiting behind a write to a ZERO page whose lookup is held
       (all lock entries in use) keeps the ZERO answer it got early and
       returns zeros.
     - serious
     - A transaction that waited for a hazard looks the page up only after
       the hazard clears.
     - ``top_zero_lock_full``, page-protocol model (and its broken copy)
   * - R2-2
     - Entries pinned after failed write-backs fill every way of a set, and
       healthy pages of the set hang.
     - serious
     - Nothing is pinned for a failed write-back. The failed table block is
       remembered, its entries read QUARANTINED and are dropped on eviction.
     - ``top_meta_wb_slverr``
   * - R2-3
     - An old write-back of an entry lands after a newer one, and the table
       goes back to a stale ZERO entry.
     - serious
     - One outstanding write-back per entry, the newer victim held behind
       the older one also across a failed write-back.
     - metadata-pipeline model (its first counterexample, and a broken copy)
   * - R2-4
     - After a flush and a planned reset the allocator's pointers are lost,
       so the bump pointer hands out live frames.
     - serious
     - An allocator save writes prefetched slots back and saves every
       pointer in the near tier, and a restore reads them back.
     - ``top_save_restore_live`` (every page reads back, and an audit after
       a second save finds the bitmap, the rings and ``FREE_FRAMES`` in
       agreement with the table), ``alloc_seed1``
   * - R2-5
     - With a full near tier, writes to FAR pages lose every freed frame to
       read promotions and time out.
     - serious
     - A demand read that finds no frame runs as a serve job, and background
       traffic is aged into the near-port round robin so demotion keeps
       freeing frames. While a write waits for a frame, reads are served
       rather than promoted, background promotions take no frame, and a read
       does not take the last free lock entry, so the sweep can start a
       demotion. A write looks its page up only once all its W beats are in,
       and a demotion waits only for writes that have looked its page up, so a
       write whose beats wait behind a longer write neither holds back a
       demotion nor takes a freed frame.
     - ``top_full_near_far_reads``, ``top_far_serve``,
       ``top_full_near_write_far_s1`` to ``_s4``,
       ``top_write_slots_behind_frame_wait``,
       ``top_write_slots_far_later_writes``, ``top_held_release_translation``,
       ``top_read_slots_behind_locked_page``,
       ``top_read_slots_full_near_write_mix_s1`` and ``_s2``,
       ``top_migration_write_traffic_s1`` to ``_s4``

Changed decoder, compressor and bandwidth cap
---------------------------------------------

The in-beat forwarding of the decoder, the compressor's match finder and
output buffer, and the admission rules of the bandwidth cap were reviewed
again in the same way after they changed. The offset-1 chain through pointer
jumping, the checks on a literal run sent ahead of its offset, the finder's
lag and window counts, the epoch scrub limit, the head and tail records and
the reservation arithmetic of the cap were worked through and hold. The
decoder budget was recomputed with a beat-count model of the planner over
80,661 pages cut from the ELF files on the machine and compressed by
``LZ4_compress_default``. The model ignores the literal window and queue
stalls, so its beat counts are lower bounds.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A read of the last line of a dense x86 code page (about 800
       sequences) after a metadata miss. With three sequences a beat the
       page needs 298 beats, so the two 60-cycle latencies and the beats
       alone take 418 of the 420 cycles, before any pipeline stage. In the
       model 232 pages need more than 280 beats.
     - serious
     - Plan up to four sequences a beat, with a fourth page-buffer read.
       The same pages then need at most 261 beats, and at most 277 cycles
       once the parser's three sequences a cycle are counted.
     - ``top_perf_far_latency`` on the corpus pages with the most
       sequences, ``decomp_latency``
   * - R3-2
     - A beat merges three sequences whose matches reach past the history
       (offsets 300, 1,200 and 2,500, for example). Select issues three
       page-buffer reads in one cycle, but the page buffer is 1R1W storage
       (DR-10).
     - minor
     - No change. The page buffer already keeps one copy per read port, and
       every word is written to all copies, as the decompressor section of
       the architecture gives (DR-10).
     - ``decomp_directed`` (a beat of far matches only), ``make synth``
   * - R3-3
     - Host writes keep the near AW channel busy at one line a cycle while a
       background promotion decodes. Each of its frame-write AWs is granted
       only after 32 cycles of waiting, and the 112-byte history rule holds
       the decoder until the line is sent. The decode then takes about
       2,100 cycles, and a demand read of another FAR page that took the
       second stream buffer waits behind it. Both streams pass the
       1,200-cycle bound.
     - serious
     - Every frame write joins the near-port round robin at once, as demand
       traffic does, because all frame writes carry lines of the decoder,
       and its bytes still count against the cap. A line then waits at most
       one round. The preemption that was already there covers the demand
       read. It aborts a background decode at the front of the decoder
       while a demand job holds the other stream buffer.
     - ``top_bg_promote_under_writes`` (new)
   * - R3-4
     - Three demotions run while the far tier holds AWREADY low. The first
       two streams fill both output halves and wait for release, and the
       third page is admitted because the compressor is free. Its encoder
       has no half to pack into and stalls until the first stream's far
       writes end, so the page passes 568 cycles.
     - minor
     - A demotion keeps the compressor until its far writes have their B.
       Once it has its result, the next demotion is granted and packs into
       the free output half, and it moves up when the first one releases.
       No third demotion is granted while one waits, so the encoder always
       has a half to pack into. The watchdog and the exact byte count start
       at the grant.
     - ``top_demote_far_stall`` (new), with the page time checked against
       568 cycles
   * - R3-5
     - ``BW_BURST`` is set to 4,096 (or ``BW_BYTES`` is 0 from reset) while
       the sweep holds page P locked for a background promotion. The job
       keeps its lock and frame and is never admitted. A host read of P
       waits for the unlock and never answers, and a ``RELEASE`` of P never
       ends, until ``ENABLE`` is cleared. At the reset values the same wait
       lasts thousands of cycles.
     - serious
     - The sweep takes the reservation before it locks the page and starts
       a job only when the bucket, less the open reservations, holds 7,680
       bytes. It waits for that at the page without a lock. A started job
       never waits for the bucket, and a register write never strands one,
       because a cut of the level stops at the bytes still reserved.
     - ``top_bw_lock_wait`` (new), ``migrate_unit_s1`` and
       ``migrate_unit_s2`` (rate zero, cap cut under a started job),
       page-protocol model with admission
   * - R3-6
     - The bucket holds 16,384 bytes with ``BW_BYTES`` = 4,096, and
       ``BW_BURST`` is lowered to 8,192. Two jobs are admitted at once and
       issue 15,360 bytes within 1,024 cycles, above the stated 12,288.
       Lowering ``BW_BYTES`` just after a refill breaks the rule in the same
       way.
     - minor
     - A write of ``BW_BURST`` cuts the level to the new depth at once, but
       never below the bytes reserved by started jobs. The cap is stated
       against the bucket. The reference model keeps the same bucket,
       reserves 7,680 bytes at each background start, takes each register
       value from the cycle it is written, and checks that every background
       burst finds its bytes there. The 1,024-cycle form holds while both
       registers are unchanged.
     - ``top_bw_cap_change`` (new), register writes under traffic,
       ``migrate_unit_s1`` and ``migrate_unit_s2`` (depth clamp)
   * - R3-7
     - The four-sequence planner of R3-1 was worked through after it was
       built (see R5-1 to R5-5). No failing case was found. Four 4-byte
       matches that copy from earlier bytes of their own beat, offsets 1 to
       15 crossing a beat, literal runs ending mid-beat, matches back to
       byte 0 in every slot, faults after runs of four-byte matches and the
       last literals inside a merged beat all decode as the reference
       decoder does, and a fault ends the job with its own code.
     - none
     - No change.
     - ``decomp_planner`` (new), ``top_perf_far_latency_dense``,
       ``decomp_latency_dense``, ``decomp_directed``

Metadata flag file, decoder start withdraw and cap reservation
--------------------------------------------------------------

Three later changes were reviewed the same way: the referenced,
incompressible and PLRU bits in a register file read in stage 0 with a bypass
of the stage 1 write, the withdraw of a decoder start on preemption or on a
job's watchdog, and the cap's reservation at the sweep with frame writes in
the near-port round robin. We worked cases on one cache set in consecutive
cycles, jobs that meet in the decoder, watchdogs that fire before, at and
after the decoder takes a start, sweep locks that meet demand requests, and
register writes under started jobs. Each case below is a top-level test, and
its expectations come from the interface specification and the reference
model.

We also recomputed the reservation. A demotion reads 64 frame lines (4,096
bytes) and writes at most 112 far beats (3,584 bytes), and a background
promotion reads at most 112 far beats and writes 64 frame lines, so 7,680
bytes cover the largest job of either kind. A bucket of 16,384 bytes admits
two jobs (15,360 bytes reserved), and the third must wait for refills. This
holds only while a refill never lowers the level below the bytes still
reserved, which ``top_bw_cut_under_jobs`` checks.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - Two reads (lines 60 to 63) of two FAR pages are accepted in the same
       cycle, with 60 cycles of near and far latency and ``JOB_TIMEOUT``
       between 100 and 330. The second stream arrives while the first is
       decoded, so its start waits for the decoder, and its watchdog fires
       there. Both
       jobs log ``JOB_TIMEOUT``. The first read returns four poisoned beats,
       but the second read never gets a beat, so the host port holds it for
       good. With ``JOB_TIMEOUT`` from 345 up both reads end.
     - serious
     - Fixed: when the start of a demand read is withdrawn, the engine
       sends every line of the read's forward range to the tracker poisoned,
       one a cycle, and the job ends only after the last one.
     - ``top_withdraw_watchdog`` (passes), which sweeps ``JOB_TIMEOUT`` from
       100 to 700 and also lowers it in the middle of jobs
   * - R4-2
     - A single demand read with 60 cycles of near and far latency and
       ``JOB_TIMEOUT`` 250 times out in the middle of its decode. Its poison
       and log are correct, and every frame write it issued answers OKAY,
       yet its frame is retired (``ErrRetired``) and ``FREE_FRAMES`` drops
       by one. The same happens at ``JOB_TIMEOUT`` 200 to 350, and to
       background promotions (22 frames retired over 25 timeouts in
       ``top_reservation_return``). Every job that times out mid-decode
       costs a frame.
     - minor
     - Fixed: a job whose watchdog has fired waits up to 2,048 more cycles
       for the B of its frame writes. The frame goes back through the
       delayed free path when they all answer OKAY, and is retired only on a
       failed write or one still outstanding then.
     - ``top_timeout_mid_decode`` (passes), ``top_watchdog_frame_write``
   * - R4-3
     - One demand read at a time with 800 cycles of far latency and
       ``JOB_TIMEOUT`` 300, so the watchdog fires before any far beat
       arrives and no frame write was issued.
     - none
     - No change, the case holds. Every read ends fully poisoned, the page
       stays FAR and reads back, nothing is retired and ``FREE_FRAMES``
       comes back.
     - ``top_timeout_before_decode`` (passes)
   * - R4-4
     - Reads, host writes, fills and evictions of 16 pages in two
       neighbouring sets, accepted back to back, so the stage 1 write and the
       stage 0 read of one set meet in the same cycle and fills land in ways
       whose last page had ``incompressible`` set. Then ``QUARANTINE`` of two
       NEAR pages of the set while other pages of it are read, and
       ``RELEASE``.
     - none
     - No change, the case holds. After every flush, ``incompressible`` is
       set exactly on pages that had it and were never written, and
       ``referenced`` on every page accessed. A quarantined NEAR page keeps
       its frame valid, and the two releases return exactly two frames.
     - ``top_flags_same_set`` (passes)
   * - R4-5
     - Demand reads issued 0 to 420 cycles after a background stream's
       first far AR, so they preempt background promotions before and after
       the decoder has taken their start.
     - none
     - No change, the case holds. All 24 reads return their data within
       1,200 cycles of AR (at most 461), 48 promotions are preempted and
       none times out.
     - ``top_preempt_withdraw`` (passes)
   * - R4-6
     - With ``BW_BYTES`` = ``BW_BURST`` = 7,680 the sweep waits unlocked at
       its next page until the refill. A demand read of that page 8 to 700
       cycles before the refill makes the sweep's lock meet a locked or
       changed page. A reservation not given back then stops every later
       background job.
     - none
     - No change, the case holds. The demand read wins in 7 of 8 trials,
       the sweep goes on to the next page at the next refill, and it never
       streams a page that the demand read has brought near.
     - ``top_sweep_lock_meets_demand`` (passes)
   * - R4-7
     - A reservation is returned after each way a background job can end
       early: a preemption, background jobs whose watchdog fires (at
       ``JOB_TIMEOUT`` 160), the sweep switched off in the middle of its
       jobs, and the ``ZERO_PAGE``, ``INCOMPRESSIBLE`` and ``ABORT``
       outcomes. After each, the bucket is set to exactly one admission.
     - none
     - No change, the case holds. A background burst follows within 100
       cycles of the sweep being enabled after each.
     - ``top_reservation_return``, ``top_preempt_withdraw`` (pass)
   * - R4-8
     - ``BW_BURST`` is cut from 16,384 to 1,024 in the cycle the first of
       two admitted demotions reads its frame, so the level stays at the
       reserved bytes while refills arrive.
     - none
     - No change, the case holds. The second demotion reads its frame 690
       cycles after the cut, no third job starts in the 12,000 cycles that
       follow, and demotions resume once ``BW_BURST`` is restored.
     - ``top_bw_cut_under_jobs`` (passes)
   * - R4-9
     - A host write to a FAR page while the far tier answers in 800 cycles
       and ``JOB_TIMEOUT`` is 300. The write promotion times out before its
       stream arrives and leaves the page FAR, the write looks the page up
       again and starts another promotion, and so on (25 timeouts in 6,900
       cycles). The write is held as long as the far tier stays slower than
       ``JOB_TIMEOUT``, and every retry that times out in the middle of its
       decode also retires a frame (R4-2). Three writes of FAR pages at
       ``JOB_TIMEOUT`` 100 to 300 and 60 cycles of latency get no B either.
     - serious
     - Fixed: the unlock of a write promotion that timed out carries a flag
       on the unlock wake-up, and every host write waiting for the page
       answers SLVERR instead of replaying. The page stays FAR.
     - ``top_timeout_write_far``, ``top_withdraw_watchdog_writes`` (pass)

Four-sequence planner, overlapped demotions and dry pages
---------------------------------------------------------

The planner that merges up to four sequences a beat, the second demotion
that packs into the compressor's free output half, and the sweep's table of
dry pages were reviewed in the same way after they were built. Each case
below was written as a test and run. The expected bytes and error codes of
the decoder cases come from the bench's reference decoder, and the top-level
cases are checked against the bench's page model.

We recomputed the decoder budget for the densest legal streams. Every
sequence yields at least four bytes, so four merged sequences fill a
16-byte beat and no page needs more than 256 beats from the planner. The
parser pushes at most three sequences a cycle, and a page of 1,021
zero-literal four-byte matches (3,076 stream bytes, 97 far beats) therefore
needs at least 341 cycles. The decoder bench measured 356 cycles from the
first beat to done for these streams (``decomp_worst``). With 210 cycles
allowed outside the decoder for a metadata miss, the far AR and the last
frame write's B, the worst stream ends at 566 cycles, well inside the
1,200-cycle bound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - Four zero-literal four-byte matches a beat, each copying from bytes
       the earlier ones of the same beat produced (offsets 4, 8, 12 and 16,
       or 3, 7, 11 and 15, or 1, 5, 9 and 13, among others). The case holds
       and the test passes.
     - none
     - No change.
     - ``decomp_planner``
   * - R5-2
     - Matches at every offset from 1 to 15, started at every position of a
       beat and crossing into the next one, and literal runs of 1 to 31
       bytes ending mid-beat followed by three short matches, one of them
       far. The case holds and the test passes.
     - none
     - No change.
     - ``decomp_planner``
   * - R5-3
     - A match reaching back exactly to byte 0 as the first, second, third
       or fourth sequence of a beat, from every distance up to the end of
       the page. The case holds and the test passes. An offset one byte
       further ends the job with ``ErrFmtOffsetRange``.
     - none
     - No change.
     - ``decomp_planner``
   * - R5-4
     - A zero offset, an offset before byte 0 or a match past 4,096 bytes
       after 64 to 71 four-byte matches, so that the fault falls in each
       slot of a merged beat. Every job ends with the reference decoder's
       code, and no line past the fault is written or forwarded unpoisoned.
       The case holds and the test passes.
     - none
     - No change.
     - ``decomp_planner``
   * - R5-5
     - The last literals (8 to 11 bytes) start right after three merged
       four-byte matches, and a merged match leaves only 1 to 4 last
       literals. The first decodes to 4,096 bytes and the second ends with
       ``ErrFmtEndRule``. The case holds and the test passes.
     - none
     - No change.
     - ``decomp_planner``
   * - R5-6
     - A host write reaches the second demotion's page while the first
       demotion's stream waits for far AWREADY (held low for 3,000 cycles),
       once right after the second frame read and once 700 cycles later,
       when the second result is packed and waiting. Nothing commits while
       AWREADY is low, the second demotion ends at ``ABORT`` once it moves
       up, the first commits FAR, and every line reads back with the
       written data. The case holds and the tests pass.
     - none
     - No change.
     - ``top_demote_overlap_write``, ``top_demote_overlap_write_late``
   * - R5-7
     - A near SLVERR on line 20 of the second demotion's frame read while
       the first stream waits for far AWREADY. The second demotion reports
       ``NEAR_SLVERR`` 839 cycles after the first frame read, with AWREADY
       still low, the first commits once AWREADY returns, and later
       demotions run on the flushed compressor. The case holds and the test
       passes.
     - none
     - No change.
     - ``top_demote_overlap_near_slverr``
   * - R5-8
     - A reset 300 cycles after the second demotion's frame read, with far
       AWREADY low and both output halves in use. The block comes back
       disabled, and after a fresh start all eight pages are demoted and
       read back. The case holds and the test passes.
     - none
     - No change.
     - ``top_demote_overlap_reset``
   * - R5-9
     - ``JOB_TIMEOUT`` is 1,500 and far AWREADY stays low for 6,000 cycles
       from the first demotion's frame read. The second demotion ends at
       its own watchdog, with ``JOB_TIMEOUT`` logged 1,549 cycles after its
       frame read (seen in a run of the same test with ``+stall=4000``).
       The first demotion, whose far AW is waiting, reports nothing while
       AWREADY is low. The migration engine's ``JobEndsWithinBound``
       assertion fires 5,595 cycles after the first frame read, and with
       ``+timeout=4096`` (the reset value) it fires after 8,191 cycles.
     - minor
     - Fixed: a demotion whose far port has not closed its burst 256 cycles
       after the watchdog logs ``JOB_TIMEOUT`` and unlocks its page, which
       stays NEAR. The far port keeps the AW valid and pads the opened
       bursts, and the job slot frees the new slot once the B is back OKAY
       (or retires it after an error). The compressor is released when the
       job gives up, so the next demotion moves up.
     - ``top_demote_overlap_watchdog`` (passes),
       ``top_demote_overlap_watchdog_slverr``
   * - R5-10
     - Twenty class-1 pages are dry while the class has two slots (pages 2
       to 21, after pages 0 and 1 took the slots). Pages 2 to 17 are
       compressed once and entered, as expected, and pages 18 to 20 are
       compressed again on every turn of the hand. Page 21 is also never
       compressed again in the rest of the 40,000-cycle phase, so 17 pages
       are passed over by a table of 16 entries. No data is lost.
     - minor
     - Fixed: the table held 16 pages as intended. While all three
       background jobs were busy the hand moved past a candidate, so on
       every turn pages 18 to 20 took the jobs and page 21 found none. The
       hand now stays on a candidate until a background job ends, and the
       test sees 16 pages compressed once and 4 on every turn.
     - ``top_dry_table_overflow``
   * - R5-11
     - A dry page rewritten by the host so that it packs to class 3 is
       demoted FAR in class 3, and after the sweep is stopped and restarted
       all 19 remaining dry pages are compressed again. These cases hold and
       the test passes.
     - none
     - No change.
     - ``top_dry_rewrite_restart``
   * - R5-12
     - Three class-1 pages share the class's two slots, so one page is dry.
       In each round the host reads the dry page, and once the sweep
       compresses it again one of the FAR pages is promoted and then kept
       hot, at a delay that closes in on the dry page's empty answer. Rounds
       0 to 2 pass, two of them with the free arriving after the empty
       answer. In round 3 the dry page (page 2, promoted in round 2) is read
       by the host and the sweep clears its referenced flag, but no frame
       read of any page follows in 40,000 cycles, so the page is never
       compressed again. Seed 2 stops the same way in round 4. Once the
       sweep is stopped and restarted, which empties the table, the page is
       compressed again within 40,000 cycles, so a table entry held it. The page should
       leave the table when the sweep finds it referenced and be compressed
       on the next turn.
     - minor
     - Fixed: the host read page 2 while its own demotion was running, and
       the sweep's peek of the locked page cleared the reference bit before
       the demotion ended at ``EMPTY_RING`` and entered the page. The sweep
       now keeps the pages of its locked demotions until their unlock and
       does not enter one that a peek found referenced.
     - ``top_dry_free_race``

Flag clear, compressor deadline and the later fixes
---------------------------------------------------

The next changes were reviewed in the same way, from the documents only: the
per-word clear and the scan copy of the metadata flags with the metadata
timing changes, the compressor's literal deadline and late datapath abort,
the fixes of rows R4-1, R4-2, R4-9, R5-9, R5-10 and R5-12, the host port's
registered configuration and late hazard release, and the allocator's
settled prefetch level. We worked cases where these meet each other, full
lock tables, far ports that stall past the watchdog, a table init and a
planned reset in mid-operation, and layouts whose address sums carry into
the high bits. Every case below is a top-level test, checked against the
reference model and the interface specification.

We recomputed the budgets these changes rest on. A flag word holds eight
sets of four ways with four flags each and three PLRU bits, which is 152
bits, and the scan copy holds the 64 valid and dirty bits of a word. A
flush reads each of the 128 words once and steps through its eight sets,
so an idle flush takes 1,152 cycles. A literal run from byte ``a`` packs in
(4,096 - a)/16 cycles, so a run from byte 0 is closed at a schedule count of
280. Even with eight records queued ahead of the last one, a page closed at
536 has its result by 556, inside the 568-cycle bound. A promotion that
times out sends at most 64 poisoned lines and then waits at most 2,048
cycles for its frame writes, and a demotion gives its far port 256 cycles,
so both unlock within the 4,096 cycles of ``JobEndsWithinBound``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - Far AWREADY is held low for 12,000 cycles with ``JOB_TIMEOUT`` 1,500
       while the sweep demotes, so demotions give up their far bursts one
       after another and keep their job slots (seven ``JOB_TIMEOUT`` reports
       by the last request). A far read and a write to a ZERO page are issued
       1,000, 3,000, 5,000, 7,000 and 9,000 cycles into the stall. The case
       holds. The reads return in 329 to 392 cycles and the zero fills in
       308 to 770, so a job slot stays free for demand jobs, and every page
       reads back once AWREADY returns.
     - none
     - No change.
     - ``top_demand_slot_far_stall``
   * - R6-2
     - Four write promotions of FAR pages take every lock entry (far
       latency 800, ``JOB_TIMEOUT`` 300), and a write to a ZERO page waits
       for any unlock. The first unlock it hears carries the flag of a
       failed write promotion. The case holds. The four writes answer
       SLVERR, and the ZERO page write replays and answers OKAY 1,243 cycles
       after it was issued.
     - none
     - No change.
     - ``top_failed_unlock_other_page``
   * - R6-3
     - ``INIT`` on a disabled block after zero fills and reads have left
       dirty and clean entries in three ways of sets 0 to 127. A ``FLUSH``
       follows before any lookup, then 64-line reads of the eight sets of a
       flag word back to back, and writes. No earlier top-level test ran
       ``INIT``. The case holds. The table is all zero after the flush,
       every read returns zeros and the audit matches the model.
     - none
     - No change.
     - ``top_init_after_traffic``
   * - R6-4
     - Zero and random pages reach the compressor while a compressible
       page's result waits in the other output half for far AWREADY (held
       3,000 cycles), so their late aborts land next to a held result. The
       case holds. Nothing commits while AWREADY is low, the eight pages end
       as 4 ``DEMOTION``, 2 ``ZERO_PAGE`` and 2 ``INCOMPRESSIBLE``, and
       every stream decodes with liblz4. With ``JOB_TIMEOUT`` 1,500 and
       AWREADY low for 8,000 cycles the demotion in front gives up its
       burst, and the four zero and random pages behind it end while
       AWREADY is still low.
     - none
     - No change.
     - ``top_late_abort_held_result``,
       ``top_late_abort_gave_up``
   * - R6-5
     - A write then a read, a read then a write, and two writes of one
       line, the second issued 0 to 95 cycles after the first with 40 cycles
       of near latency, so the hazard clears before, in and after the cycle
       the second is accepted. The case holds for all 288 pairs.
     - none
     - No change.
     - ``top_hazard_release_delays``
   * - R6-6
     - Every earlier test placed the table at address 0, so the reworked
       entry address adders never carried into bit 32. Here the table, the
       bitmap, the rings and the frames each cross a 4 GiB boundary, and
       the class regions end at the last sector of the far tier, under
       random traffic with the sweep (8 demotions, 19 promotions). The case
       holds. The audit and the allocator audit after ``SAVE`` match.
     - none
     - No change.
     - ``top_layout_high_addresses``
   * - R6-7
     - A planned reset in the order the register section gives: ``FLUSH``
       with the block enabled, ``ENABLE`` cleared, the jobs in flight left
       to finish, ``SAVE``. A demotion holds the compressor when the
       ``FLUSH`` starts. It commits during the flush and a second one after
       it (``DEMOTION`` 0 at the ``FLUSH``, 1 when it ends, 2 at the
       ``SAVE``), once the scan has passed their sets, and their FAR entries
       are lost at the reset. After ``RESTORE`` the table still gives pages
       0 to 7 as NEAR in frames 0 to 7, while the allocator holds two of
       those frames as free (``FREE_FRAMES`` 26 with 24 frames unused). Zero
       fills take them, and a read of page 0 returns another page's data.
       The far slots of the two demotions are leaked as well.
     - serious
     - Fixed. ``SAVE`` is refused (``ERROR`` with status 1 in bits 10:8 of
       ``CMD_STATUS``) while a job holds a slot, the delayed free path is
       not empty, or the metadata unit may hold an entry dirtied since the
       last ``FLUSH`` started. A new ``STATUS.JOBS_BUSY`` bit shows pending
       jobs. The order to follow is given in Registers, Planned reset. A
       demotion that gave up its far burst holds its slot until the burst
       ends, so a ``SAVE`` in that window is refused as well.
     - ``top_planned_reset_in_flight`` (old order, the first
       ``SAVE`` is refused and the retry after a second ``FLUSH`` restores
       every page), ``top_planned_reset_documented``,
       ``top_save_job_in_flight``, ``ctrl``, ``meta_init``
   * - R6-8
     - Reads of six FAR pages in different burst shapes (256 beats of 8
       bytes, a 16-line WRAP, a narrow FIXED burst, a single byte, a whole
       page and a 16-byte WRAP), accepted together with far latency 800 and
       ``JOB_TIMEOUT`` 300, so every start is withdrawn and the engine owes
       the lines of several reads at once. The case holds. Every read ends
       fully poisoned within 1,844 cycles, nothing is retired and the pages
       read back.
     - none
     - No change.
     - ``top_withdraw_burst_shapes``
   * - R6-9
     - Zero fills and ``RELEASE`` commands of class 0 are interleaved over
       eight rounds (64 fills and 65 releases on 48 frames), so frames move
       between the prefetch, the ring and the bump pointer while refills
       run. The case holds. After every round ``FREE_FRAMES`` equals
       ``FRAME_COUNT`` less the NEAR pages, no allocator fault is logged and
       the allocator audit after ``SAVE`` finds no lost frame.
     - none
     - No change.
     - ``top_alloc_prefetch_churn``
   * - R6-10
     - Write-backs fail for good in table blocks 1 and 10, and in blocks 3
       and 14 with the table across 4 GiB. The case holds. Only the pages
       of the failed blocks read as QUARANTINED, and pages of the blocks
       around and between them read and write as before.
     - none
     - No change.
     - ``top_meta_wb_failed_blocks_apart``,
       ``top_meta_wb_failed_blocks_apart_high``
   * - R6-11
     - ``PAGE_COUNT`` is lowered to 122 and 121 and raised to 256 on a
       disabled block, and reads and writes of pages 120 to 123 are accepted
       from the first cycle after ``ENABLE`` is set again. The case holds.
       Exactly the pages at or above the new limit answer DECERR, and the
       others are served.
     - none
     - No change.
     - ``top_page_count_change``

Registered grants and replays, save guard and zero fill turns
-------------------------------------------------------------

The next changes were reviewed from the documents and the RTL: the host
port's registered replay, its registered forwarded lines and the staged line
compare shared by both trackers, the near-port arbiter's registered grants
with the cut-in of a fresh host read, the slot-back count of the dry page
table, the save guard with ``STATUS.JOBS_BUSY``, and the turn order of zero
fills. We worked cases cycle by cycle where requests meet on one page, line
or grant, and only the cases that failed have a row. Row R7-2 was found by a
run with a slow near tier rather than by a worked case. Their tests are
top-level tests checked against the reference model and the architecture
document. The arbiter test watches the four source requests through a probe
bound into ``mtc_top`` (``dv/tb/top/near_source_probe.sv``), because the
near port alone does not show whether the host was waiting a cycle earlier.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - Single-line reads of cold ZERO pages, each a metadata miss, are mixed
       with reads of warm NEAR pages, and near ARREADY stays high. When a
       metadata AR is taken in a cycle where no other source asks, the next
       grant rests on metadata. If metadata asks again in the next cycle
       together with a host read that was not waiting before, the host read
       is granted and metadata leaves a cycle later. Seed 1 meets this in 230
       cycles, and the host wins in all 230. The architecture document
       (section Near port sharing) lets a fresh host read cut in only when
       the registered grant is not metadata. In ``mtc_near_arb_pick`` the
       cut-in flag ``host_first_d`` only checks ``waiting[NearSrcMeta]``,
       which leaves out a metadata request taken in the same cycle, so a
       grant parked on metadata is not protected.
     - minor
     - Fixed: ``host_first_d`` now clears whenever the next grant is
       metadata, parked or waiting. It is written from the pick inputs
       rather than from ``grant_d`` to keep the round robin off its path.
       ``FreshHostServed`` checks against ``grant_d``, and
       ``MetaGrantNotCut`` keeps the cut-in off a metadata grant. In the
       test, 172 fresh host reads met a parked metadata grant and none cut
       in.
     - ``top_arbiter_parked_meta`` (passes)
   * - R7-2
     - Whole-page reads of twelve cold FAR pages and whole-page writes of
       eight ZERO pages are issued together, with a near latency of 300 to
       340 cycles and ``RETRY_BACKSTOP`` at 256. In cycle
       892 of seed 1 a forwarded line reaches a read tracker that is not in
       its job state, and the assertion ``ForwardOwned`` of
       ``mtc_host_read`` fires, so the line is dropped. With
       ``RETRY_BACKSTOP`` at 65,535, 200 or 300 the same traffic passes, so
       the case needs a backstop re-issue in flight when the fill arrives.
       We think the read was pending, waiting in the new replay register,
       when the fill reported the demand job as its own. ``mtc_host_lookup``
       records that report while pending but clears it at the issue
       (``seen_d = wake_now``), so the next answer no longer hands the read
       to its job. This has not been shown on a waveform, and the RTL before
       the registered replay has not been run on the case.
     - serious
     - Fixed: the job report now survives the issue of a replay, and a read
       that has heard its job takes it at the next answer whatever the
       answer says (a re-issued lookup usually finds the page locked by
       that job). The read also accepts forwarded lines from the cycle
       after the wake-up, because the answer can sit behind other replays.
       The failed-promotion flag of a write was lost the same way and is
       kept too. Other wake-ups only make a lookup re-issue, and the
       re-issued lookup reads their cause from the table. The test passes
       on seeds 1 to 3 at a backstop of 128, 256 and 384 cycles.
     - ``top_host_far_read_slow_near`` (passes)

Write order, table edges, job watchdogs, frames and unit budgets
----------------------------------------------------------------

The block as it stood after the previous round was reviewed again, at the
package sizes and at the reduced sizes of ``syn/reduced.mk``, together with
the layout constraints. Each case below was run, and each RTL case has a
top-level test written from the specification that fails on the RTL before
its fix. The constraint cases were checked by timing runs.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - A near memory keeps AWREADY and WREADY high. The first single-beat
       near write with no write open (an allocator bitmap write, for
       example) has its AW and its only W beat taken in one cycle. The
       arbiter pushes the AW onto its W order and pops it in the same
       cycle while the FIFO is empty, so the pop is lost and
       ``NoPopWhenEmpty`` fires. Without assertions every later W beat is
       routed from a stale source, which stalls the W channel or writes
       data against another source's AW.
     - serious
     - Fixed: a write whose only beat goes with its AW is not queued, and
       the FIFO is popped only for a beat it routed. The arbiter proof now
       checks that the W order holds exactly the AWs whose last beat is
       still to go, and the same check runs as an assertion.
     - ``top_near_write_ready_with_aw`` (passes), ``near_arb`` proof
   * - R8-2
     - ``TABLE_BASE`` = 0x1_0010 and ``PAGE_COUNT`` = 28. ``INIT`` writes
       seven lines from 0x1_0000 with every entry strobed, so the 16 bytes
       below the table are zeroed and the entry of page 27 keeps its old
       content.
     - serious
     - Fixed: ``INIT`` strobes from the first entry's slot in its line to
       the last entry's slot, and counts the lines the table touches.
     - ``top_init_table_offset``, ``top_init_table_sweep`` (pass)
   * - R8-3
     - A host write to a ZERO page with ``JOB_TIMEOUT`` = 1, or with frame
       writes answered after 1,000 cycles at a ``JOB_TIMEOUT`` of 600. The
       zero fill passes its watchdog and unlocks with the page still ZERO,
       the write replays and starts another zero fill, and the write gets
       no B while the condition lasts.
     - serious
     - Fixed: the unlock of a zero fill that fails carries the failure flag
       as that of a write promotion does, so every waiting write answers
       SLVERR and the page stays ZERO.
     - ``top_zero_fill_timeout_short``, ``top_zero_fill_timeout_slow_near``,
       ``top_timeout_zero_fill`` (pass)
   * - R8-4
     - ``PAGE_COUNT`` = 8,192 with a table base whose block index ends in
       0xE1, so the entries of pages 4,096 to 8,191 lie in blocks 0xF1 to
       0x100. Metadata accesses in that region answer SLVERR. Once more than
       eight blocks are given up, the list merges them into an aligned run
       of 256 blocks, and a healthy page such as 0x60 answers SLVERR.
     - serious
     - Fixed: the list keeps runs of consecutive failed blocks, a block next
       to a run extends it, and only with all eight runs in use does a
       block join the nearest run. The limit is stated in the Interface
       specification, Checks on a fill.
     - ``top_damaged_table_region``,
       ``top_damaged_table_region_boundary_s1`` and ``_s3``,
       ``top_damaged_table_eight_regions_s1`` and ``_s2``,
       ``top_damaged_table_ninth_region``, ``top_meta_wb_failed_runs``,
       ``meta_ranges`` (pass)
   * - R8-5
     - Sixteen frames, all held by NEAR pages, migration enabled with a low
       watermark of 2, and 24 one-line reads of FAR pages kept outstanding.
       A write to another FAR page waits for a frame, and every frame freed
       by a demotion is taken by a read promotion, so the write answers
       SLVERR with ``CAPACITY`` after 65,544 cycles.
     - serious
     - Fixed: while a write waits for a frame, reads of FAR pages are
       served rather than promoted and a background promotion takes no
       frame, so the next frame freed goes to the write. Under the same
       reads the serve jobs held every lock entry, so the sweep could not
       lock a page to demote (seed 4 showed no demotion at all). A read now
       leaves the last free lock entry while a write waits.
     - ``top_full_near_write_far_s1`` to ``_s4`` and
       ``top_full_near_write_during_reads`` (pass)
   * - R8-6
     - A 64-line write to a FAR page whose promotion's first frame write
       answers SLVERR, with ``RETRY_BACKSTOP`` of 1 to 3. The write answers
       SLVERR, but a lookup it re-issued before the failed unlock reaches
       stage 1 afterwards, takes the lock and promotes the page with no host
       request on it.
     - minor
     - Fixed: a host lookup whose tracker already knows its outcome (its
       job started, or its promotion failed) is answered Aborted in stage 1
       and changes nothing. Reads that heard their own demand job are
       handled the same way.
     - ``top_failed_promotion_no_replay_s1`` and ``_s2``,
       ``top_failed_promotion_backstop_s1`` and ``_s2`` (pass), ``host``
       and ``meta_answers`` proofs
   * - R8-7
     - Every unit port had a maximum delay of 40% of the period, so a path
       from a flop of one unit to a flop of another was allowed 2,900 ps in
       the two unit runs against 2,450 ps in the block, and the arbiter's
       pass-through paths 1,900 ps against 1,450 ps. Hold at a boundary was
       covered by neither side, and unit ports had no drive or load.
     - serious
     - Fixed: on every boundary between units the two delays add up to the
       period, split evenly or as listed in ``syn/constraints.sdc`` for the
       pass-through chains, minimum delays match on both sides, and inputs
       are driven by a buffer and outputs loaded with 4 fF. Three units then
       fail before placement (known issues).
     - ``make synth MTC_UNIT=...``, ``make pnr MTC_UNIT=mtc_near_arb``
   * - R8-8
     - The reset port was false-pathed in every unit run, although in a
       unit it carries the synchronized reset, so recovery and removal were
       timed nowhere.
     - serious
     - Fixed: only ``mtc_top`` false-paths its reset. In a unit the reset
       ports have an input delay, and the layout reports and their verdict
       include recovery and removal.
     - ``make pnr MTC_UNIT=mtc_near_arb``

Write dependencies on the memory and host ports
-----------------------------------------------

The three ports were checked against the handshake dependencies of the AMBA
AXI protocol specification (sections A3.2.1 and A3.3.1) and against the
Ordering section of the Interface specification, with near and far memories
that wait for WVALID before AWREADY or take every W beat of a burst first,
and with a host that holds BREADY or RREADY low or holds back W beats. Each
RTL case below has a top-level test written from the specification that
fails on the RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - A near memory raises AWREADY one cycle after it has seen AWVALID and
       WVALID high together and keeps WREADY high. After ``INIT`` the first
       table burst (AW ID 0x20) waits with AWVALID high and WVALID low for
       good, because the arbiter offered the first beat of a write with no
       earlier write open only in the cycle its AW was taken, so WVALID
       depended on AWREADY. Every first near write hangs the same way.
     - serious
     - Fixed: with no write open, the W channel serves the AW the arbiter
       presents, a last beat taken ahead of its AW is kept in a flag until
       the AW is taken, and such a write is never queued. The proof checks
       the W order with beats ahead of their AW.
     - ``top_init_near_aw_after_w``, ``top_near_first_writes_aw_after_w``
       and its four ``_from_`` runs, ``top_near_first_writes_data_first``,
       ``top_small_near_first_writes_aw_after_w``, ``infra``, ``near_arb``
       proof (pass)
   * - R9-2
     - The same memory, with the arbiter fixed. A metadata write-back (AW ID
       0x10), an ``INIT`` burst and a host line write (AW ID 0x40) still hang,
       because the victim buffer counted W credits at the AW handshake and
       the host port queued a write for near W only once its AW was taken.
     - serious
     - Fixed: both offer the beats of an AW once it is loaded into their AW
       register.
     - the tests of R9-1, ``meta_*_w_early``, ``host`` (pass)
   * - R9-3
     - ``near_rready_o`` and ``near_bready_o`` were the ready of the source
       named by RID and BID, a combinational path from port inputs to port
       outputs. It never showed as a value, because every source keeps its
       readys high.
     - minor
     - Fixed: the port's readys are the AND of the sources' readys, and
       ``make elab`` fails on any combinational path from an input of the
       block to an output.
     - ``make elab``, ``top_port_paths`` (pass)
   * - R9-4
     - With BREADY held low, 34 one-line writes to page 1 and then a read
       of page 5. The read never returns while BREADY stays low, because a
       staged AR waited for any older staged AW, and that AW waited for a
       write tracker freed only by a taken B. With W beats held back after
       33 AWs the read waits the same way.
     - serious
     - Fixed: a staged AR or AW waits for the other stage only when that
       one is older and shares a line with it. The compare is made when a
       stage loads and kept in a flop.
     - ``top_channel_read_past_held_b``, ``top_channel_read_past_missing_w``,
       ``top_channel_independence_keep_rule_s1`` to ``_s4``, ``host`` bench
       and proof (pass)
   * - R9-5
     - With RREADY held low, a 64-line read of page 2, a one-line read of
       page 3 and a one-line write to page 4. The write gets no B, and its
       W beat is not taken, while RREADY stays low, because the AW waited
       for the staged read, which waited for read slots.
     - serious
     - Fixed by the change of R9-4.
     - ``top_channel_write_past_held_r``,
       ``top_channel_independence_keep_rule_s1`` to ``_s4`` (pass)
   * - R9-6
     - A staged request that shares a line with an older request of the
       other kind still waits for it, and the later requests of its channel
       wait behind it, so a host that makes BREADY, RREADY or its W beats
       wait for such a request can stall the port.
     - minor
     - Not changed. Each stage holds one request and a tracker can depend
       only on another tracker, so the Interface specification (Ordering)
       now states the rule for the host. Listed in the known issues.
     - none

Write lookups after the W beats
-------------------------------

A host write looks its page up only once all its W beats are in, and a
demotion waits only for the writes that have looked its page up. This change was reviewed from the specification and the
architecture alone, with a plan in which the lookup started when the write
took its line slots. The findings below are the result.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R10-1
     - Every frame is held. A one-line write (ID 0) to a FAR page sends its
       beat and waits for a frame, and a second one (ID 1, another FAR page)
       is accepted with its beat held back until the first write's B. With
       the lookup at slot allocation the second write waits for a frame
       without its data, and a freed frame can go to it, so the first one
       waits for another demotion or times out.
     - serious
     - Fixed: the lookup starts in the cycle after the last W beat.
     - ``top_write_late_beats_frame``, ``top_write_late_beats_demotion``,
       ``top_write_late_beats_demotion_in_flight``
   * - R10-2
     - Planned reset with a one-line write to a ZERO page accepted behind a
       write whose beat the host holds back. ``ENABLE`` is cleared,
       ``JOBS_BUSY`` reads 0, and ``FLUSH`` and ``SAVE`` are accepted. The
       beats then come, the write starts a zero fill after the save and
       answers OKAY, and after ``RESTORE`` the page reads ZERO and the frame
       is dropped as a double use. A write that waits for an older access
       to a common line looks up late in the same way.
     - serious
     - Fixed in the specification: a planned reset waits until every host
       request accepted before ``ENABLE`` is cleared has answered, and only
       then polls ``JOBS_BUSY`` (Registers, Planned reset).
     - none, a rule for software
   * - R10-3
     - The table of requests that meet said that a host write to a page
       under demotion always aborts it. A write looked up before the lock
       is waited for instead, and one looked up after the commit sees the
       page in its new state.
     - minor
     - Fixed in the specification (Page protocol, Jobs and locks, and
       Requests that meet).
     - ``top_write_late_beats_demotion``,
       ``top_write_late_beats_demotion_in_flight``
   * - R10-4
     - The specification did not say when a write gives up its translation.
       Held to its host B, a write whose B waits behind an older write of
       the same ID, which waits for a frame, would keep the frame that a
       ``RELEASE`` of its page frees for that older write.
     - minor
     - Fixed in the specification: a write holds its page and frame from
       its lookup to its last near B (Page protocol, Frames and far slots).
     - ``top_write_same_id_release``
