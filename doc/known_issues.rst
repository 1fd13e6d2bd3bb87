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
     - A full ``.ci/run`` on a clean clone took 66 minutes (3,947 s, 168
       minutes of user CPU) on the 8-core machine while it also ran two
       layouts, the gate-level Verilator build of the whole block and three
       other top-level bench builds (load average about 13), against the
       half hour CI aims at. Lint, elab, test and formal took 1,492 s, and
       coverage and mutants side by side the other 2,455 s. The proofs now
       run at small sizes and the longest took 792 s (``alloc``). The bench
       builds go through ``ccache``, so a mutant rebuilds only what its fault
       changes, and coverage no longer builds the reduced-size bench. The
       run was on the revision before the host and arbiter fixes and
       reported mutant 12 as a survivor, which is now caught by
       ``decomp_worst``. ``.ci/run`` has not been timed on an idle machine,
       so whether it meets the half hour there is not known. The best figure
       so far is 45 minutes, for an earlier revision on a machine that ran
       one layout beside it.
   * - Serve jobs
     - A read served from the decompress buffer with no free frame took at
       most 600 cycles (``make test``, ``top_perf_far_latency``). No target
       is set for it.
   * - Cover points
     - ``make coverage`` reaches 99.0% of the RTL's lines and 98.6% of its
       branches over the whole test list, above the 90% target, with no
       exclusion, and 130 of the 134 cover bins of ``dv/cover/mtc_cover.sv``.
       The cover points count only once the first reset has been released.
       That run hit ``ErrFmtInputOver`` only through mutated corpus pages, so
       on a host whose corpus did not raise it the count was 128. The crafted
       streams of ``top_decoder_errors`` now raise it on every host. The four
       bins not hit in that run have since been removed.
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

Failing timing paths
--------------------

Setup slack at the slow corner before placement, 2,500 ps, from ``make
synth`` of the whole block (844,431 cells, 2 hours 32 minutes on a loaded
machine) on the RTL from before the size parameters, the allocator and
metadata splits and the fixes listed in the design review's last round.
Only one endpoint fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Reason
   * - ``mtc_top``, ``u_rst_sync.sync_q[1]`` to ``sync_q[2]``, -2,261.5 ps
     - Yosys merged the early reset flop with the chain stage that samples
       the same signal, so the whole early reset net of the host port hung
       on ``sync_q[1]`` again, an unbuffered net until placement. The early
       flop now only sets, which a Yosys run of the synchronizer alone keeps
       as its own flop, where the earlier form was merged. The whole block
       has not been synthesized since. The two host paths that failed in
       the run before (write tracker to the metadata way RAM address, and
       the AR size into the staged hazard set) now have +162.1 ps and
       +145.3 ps.

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Allocator timing margin
     - The allocator meets 2,500 ps before placement with 6.5 ps to spare
       when its module boundaries are kept
       (``make synth MTC_UNIT=mtc_alloc SYNTH_HIERARCHICAL=1``). The worst
       path is the combinational one from ``req_i`` to ``req_ready_o``,
       which has the 450 ps budget of a port-to-port path. The refill picks
       from the prefetch level without its own reservation, and no path goes
       from the refill class register through the reserved count and the
       level back into the entry port. The path from that register to
       ``req_ready_o`` has 370.7 ps to spare in the same run, and the request
       side needs no copy of it. Placement can still take the margin of the
       request path. The block-level run with kept boundaries has not been
       repeated since this change.
   * - Migration timing
     - ``mtc_migrate`` meets 2,500 ps with 281 ps to spare before placement
       (``make synth MTC_UNIT=mtc_migrate``), with the cap's reservation at
       the sweep, two demotions on the compressor and the sweep's dry page
       table. The worst path runs from the ``comp_beat_i`` port through the
       far write FIFO to ``comp_beat_ready_o``, an input-to-output path under
       the unit's 40% port budget. Its slack was 307, 313, 281 and 303 ps in
       four runs while only the sweep and the compressor grant changed, so
       the mapping moves it by some 30 ps. In the last run the sweep's worst
       path (``meta_rsp_i`` to its missed-page slots) had 677 ps and the dry
       page table 697 ps. The unit has not been placed.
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
   * - Compressor timing
     - Every path of ``make synth MTC_UNIT=mtc_comp`` meets 2,500 ps before
       placement, the worst with 538.5 ps to spare, from the finder's
       ``cur_q`` to the page buffer read address (125,038 cells, 64
       ``fakeregfile_128x64``). The ``flush_i`` paths to the finder's read
       address failed by up to 68 ps, and by 180.4 ps in a run with only the
       abort taken off the port, because the flush also gated the finder's
       start. The finder now sees a flush only through the registered halt,
       and the worst ``flush_i`` path has 674.5 ps. In an earlier run
       the loop from the page buffer read data through the compare and the
       chain pick to the next read address arrived at 1,558 ps (842 ps of
       slack, from an OpenSTA query on that netlist), and the worst register
       path had 691 ps. It was not queried on the new netlist. A quick run
       outside the make targets with global placement, on the compressor
       before these changes, had put that loop 1.5 ns short. The unit has not
       been placed since, so that loop is the path to check first after
       placement.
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
   * - Decoder timing
     - The decoder with four sequences a beat meets 2,500 ps at the ASAP7
       RVT slow corner before placement, with 390 ps to spare and no failing
       endpoint, ports included (``make synth MTC_UNIT=mtc_decomp``, 190,499
       cells). The worst path is the stream CRC fold. The executor's plan
       loop into the queue's head window has 442 ps. The setup and start
       ports no longer reach the executor, and the parser's read of the
       stream buffer has at least 749 ps. The parser alone (``make synth
       MTC_UNIT=mtc_decomp_parser``, 28,809 cells) has no failing endpoint
       either. Its fetch compares now read their own copy of the read word,
       and its closest path is ``arrived_i`` to ``read_o``, port to port,
       with 37.5 ps under the two port budgets. These figures are before
       placement with an ideal clock, so the margin still has to carry the
       wires and buffers of the layout.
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
       moved its timing. The deeper queues have not been through
       ``make synth``.
   * - Host write buffer area
     - The write buffer (64 lines of data and strobes, 36,864 bits) sits
       on nine ``fakeregfile_64x64`` macros through the masked RAM wrapper,
       and ``host_ram`` checks that tiling against a reference array in
       simulation. ``make synth MTC_UNIT=mtc_host`` places 25 such macros,
       nine for this buffer and sixteen for the two read banks. The buffer's
       own area and timing have not been read out of that run.
   * - Tracker timing
     - A new AR or AW is compared by page with every tracker of the other
       kind in its handshake cycle, and its older transaction of the same
       ID is found there too. Both are kept with the staged request, whose
       registered line range is compared with the page matches in the
       allocation cycle. A read follows its predecessor only until that one
       starts its beats, because the beat builder sends one burst at a
       time. The oldest ready read and the replayed lookups are picked a
       cycle ahead, and the host port registers the replay once more before
       it sends it. Forwarded lines are registered before they are counted
       and written, and slot frees take effect a cycle late. A transaction
       whose last hazard finishes in its allocation cycle looks up at once,
       because the finished tracker drops its hazard flag in the cycle of
       its done pulse. ``make synth MTC_UNIT=mtc_host SYNTH_HIERARCHICAL=1``
       now meets 2,500 ps with no failing endpoint. Its worst path, with
       +69.9 ps, goes from the read tracker state to the R beat builder. The
       paths from ``fwd_i``, which failed by up to 239 ps before the
       forwarded line was registered, are no longer among the 2,000 worst
       endpoints, the last of which has +936.5 ps.
   * - Metadata timing
     - ``make synth MTC_UNIT=mtc_meta`` passes every path at 2,500 ps
       before placement, the worst with 141.5 ps to spare (``host_req_i``
       to the way RAM address pins). The port readys come from their own
       copy of the round-robin grant and have 248.5 ps or more. Before that
       copy, a request valid of one port failed to the ready of another by
       up to 43.6 ps. The worst path that starts at a register has
       383.4 ps (to the write enable of the flag register file). Stage 1 (tag compare, flag and lock
       lookups, MSHR and victim matches and the decision) is not pipelined,
       so the hit keeps its 6 cycles (``top_perf_hit_latency``). The paths that
       failed in the first run of that target were the table entry address
       (a ripple adder in stage 0 and in the write-back path), the fill
       range check (a 30-bit subtract ahead of the digit sums), the failed
       range merge after a final write-back B, and the layout adders fed
       from ``cfg_i``. That run, with the flags already in register files,
       measured 64,393 cells and a worst slack of -2,230 ps, and OpenSTA
       run by hand on its netlist found -1,286 ps register to register.
       Placement has not been run.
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
       line reached a read tracker that had not taken its job (R7-2). That review
       did not test host requests that are still in flight when ``ENABLE`` is
       cleared for a planned reset. Their lookups can still start demand jobs
       while ``ENABLE`` is clear.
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
       instead of the wake-up. That is slower but loses nothing. The reduced
       block elaborates for synthesis in Yosys with ``read_slang``, and has
       not been synthesized or laid out.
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
     - The block is far past 40,000 cells, so the layout is run unit by unit.
       ``mtc_near_arb`` (RTL before the fix of row R7-1, 6,609 cells, a
       93 um die with its pins on M4 to M7) was routed to the end with every
       net routed and no router violation. It met setup at WC (+33.3 ps)
       and BC, and hold at WC (+13.9 ps), but missed hold at BC by 0.8 ps,
       because the flow repaired hold with no margin. With 20 ps of hold
       margin the second attempt meets setup (+9.3 ps at WC) and hold
       (+16.4 ps at BC) with every net routed and no router violation. The
       arbiter has changed since by one term of its cut-in flag (row R7-1),
       which has not been laid out. The full-size ``mtc_comp`` met setup after CTS (+0.1 ps
       at WC after repair), but hold at BC failed on the write data pins of
       the page buffer's register files (-725 ps before repair, -238.9 ps
       after 991 hold buffers), and the buffers could not be legalized
       around the macros (DPL-0036), so CTS ended with an error and its
       chain loop has not been timed with wires. ``mtc_alloc``,
       ``mtc_host``, ``mtc_meta``, ``mtc_decomp``, ``mtc_migrate`` and
       ``mtc_ctrl`` have not been placed at full size, and no unit has been
       laid out at the reduced configuration, because each run takes one to
       several hours on the build machine and at most two run at once.
   * - Gate-level simulation (``make gates``)
     - ``make gates`` passed on the whole-block netlist of the README
       (844,431 cells), synthesized from the RTL before the size parameters
       and the last review fixes. The reset check passed in Icarus, failed
       with the reset pin held at X as it must, and the host test passed in
       Verilator (392 checks in 370 cycles). A copy of the rewritten netlist
       with the AND of bit 100 of the read data made a NAND failed the host
       test with 6 errors, as it must. The current RTL has
       not been synthesized, so neither check has run on a netlist of it.
       The unit reset checks passed on earlier netlists of
       ``mtc_near_arb``, ``mtc_ctrl``, ``mtc_migrate`` and ``mtc_alloc``
       (``make gates MTC_UNIT=...``) and failed on each with the reset pin
       held at X, as they must.
