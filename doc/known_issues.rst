Known issues
============

Every failing test, missed target, missing feature and open weakness of the
current design is listed here, one line each with its reason. A test listed
here is marked ``known`` in ``dv/tests.list``, so it runs and reports but does
not fail ``make test``. Figures name the make target that measured them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and best figure
   * - Far-page latency
     - With a metadata miss the last line of an ``LZ4_compress_default``
       page returns its first beat up to 465 cycles after AR, against 420,
       on this build host's page of ``libSvtAv1Enc`` 2.3.0 (byte 7,376,896, 766 sequences in
       3,044 bytes), and 227 of the 1,506 pages read by
       ``top_perf_far_latency_dense`` take more than 420 (``make test``,
       marked known). No bound is shown for every page. The slowest legal
       streams tried take 493 cycles (``top_worst_streams``), but the
       parser's rate bounds only streams of four-byte matches (Architecture,
       Decoder pipeline). The slowest pages are full of zero-literal
       four-byte matches, which the parser pushes three a cycle, and a beat
       that starts with the tail of one sequence and takes three such
       matches carries fewer than 16 bytes. The test ranks pages by an
       estimate of these two limits alone. The 465-cycle page spends 327
       cycles from the first far beat to line 63, about 20 more than pages
       with the same estimate (``libx265`` at 443 cycles, for example), so
       a limit the estimate leaves out, such as its literal runs, also
       stalls it. A fourth sequence a cycle in the parser and full beats
       after short sequences would be needed, and neither was attempted.
   * - Near-read rate
     - Uniformly random one-line reads over 4,096 random warm NEAR pages of
       a 65,536-page table deliver 0.438 lines per cycle at 60 cycles of
       near latency, against 0.9 (``make test``, ``top_perf_near_random``,
       marked known). The metadata cache of 4,096 entries in 4 ways
       (Interface specification, Sizes) cannot hold such a set, because
       some sets receive more than four of its pages. 19.8% of the reads
       need a fill, where the set occupancy predicts 19.2% for any
       replacement policy. A read that misses takes 150 cycles from AR to
       its first beat against 74 on a hit, and the block holds AR for 6.3
       cycles per fill (4,996 of the 9,142 cycles of the run). This takes
       the rate from 0.928 on consecutive warm pages
       (``top_perf_near_throughput``) down to 0.438.
   * - CI run time
     - A full ``.ci/run`` on a clean clone took 6,017 s (100 minutes) with
       its processes held to 2 cores, against the half hour CI aims at.
       Lint, elab, formal and equivalence took 1,159 s, and the coverage
       run of the test list, the reduced-size tests and the 30 mutants side
       by side the other 4,858 s. Each mutant builds its unit bench again,
       and a warm ``ccache`` still recompiles the largest generated files
       (a host bench build took 76 s on 2 cores with the cache warm,
       against 103 s cold). Smaller generated files would let the cache
       keep more of them, and that was not tried. On 8 cores
       the run took 1,420 s before the test list ran only once, and
       1,769 s on a clean clone of an earlier tree with nothing else
       running. On 4 cores beside a layout it took 1,434 s on a clean clone
       of the current RTL and tests. The 2-core figure is from an earlier
       tree and was not measured again.
   * - Serve jobs
     - A read served from the decompress buffer with no free frame took at
       most 600 cycles (``make test``, ``top_perf_far_latency``). No target
       is set for it.
   * - Cover points
     - ``make coverage`` reaches 98.9% of the RTL's lines and 98.6% of its
       branches over the whole test list, above the 90% target, with no
       exclusion, and all 130 cover bins of ``dv/cover/mtc_cover.sv``.
       The cover points count only once the first reset has been released.
       ``ErrFmtInputOver`` was once hit only through mutated corpus pages,
       and the crafted streams of ``top_decoder_errors`` now raise it on
       every host.
       ``ErrFmtLengthField`` (``cg_errors.cp_decoded`` bin 9, ``cp_logged``
       bin 22) was raised only for a stored length of 0 or above 3,584 bytes,
       which the fill checks turn into ``ErrMetaRange`` before any decode, so
       the code is now reserved. A host lookup answered Failed
       (``c_meta_failed``) and a migration request told to retry on a lock
       (``cg_retry.cp_migrate.locked``) cannot be reached (Interface
       specification, Metadata answers). A bin missed by ``make coverage``
       fails it unless ``dv/known_misses.txt`` names it with a reason, and a
       named bin that is hit fails it too. The bins count in order of the
       values they list.

Failing tests
-------------

The tests below are marked known in ``dv/tests.list``. No proof of
``dv/formal/proofs.list`` is.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_perf_far_latency_dense``
     - The last line of its slowest page returns its first beat 465 cycles
       after AR with a metadata miss, against 420. See the far-page latency
       under missed targets.
   * - ``top_perf_near_random``
     - Random reads over a random set of 4,096 warm pages deliver 0.438
       lines per cycle, against 0.9. See the near-read rate under missed
       targets.
   * - ``top_channel_independence_mix_s1`` to ``_s4``
     - While the host holds BREADY or RREADY low or holds back W beats,
       requests that share a line with a blocked one are sent, and after
       them a batch of unrelated requests, which waits behind them in the
       stage of its channel. See the host stages under open weaknesses.

Failing timing paths
--------------------

Setup slack at the slow corner before placement, 2,500 ps. The whole block
meets it (``make synth``, 868,702 cells, worst +28.0 ps, no failing
endpoint). Run alone under the unit budgets of ``syn/constraints.sdc``,
three units fail on the paths below (``make synth MTC_UNIT=...`` on the
current RTL). In the whole-block run the same paths meet 2,500 ps, so they
fail on how the period is split at the unit ports, not on a path longer
than a period. A split that passes both sides of each boundary does not
exist for them, so an RTL change is needed before these units are laid out.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Reason
   * - ``mtc_host``, ``near_rsp_i`` to the read slot flags
       (``poisoned_q``, ``filled_o``, ``forwarded_q``), -160.9 ps
     - The near R ID selects the tracker entry's slot among 64 entries,
       which then sets one flag of 64. The source side of the arbiter
       boundary keeps 1,000 ps of the period, and the arbiter's own part of
       the near response path leaves it no more. The read data module has
       not changed since runs that gave -147.7 ps and -297.5 ps on this
       path, so the figure moves with how the rest of the unit is mapped.
   * - ``mtc_host``, write tracker entries to ``meta_req_o``, -24.8 ps,
       and ``mtc_meta``, ``host_req_i`` to the way RAM address, -42.4 ps
     - The host request to the metadata unit runs from the write
       trackers' hazard flags for a new read, through the read stage's
       decision to wait and the fresh read lookup, and the request mux into
       the set index and the address pins of 16 way RAMs. The two units
       need about 1,275 ps and 1,290 ps of it, against 1,250 ps each, and before placement one
       unbuffered gate drives the 16 macros.
   * - ``mtc_meta``, ``near_rsp_i`` to the MSHR state, -45.9 ps
     - A near B frees a victim slot in ``u_victim``, which unparks an MSHR
       through the pipeline. Before placement the response bit passes five
       buffers (260 ps) before the logic. The same path had -1.0 ps in the
       run before the failed block runs and the dropped stale lookups.
   * - ``mtc_alloc``, ``near_rsp_i`` to the class waiting flags, -28.7 ps
     - The B ID tag of a ring write feeds the ring count adder and the
       waiting flag of its class. At the reduced sizes the same response
       path fails by -149.5 ps at the class ring counts, so the allocator
       cannot be laid out at either size.
   * - Host change tried
     - Setting the read slot flags a cycle behind the near R beat, reading
       them through the pending update, and moving the fresh read to the
       last select of the request mux made ``mtc_host`` meet its budgets at
       full size (+68.5 ps), with the host bench, its proof and 39
       top-level tests unchanged. The whole block then failed ``make
       synth`` by 2.1 ps from the write trackers into the metadata way RAM
       addresses, so the change was not kept.

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Unit timing
     - Under the unit budgets, ``mtc_migrate`` (+140.3 ps), ``mtc_decomp``
       (+173.2 ps), ``mtc_ctrl`` (+268.7 ps), ``mtc_comp`` (+413.6 ps) and
       ``mtc_near_arb`` (+159.9 ps) meet 2,500 ps before placement (``make
       synth MTC_UNIT=...``, the decoder's netlist timed again after its
       start port got its own split). The compressor's loop from the page
       buffer read data through the compare and the chain pick to the next
       read address has never been timed with wires. A quick run with global
       placement, on the compressor before its last changes, had put that
       loop 1.5 ns short. Every figure of a unit is before placement with an
       ideal clock, so the margin still has to carry the wires and buffers of
       the layout.
   * - Host stages
     - A staged AR or AW that shares a line with an older request in the
       other stage waits until that request allocates, and every later AR or
       AW of its channel waits behind it. A read of a line written by a
       staged write therefore waits for a free write tracker, which comes
       only when the host takes a B and the older writes have their W beats.
       A write to a line of a staged read waits for free read slots or a read
       tracker, which come only as the host takes R beats. AWREADY stays low
       meanwhile, and so does WREADY once the beats of the allocated writes
       are in, because W beats are taken only for an allocated write. Each
       stage holds one request, and a tracker can depend only on another
       tracker, never on a staged request, so the design has no way around
       this. The Interface specification (Ordering) therefore asks the host
       not to make its W beats, BREADY or RREADY wait for such a request or
       a later one of the same channel, and a host that does can stall the
       port for good (design review row R9-6). ``top_channel_independence_mix``
       sends unrelated requests behind such a request while the other
       channel is held, and fails on every seed (marked known), and
       ``top_channel_independence_keep_rule`` sends them ahead of it and
       passes.
   * - Demotion drain
     - A demotion waits for every write that has looked its page up, and it
       asks again until none is left, so writes that look the page up after
       the lock hold it back as well, although the first of them has already
       set the abort flag. Under a steady run of overlapping writes to the
       page the demotion keeps its lock entry and background job until
       ``JOB_TIMEOUT`` (4,096 cycles at reset) and then ends aborted, the
       same outcome as an early end. Ending the drain once the abort flag is
       set would free them sooner. Found by reading the RTL, and no test
       measures it. In ``migration_write_traffic`` on seeds 1 to 24 (seeds 5
       to 24 run by hand, outside the test list) the longest write waited
       14,824 cycles against the test's bound of 20,000, with up to 187
       demotions aborted, and how much of that wait the drain adds was not
       measured.
   * - Dry page table
     - The sweep remembers at most 16 dry pages. Beyond that, the pages
       left out are compressed again on every turn that reaches them and
       keep the background jobs from the pages of other classes. The table
       has been exercised by ``top_empty_ring_storm`` and the dry page tests
       of the design review with 128 pages.
   * - Compressor drops
     - The match finder drops hits while it trails the scan, which costs
       compression on dense pages. It also takes no more matches once the
       rest of the page as literals could only just be packed in time, which
       turns a page with a long incompressible stretch late in the page into
       an incompressible one (a page of 3,500 random bytes followed by a
       repeating tail, which ``LZ4_compress_default`` fits in 3,547 bytes,
       for example). Over the corpus 21 pages that ``LZ4_compress_default``
       fits in 7 sectors stay NEAR as incompressible, none of them because of
       the literal deadline (``make test``, ``comp_ratio``). Streaming the
       literals of an open run into the output with its header patched later
       would avoid this, but needs the CRC to be advanced over the run's
       length when the header is known.
   * - Shared far slot handed out again
     - When two FAR entries name one slot and a demotion is given the slot
       between the two promotions' frees, the second free passes the
       allocator's checks, because the slot's bitmap bit is set again. The
       slot is then free while a page owns it. The second promotion must read
       the stream before the demotion overwrites it, or its CRC fails and it
       frees nothing. The allocator cannot tell such a free from a correct
       one. No test reaches it.
   * - Top-level fuzzing
     - ``top_corrupt_mixed`` runs the read-side faults of
       ``top_corrupt_random`` and the write-response errors of
       ``top_corrupt_write_resp`` in one run on three seeds, and ``make soak``
       runs it beside ``top_corrupt_random``. A failed frame write can poison
       a read without a quarantine, so in the mixed run the read side's pages
       no longer require every access after a first error to fail (only the
       persistent far faults do), and migration ``ErrNearSlverr`` reports of
       the two families are counted together. Write-backs fail at most three
       times in a row, and the table region that fails for good is left to
       ``top_meta_wb_slverr``. ``make soak`` has not been run with the mixed
       test yet.
   * - Job with two faults
     - A promotion that reads a damaged far beat and then has a frame write
       fail reports the stream error and ``ErrRetired``, but no
       ``ErrNearSlverr``. Before the rule below was added, seed 3 of
       ``top_corrupt_mixed`` came out two reports short, and the case we
       traced was page 0x10f (far bit flip and frame SLVERR five cycles
       apart). The specification does not say which error
       such a job reports, so the mixed run leaves alone the frame writes of
       a job slot for ``JOB_TIMEOUT`` cycles after it read a damaged beat (5
       to 8 writes a seed), and this case is not checked.
   * - Far-page latency margin
     - Over the whole corpus the last line of an ``LZ4_compress_default``
       page returns its first beat at most 410 cycles after AR with a
       metadata miss (median 408) and 342 with a hit, against 420 (``make
       test``, ``top_perf_far_latency``). The slowest miss spends 67 cycles
       to the fill, 8 to the far AR, 61 to the first far beat, 272 from there
       to the frame write of line 63 and 2 to R, so the margin is 10 cycles.
       Other pages miss the target (see the missed targets above). The
       corpus is read from the files of the build host, so these maxima move
       with its file set.
   * - Decoder worst case
     - The slowest legal streams (zero-literal four-byte matches at offsets
       1 to 15, and at offset 1 throughout) end 356 cycles after their first
       beat in the decoder bench, within the 990 cycles the decoder keeps of
       the 1,200-cycle bound (``make test``, ``decomp_worst``). The parser's
       three sequences a cycle set that pace, and the executor's fourth
       sequence does not help it. Read at the top level with a metadata miss
       at 60 cycles of near and far latency, the last line of either stream
       returns 493 cycles after AR (``top_worst_streams``).
   * - Bandwidth cap check
     - Job starts and ends cannot be seen at the ports, so at a write of
       ``BW_BURST`` under traffic the model of ``top_bw_cap_change`` keeps the
       largest floor that the open jobs could still hold, and it can then
       hold more than the design. On seed 1, 9 of the 11 depth writes cut
       the level exactly and 2 were taken at that floor, up to 6,496 bytes
       above the smallest one, and on seeds 2 and 3 all 11 were exact
       (``make test``, ``top_bw_cap_change`` and its ``_s2`` and ``_s3``
       runs). The bounds on a job's life
       (admitted at most three ``JOB_TIMEOUT`` periods before its last burst,
       ended at most one after its first) follow from the watchdog but are not
       stated in the specification.
   * - Zero offsets
     - The decoder rejects a zero offset, which liblz4 1.10 accepts. This is
       the only disagreement seen in fuzzing: 66 of 172,479 streams with a
       matching CRC in the full run (``make fuzz``), 99.962% agreement.
   * - Retry backstop
     - The tracker's waiters share one backstop timer and re-issue between
       one and two ``RETRY_BACKSTOP`` periods after they start waiting.
   * - Host error reports
     - The host port queues its error reports per kind and sends one a
       cycle to the log. Each queue holds one report per tracker of its kind
       (64 for near read errors, 32 each for near write errors and capacity
       faults), and the assertion ``ErrorReportKept`` fires if a report
       meets a full queue. A full queue would still drop the report without
       counting it in ``LOG_OVERFLOW``, because the near R and B channels
       cannot be held back. That needs more failed transactions of one kind
       in a burst than there are trackers, which no test reaches. With the
       former 4-deep queues, ``top_host_errors_back_to_back`` lost two write
       reports once the arbiter and lookup fixes of rows R7-1 and R7-2
       moved its timing. The deeper queues are in the netlists of the
       current ``make synth`` runs.
   * - Host write buffer area
     - The write buffer (64 lines of data and strobes, 36,864 bits) sits
       on nine ``fakeregfile_64x64`` macros through the masked RAM wrapper,
       and ``host_ram`` checks that tiling against a reference array in
       simulation. ``make synth MTC_UNIT=mtc_host`` places 25 such macros,
       nine for this buffer and sixteen for the two read banks. The buffer's
       own area and timing have not been read out of that run.
   * - Stale read lookups
     - A read that has heard the fill wake-up starting its own demand job
       drops a lookup it sent before (design review row R8-6). No top-level
       test reaches that case, and the host unit bench's random run drops
       none, so the read side is checked only by the tracker's assertion
       ``AbortedOnlyStale`` and by five dropped reads of ``meta_random_2``.
       The ``host`` proof leaves out fill-job wake-ups, so it covers the
       write side only.
   * - Frames for waiting writes
     - The flag that a host write waits for a frame reaches the migration
       jobs two cycles after the metadata unit answered ``RetryNoFrame``, so
       a frame freed in exactly that gap can still go to a read promotion,
       once per write. While a write waits, reads of FAR pages get three
       lock entries instead of four (about 380 cycles a read against 330 in
       ``top_full_near_write_far``), and a read held back waits for a job to
       end. The specification sets no bound on that wait and no test
       measures its worst case. The waiting write itself waits about one
       sweep turn (about 11,000 cycles there), and a
       demotion whose far class is full frees no frame, so the write can
       still time out then. No test reaches that case.
   * - Decoder budget in the design review
     - The review of the four-sequence planner reasons that four merged
       sequences fill a 16-byte beat, so no page needs more than 256 planner
       beats. A beat that starts with the tail of one sequence and then takes
       three four-byte matches carries fewer than 16 bytes, so that figure
       is not a bound. The 1,200-cycle bound for any stream is kept by the
       tests (``top_far_malformed``, ``decomp_worst``, ``top_worst_streams``),
       not by that argument.
   * - Review of the latest changes
     - Rows R4-1 to R4-9 and R5-1 to R5-12 of the design review cover the flag
       register files, the decoder start withdraw, the cap's reservation, the
       four-sequence planner, the second demotion and the dry page table. Rows
       R6-1 to R6-11 cover the per-word clear and scan copy of the flags with
       the metadata timing changes, the compressor's literal deadline and late
       abort, the fixes of rows R4-1, R4-2, R4-9, R5-9, R5-10 and R5-12, the
       host port's registered configuration and late hazard release, and the
       settled prefetch level. They found one fault, in the planned reset order
       (R6-7), which is fixed by the save guard. The review did not test the cycle in which a ``CTRL`` write
       reaches the host port, because the specification does not give it.
       Rows R7-1 and R7-2 come from the review of the host port's
       registered replays and forwarded lines and its staged line compare,
       the near-port arbiter's registered grants, the slot-back count of the
       dry page table, the save guard and the turn order of zero fills. It
       found two faults, both fixed. A fresh host read cut in on a near AR
       grant parked on metadata (R7-1), and with a slow near tier a forwarded
       line reached a read tracker that had not taken its job (R7-2). Rows
       R8-1 to R8-8 come from a run of the whole block at both sizes with the
       layout constraints. They found six RTL faults and two faults of the
       constraints, all fixed. Rows R9-1
       to R9-6 come from a check of the three ports against the handshake
       dependencies of AXI and the Ordering section, with memories that wait
       for WVALID before AWREADY and a host that holds its readys low. They
       found five faults, all fixed, and the stage wait of row R9-6, which
       the Interface specification states (Ordering). Rows R10-1 to R10-4
       come from the review of write lookups after the W beats. R10-2 is met
       by a software rule (Registers, Planned reset). Only the reduced-size
       tests ``top_small_planned_reset_traffic_*`` run that rule whole with
       host requests in flight.
   * - Allocator slot proof run time
     - The slot rule and the invariant on the watched slot's holders are
       proved unbounded by k-induction over 1 step with smtbmc bitwuzla, in
       four runs at a prefetch depth of 4. In a ``.ci/run`` on a clean clone,
       three proofs at a time beside the test builds, ``alloc``
       took 792 s, ``alloc_slot_bit`` 433 s, ``alloc_slot_mixed`` 342 s and
       ``alloc_slot_prefetch`` 90 s. At the shipped depth of 32 they took
       261 to 1,135 s of CPU, so the proofs now show the rule for a queue of
       4 entries per class, and only simulation covers the depth of 32.
   * - Allocator proof contract
     - The slot proofs give slots only to the watched class, so they do
       not show that the bitmaps of two classes never share a line. They
       also assume that ring and save-area writes never land in the bitmap.
       A restore loads the ring pointers unchecked, and software must give a
       consistent set, so with a damaged save area a ring write could land
       anywhere in the near tier, the bitmap included. A client that frees a
       slot it does not hold can still have it handed out twice (see the
       shared far slot above), which is why the proofs assume that only the
       holder frees the watched slot.
   * - Host port proof depth
     - The ``host`` proof runs at 4 read and 4 write trackers with 4 line
       slots each and is bounded at 13 cycles (abc bmc3, 85 s in the
       ``.ci/run`` on a clean clone). That is enough for two
       transactions of one ID, or a write and a read of one line, to meet.
       Whether retried lookups or late near bursts fit in 13 cycles has not
       been checked with covers, and the proof does not see more than four
       trackers of a kind busy at once. Simulation checks the same
       properties at full size in every test.
   * - Reduced configuration
     - The block takes only the package's job count (``Jobs`` = 4), because
       the metadata unit sizes its job slots and lock table from the package.
       ``mtc_migrate`` alone takes 2 or 4. The allocator unit bench expects
       the full prefetch depth and fails 20 checks when built by hand at a
       depth of 4, so the allocator runs at that depth only in the proofs and
       in ``top_small_tier_round_trip``. At a cache of fewer than 1,024 sets
       the host port still matches a set wake-up against page bits 9:0, so
       a lookup told to retry on a busy set waits for the backstop timer
       instead of the wake-up. That is slower but loses nothing. The units
       are synthesized and laid out at the reduced sizes one at a time
       (README, Layout), and the reduced block has not been synthesized
       whole.
   * - Lock table proof contract
     - The ``meta_lock`` proof assumes that stage 1 takes a lock only for a
       page its lookup found unlocked. For a fill this rests on the rule that
       a locked page stays resident, which only simulation checks
       (``LockedResident``, ``FillNeverHits``).
   * - Job bound contract
     - The ``migrate_job`` proof assumes that every datapath step and the
       frame writes finish within four cycles, so it shows that the
       sequencer never stalls or loops, not that the datapath ends. The
       decoder's own bound is measured by the decoder tests.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr``
     - ``make pnr`` lays out every unit at the reduced sizes and does not
       pass, and it has not been run whole. Each unit was run alone with
       the same recipe (README, Layout). ``mtc_rst_sync``, ``mtc_near_arb``
       and the reduced ``mtc_ctrl`` are routed with no router violation and
       meet setup, hold, recovery and removal at both corners (worst hold
       +15.7 ps at BC in ``mtc_ctrl``, which counted its port delays from
       the register used before the reference change). The reduced
       ``mtc_host`` from the current RTL failed global routing with 149
       overflows between its write line macros at 2 um halos and was not run
       again after the halos grew to 5 um. The reduced ``mtc_meta`` meets
       setup (+5.1 ps) and hold (+19.3 ps) after CTS, but its detailed
       routing had taken 17.5 GB at 30% of the first pass and was stopped.
       The full-size ``mtc_migrate`` misses after CTS by -0.1 ps of setup
       and -22.0 ps of hold (four bits of its ``meta_req_o`` register), and
       the full-size ``mtc_comp`` by -9.9 ps of setup and -107.6 ps of hold
       at the page buffer's register files, whose 50 ps hold time the
       repair could not cover on the write data. ``mtc_alloc`` fails setup
       before placement, and ``mtc_decomp`` (198,180 cells, no size
       parameter) has not been placed. The decoder, the compressor and
       ``mtc_migrate`` need more router memory than this machine's 24 GB at
       the rate measured on the other units, so they need a layout split
       below the unit.
   * - Gate-level simulation (``make gates``)
     - ``make gates`` passed on the whole-block netlist of the current RTL
       (868,702 cells). The reset check passed in Icarus, failed with the
       reset pin held at X as it must, and the host test passed in Verilator
       (396 checks in 374 cycles). The planted NAND fault was run on a copy
       of the previous netlist (870,462 cells) only, where it failed the host
       test as it must (6 errors in 396 checks). The unit reset checks passed on the current
       netlists of ``mtc_near_arb`` and ``mtc_host`` and on earlier netlists
       of ``mtc_ctrl``, ``mtc_migrate`` and ``mtc_alloc`` (``make gates
       MTC_UNIT=...``), and failed on each with the reset pin held at X, as
       they must.
