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
       freeing frames.
     - ``top_full_near_far_reads``, ``top_far_serve``
