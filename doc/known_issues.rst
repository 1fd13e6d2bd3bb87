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
   * - Serve jobs
     - A read served from the decompress buffer with no free frame took at
       most 598 cycles (``make test``, ``top_perf_far_latency``). No target
       is set for it.
   * - Far-page latency on dense pages (``top_perf_far_latency_dense``)
     - The last line of the densest ELF pages (520 to 725 sequences) returns
       its first beat 429 cycles after AR with a metadata miss, against 420
       (``make test``). Over the ordinary corpus pages the maximum is 413 to
       414 (``top_perf_far_latency``). This is the second design of the
       decoder measured against the target (the first reached 437 on the
       ordinary pages). Planning four sequences a beat, as the design review
       proposes, has not been built.
   * - Cover points
     - ``make coverage`` reaches 98.6% of the RTL's lines and 98.2% of its
       branches over the whole test list, above the 90% target, with no
       exclusion. Of the 134 cover bins of ``dv/cover/mtc_cover.sv``, 126
       are hit. Not hit at the top level: a write with AWLEN 255
       (``c_awlen_255``), the decoder ending on ``ErrFmtShort`` or
       ``ErrFmtLengthField`` (``cg_errors.cp_decoded`` bins 7 and 9) and the
       same two codes in the log (``cp_logged`` bins 12 and 22), a host
       lookup answered as failed (``c_meta_failed``), a migration request
       told to retry on a lock (``cg_retry.cp_migrate.locked``) and the
       empty-ring event (``c_empty_ring``), which only
       ``top_empty_ring_storm`` raises and a failing test writes no coverage
       data. The bins count in order of the values they list.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_empty_ring_storm``
     - Classes 1 and 2 are given 3 and 4 slots, and the test expects every
       slot in use by the end of its quiet phase. With the compressor that
       keeps the scan rate, class 2 ends with 2 of its 4 slots on seed 1
       (and fails likewise on seeds 3 and 4, passes on 2 and 5), because
       after the hand wraps the sweep keeps choosing class-1 pages, whose
       ring is dry, and each of those costs a compression before it aborts.
       No slot is lost: a 120,000-cycle quiet phase brings class 2 to 3
       slots. The specification sets no rule on how the sweep shares its
       turns between classes, so either such a rule is added or the test's
       expectation changes.
   * - ``top_demote_far_stall``
     - The far tier holds AWREADY low for 3,000 cycles from the first
       demotion's frame read, with 15 compressible pages NEAR below the low
       watermark. No second demotion starts its frame read until the first
       stream's last far B, and demotions run one at a time also without the
       stall (a frame read about every 700 to 850 cycles). A slow far port
       therefore holds the compressor, although a finished stream should wait
       in its output half while the next page packs into the other (see the
       compressor section of the architecture notes). Every job ends within
       ``JOB_TIMEOUT`` and all data is correct. The page time seen at the
       ports, from the first frame line to the stream's first far AWVALID, is
       596 cycles median and 641 at most.
   * - ``top_perf_far_latency_dense``
     - The 16 distinct ELF pages with the most sequences among 1,024 (520 to
       725 sequences, 2,119 to 3,238 stream bytes, against a median of 286
       sequences) are read at line 63 with 60 cycles of near and far latency.
       With a metadata miss the first beat comes 429 cycles after AR (page
       516, median 409) against 420. The slowest read spends 66 cycles to the
       fill, 8 to the far AR, 61 to the first far beat, 292 from there to the
       frame write of line 63 and 2 to R (design review row R3-1). With a hit
       the worst is 362.
   * - ``comp_synthetic_rate``
     - Literals are packed only once the match that ends their run has been
       found, at 16 bytes a cycle, so a long literal run that ends late in
       the page is still being packed after the scan. Pages of 3,500 to 3,552
       random bytes before a repeating tail take up to 689 cycles against the
       bound of 568. Every corpus page meets the bound (``make test``,
       ``comp_ratio``: worst 564 cycles alone, 562 back to back).

Failing timing paths
--------------------

Setup slack at the slow corner before placement, 2,500 ps, from ``make
synth MTC_UNIT=...``. Unit ports carry the block's 40% port budget. The
decoder's paths are under decoder timing in the open weaknesses.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Reason
   * - ``mtc_comp``, ``u_pagebuf.page_half_o`` to the page buffer read
       addresses and enables and to ``u_match.source_q``, ``issue_src_q``
       and ``cmp_offset_q``, -151 to -55 ps
     - The page half flop selects the bank of every match read and its
       source in the same cycle as the address arithmetic, with a fan-out
       of 48 macro address pins.
   * - ``mtc_near_arb``, ``src_req_i`` to ``near_req_o``, -50 ps, and to
       ``src_rsp_o``, -20 ps. After CTS in ``make pnr
       MTC_UNIT=mtc_near_arb``, -345 ps from a source's request valid
       (``src_req_i[2680]``) to ``near_req_o[308]``, 706 failing endpoints
     - The arbiter selects the request combinationally from its inputs to
       the near-tier port, so the path is input to output. In the layout it
       takes 795 ps against the 450 ps the port budgets leave, part of it in
       wires to pins spread over a 186 um die. The timing repair cannot fix
       it. A register stage on the request side, or a grant registered one
       cycle ahead, is needed in the RTL.

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Allocator timing margin
     - The allocator meets 2,500 ps before placement with 7.5 ps to spare
       (``make synth MTC_UNIT=mtc_alloc``). The worst path runs from the
       refill class register of ``u_refill`` to ``req_ready_o``, and about
       1,000 ps of it is the buffer tree on that register, which feeds every
       per-class compare. Placement can take the margin away, in which case
       the request side needs its own copy of the refill class register.
   * - Migration timing
     - ``mtc_migrate`` with the bandwidth cap's reservation at the sweep
       meets 2,500 ps with 313 ps to spare before placement (``make synth
       MTC_UNIT=mtc_migrate``). The worst path runs from ``comp_beat_i`` to
       ``comp_beat_ready_o``, which is input to output. The unit has not
       been laid out.
   * - Compressor drops
     - The match finder drops hits while it trails the scan, which costs
       compression on dense pages. Over the corpus 24 pages that
       ``LZ4_compress_default`` fits in 7 sectors stay NEAR as incompressible
       (``make test``, ``comp_ratio``).
   * - Compressor timing
     - The ``mtc_comp`` row of the synthesis table in the README is from the
       compressor before the rate changes (60 macros). The changed unit, with
       its doubled output buffer (64 macros), has not been through ``make
       synth``. A quick run outside the make targets (Yosys and ABC at the
       slow corner, global placement and ``repair_design`` in OpenROAD, which
       buffers high-fanout nets in long chains and does not repair timing)
       reports up to 3.7 ns of negative slack, every worst path ending at the
       read address of the match finder's page buffer port. It includes
       1.5 ns on the loop from the page buffer read data through the compare
       and the chain pick to the next read address. These figures are
       pessimistic, but that loop is the path to check first.
   * - Frame ownership check
     - The migration engine's ``FrameHeldOnce`` check counts the frame that a
       demotion reads from its NEAR entry, which comes from the table. Two
       NEAR entries that name one frame would fire it while two demotions of
       them run, although the allocator is meant to log the second free of
       the frame as ``ALLOC_DOUBLE_FREE``. It should be restated like
       ``SlotHeldOnce``, which covers only slots the allocator handed out. No
       test damages NEAR entries this way.
   * - Shared far slot handed out again
     - When two FAR entries name one slot and a demotion is given the slot
       between the two promotions' frees, the second free passes the
       allocator's checks, because the slot's bitmap bit is set again. The
       slot is then free while a page owns it. The second promotion must read
       the stream before the demotion overwrites it, or its CRC fails and it
       frees nothing. The allocator cannot tell such a free from a correct
       one. No test reaches it.
   * - Top-level fuzzing
     - ``top_corrupt_random`` mixes entry, fill, far-beat and near-read
       corruption with host traffic and the sweep on four seeds, and
       ``make soak`` runs it longer. It injects no SLVERR on write responses
       of either tier, because the model cannot yet follow the lines of a
       multi-line write that did land.
   * - Host near SLVERR reports
     - The specification does not say whether a host read with several
       failed lines gives one ``ErrHostNearSlverr`` report or one per line.
       The design gives one per read (6 reports for 10 failed lines on seed
       2 of ``top_corrupt_random``), and the test accepts anything from one
       per read to one per failed line.
   * - Far-page latency margin
     - The last line of an ``LZ4_compress_default`` page returns its first
       beat at most 414 cycles after AR with a metadata miss (median 409)
       and 344 with a hit, against 420. The miss spends 66 cycles to the
       fill, 8 to the far AR, 61 to the first far beat, up to 277 decoding
       and 2 to R (``make test``, ``top_perf_far_latency``). The same test
       run with 23 pages of each class instead of 16 (``+pages=23``) reaches
       416, so the margin is a few cycles. The decoder needs 256 cycles at 16
       bytes a cycle, and took at most 275 from the first beat to the last
       line over 509 corpus pages (``decomp_latency``). The corpus is read
       from the files of the build host, so these maxima move by a cycle or
       two with its file set. The timing changes to the parser and the
       sequence queue add no cycle, and the decoder bench reports the same
       latencies with and without them.
   * - Decoder worst case
     - The slowest legal streams (zero-literal four-byte matches at offsets
       1 to 15, and at offset 1 throughout) end 355 cycles after their first
       beat in the decoder bench, within the 990 cycles the decoder keeps of
       the 1,200-cycle bound (``make test``, ``decomp_worst``). Read at the
       top level with a metadata miss at 60 cycles of near and far latency,
       the last line of either stream returns 490 cycles after AR
       (``top_worst_streams``).
   * - Decoder timing
     - The decoder was synthesized with the stock flow and its netlist timed
       register to register with OpenSTA at the ASAP7 RVT slow corner before
       placement, at 2,500 ps with an ideal clock. With the sequence queue's
       head window in flops, every such path of the decoder passes (``make
       synth MTC_UNIT=mtc_decomp``, 168,795 cells). The executor's plan stage,
       which missed by 384 ps through the queue's read-pointer mux, has 381 ps
       of slack, and the worst path left is the stream CRC at 351 ps. That
       run still had the parser without its length register, so the target's
       own report failed 203 endpoints on paths from the ``setup_i`` port
       (40% of the period as input delay) through the stored length into the
       parser, by up to 535 ps. The parser with the length register and the
       rotated window (``make synth MTC_UNIT=mtc_decomp_parser``) passes every
       register-to-register path with 522 ps of slack, and its report fails
       only ``ip_q`` to the ``read_o`` port, by 87 ps under the unit's port
       delay. In the decoder that output feeds the stream buffer's read. The
       whole decoder has not yet been timed with this parser.
   * - Bandwidth cap check
     - ``top_bw_cap_change`` checks the bucket of the migration engine section
       at every refill phase, but with a refill that never lowers the level
       and without the cut that a write of ``BW_BURST`` makes, so it accepts
       somewhat more than the rule allows. It checks the 1,024-cycle form only
       in windows with both registers unchanged and the bucket surely within
       ``BW_BURST`` (832 windows on seed 1).
   * - Zero offsets
     - The decoder rejects a zero offset, which liblz4 1.10 accepts. This is
       the only disagreement seen in fuzzing: 66 of 172,479 streams with a
       matching CRC in the full run (``make fuzz``), 99.962% agreement.
   * - Retry backstop
     - The tracker's waiters share one backstop timer and re-issue between
       one and two ``RETRY_BACKSTOP`` periods after they start waiting.
   * - Host write buffer area
     - The write buffer (64 lines of data and strobes, 36,864 bits) sits
       on nine ``fakeregfile_64x64`` macros through the masked RAM wrapper,
       and ``host_ram`` checks that tiling against a reference array in
       simulation. Its area and timing in the flow have not been measured.
   * - Tracker and metadata timing
     - The tracker compares a new AR or AW with every tracker in its
       handshake cycle and keeps the result with the staged request, so the
       allocation cycle no longer carries the hazard compares. The same-ID
       predecessor search, the oldest-first picks and the lookup request into
       metadata stage 0 still share that cycle, and metadata stage 1 (tag
       compare, flag and lock lookups, MSHR and victim matches and the
       decision) is not pipelined further. A metadata hit already uses all 6
       cycles the target allows (``top_perf_hit_latency``), so a stage added
       on the hit path would miss it. Neither unit has a timing figure yet.
   * - Metadata flag arrays
     - The referenced, incompressible and PLRU bits of the 1,024 cache sets
       are in a 1,024 by 11 register file (eight ``fakeregfile_128x64``
       macros), read in stage 0 with a bypass of the stage 1 write. Hit
       latency and throughput did not change (6 cycles in
       ``top_perf_hit_latency``, 0.928 lines per cycle in
       ``top_perf_near_throughput``). Valid and dirty are still 8,192 flops,
       because table init clears them in one cycle and the flush scan reads
       them beside the pipeline, and they are read through two 1,024-way
       multiplexers. The netlist that ``make synth MTC_UNIT=mtc_meta`` hands
       to technology mapping has 119,770 gates, and mapping had still not
       finished after 61 minutes (38 minutes of CPU time) on a loaded
       machine. Moving valid and dirty to RAM
       as well would need a walk in place of the clear and a read port for
       the scan.
   * - Review of the latest changes
     - The metadata flags in a register file with their stage 0 bypass, the
       decoder start withdraw on preemption, and the cap's reservation at the
       sweep with frame writes in the near-port round robin came after the
       last independent review and have not been reviewed in the same way.
   * - Repeated tracker code
     - The read and write trackers declare the same staging struct and decode
       their bursts the same way (``mtc_host_read.sv`` and
       ``mtc_host_write.sv``). The struct belongs in the package and has not
       been moved yet.
   * - Allocator proof
     - No proof covers the rule that a slot is handed out at most once
       between frees. The rule rests on the allocation bitmap in the near
       tier, so a harness needs a near-memory model that keeps the watched
       slot's bitmap bit through reads, byte writes and ring traffic, and a
       hand-out, a free and a second hand-out take more cycles than a bounded
       proof of the whole allocator reaches. Simulation checks the rule with
       the ``NoSecondHandOut`` assertion.
   * - Host port proof depth
     - The host units take their tracker and slot counts from the package,
       so the ``host`` proof runs at full size and reaches only 8 cycles
       (about 5 minutes). That is enough for two transactions of one ID, or a
       write and a read of one line, to meet, but not for retried lookups or
       late near bursts. Simulation checks the same properties in every test.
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
       ``mtc_near_arb`` (on a 186 um die sized for its 6,192 port bits) and
       ``mtc_ctrl`` were placed and clock-tree synthesized and both stopped in
       global routing, ``mtc_near_arb`` in a timing repair that made no
       progress (see the failing timing paths) and ``mtc_ctrl`` because its
       routing could not finish in the time left on a shared machine. After
       CTS ``mtc_ctrl`` met setup by 134 ps at WC and hold at BC. No unit has
       been routed to the end, so there is no router DRC figure and no slack
       after routing. ``mtc_migrate``, ``mtc_alloc``, ``mtc_comp``,
       ``mtc_decomp``, ``mtc_host`` and ``mtc_meta`` have not been laid out,
       because each needs more than an hour to route on the build machine,
       and no reduced-size build has been made.
   * - ``make synth`` on ``mtc_top``
     - A run on the design as it stood before the changes listed here
       (785,286 gates going into mapping) was stopped by a three-hour limit
       in technology mapping, so there is no timing figure for the whole
       block. Unit runs of ``mtc_meta``
       (still in mapping after an hour, also with its flags in a register
       file) and ``mtc_host`` did not finish either.
   * - Gate-level simulation (``make gates``)
     - A hierarchical synthesis of the whole block gave a netlist of 870,525
       cells. Icarus took about 17 minutes to compile and load it. With the
       reset pin held at X its control outputs were unknown in every cycle,
       as they must be. The host test on it had reported no failure but had
       not reached the end of the cold start after 50 minutes and was
       stopped, so the whole-block gate-level test has not passed yet. The reset check
       passed on the unit netlists of ``mtc_near_arb``, ``mtc_ctrl``,
       ``mtc_migrate`` and ``mtc_alloc`` (``make gates MTC_UNIT=...``), and
       failed on each with the reset pin held at X, as it must.
