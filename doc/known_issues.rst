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
       most 593 cycles (``make test``, ``top_perf_far_latency``). No target
       is set for it.
   * - Coverage
     - No coverage figure has been measured. ``make coverage`` exists, but
       the line-coverage build of the top-level bench did not finish
       compiling within 20 minutes, so CI does not run it yet and the 90%
       target is neither met nor shown to be missed.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_race_sweep_demand_s1`` to ``_s3``
     - Host reads of referenced FAR pages while the sweep promotes the same
       pages fire the ``StartStable`` assertions of the decoder and of the
       migration engine's stream control together, between 1,200 and 2,100
       cycles into the run. In the traced case (seed 1) all four far IDs had
       streams in flight. It happens on every seed tried, also with no host
       writes (``+write_percent=0``).
   * - ``top_alloc_shared_slot_back_to_back``
     - Two FAR entries name one far slot and are read one after the other. The
       second promotion starts while the first one's slot is still on its way
       back, and the ``SlotHeldOnce`` assertion of the migration engine fires
       instead of the allocator logging ``ErrAllocDoubleFree``. A damaged table
       is untrusted input, so this must end as a logged fault. With 3,000 idle
       cycles between the reads the double free is logged and dropped as
       specified (``top_alloc_ring_faults``).
   * - ``top_bw_cap_slow``, ``top_bw_cap_fast``
     - The tests count every near and far burst of a background job at its
       address handshake, and expect at most ``BW_BYTES`` plus ``BW_BURST``
       bytes in any 1,024 cycles. At 1,024 and 8,192 bytes a window held
       19,584 bytes (12,288 near, 7,296 far) against 9,216, and at 8,192 and
       8,192 it held 21,184 (12,288 near, 8,896 far) against 16,384. Each port
       alone stays within the bound. The interface specification does not say
       which bytes the cap counts or how background traffic is told apart at
       the ports, so either that rule is added or the design caps both ports
       together.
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
synth MTC_UNIT=...``. Unit ports carry the block's 40% port budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Reason
   * - ``mtc_alloc``, ``req_i`` to ``req_ready_o``, -739 ps
     - The ready output is combinational from the request through a chain
       of carry logic (a class comparison), so the input-to-output budget of
       450 ps is far exceeded.
   * - ``mtc_alloc``, ``cfg_i`` to ``free_ready_o``, -622 ps
     - Also combinational from input to output, through arithmetic on the
       layout registers.
   * - ``mtc_alloc``, ``cfg_i`` to ``ring_count_q``, ``head_q``, ``bump_q``,
       ``free_inbound_q`` and ``u_layout.ring_line_o``, -130 to -36 ps
     - Ring and bitmap addresses are computed from the layout registers in
       the same cycle as the pointer update. The layout registers only change
       while the block is disabled, so the sums could be registered.
   * - ``mtc_near_arb``, ``src_req_i`` to ``near_req_o``, -50 ps, and to
       ``src_rsp_o``, -20 ps
     - The arbiter selects the request combinationally from its inputs to
       the near-tier port, so the path is input to output.

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Allocator and migration timing
     - The allocator's answer sector, free-frame count and refill head, and
       the bandwidth cap's sums, were restructured for 2,500 ps by reading
       the logic. No timing run of these units has confirmed them.
   * - Slot ownership check
     - The migration engine's ``SlotHeldOnce`` check counts a promotion's
       old far slot as held until its unlock is sent, although the slot is
       freed a few steps earlier. A slot handed out again in between would
       fail the check without any fault. No run has shown it.
   * - Compressor drops
     - The match finder drops hits while it trails the scan, which costs
       compression on dense pages. Over the corpus 24 pages that
       ``LZ4_compress_default`` fits in 7 sectors stay NEAR as incompressible
       (``make test``, ``comp_ratio``).
   * - Compressor timing
     - A run of ``mtc_comp`` alone outside the make targets (Yosys and ABC at
       the slow corner, global placement and ``repair_design`` in OpenROAD,
       no timing repair) failed 2,500 ps by up to 3.7 ns. Every worst path
       runs from a window slot select of the match finder through the hit
       pick to the read address of the page buffer macros, with long buffer
       chains on the slot select. That run had a two-word priority pick. The
       pick now spans one word, which shortens the path, but this has not
       been timed again and the path must be pipelined or the slot select
       registered before sign-off.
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
     - The valid, dirty, referenced, incompressible and PLRU flags of the
       1,024 cache sets are 19,456 flops outside the RAM wrappers, read
       through 1,024-way multiplexers. They are 120,000 of the 198,000
       generic cells of ``mtc_meta`` before mapping, and technology mapping
       of the unit did not finish within an hour (``make synth
       MTC_UNIT=mtc_meta``). Keeping valid and dirty in flops for the
       single-cycle clear and the scan port, and reading the other flags from
       a register-file RAM in stage 0 with a bypass of the last write, would
       remove most of them.
   * - Formatting
     - Not every file has been run through Verible's formatter.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr``
     - The block is far past 40,000 cells, so the layout is run unit by unit.
       Only ``make pnr MTC_UNIT=mtc_near_arb`` was started. It stopped at pin
       placement, because the unit's 6,192 port bits need a die perimeter of
       594 um and 40% utilization gives 168 um. Its input-to-output path also
       fails setup before placement. No unit has been routed, so there is no
       setup, hold or DRC figure after layout.
   * - ``make synth`` on ``mtc_top``
     - The whole block had not finished technology mapping after more than
       an hour, so there is no timing figure for it. Unit runs of ``mtc_meta`` (timed out
       after an hour in mapping) and ``mtc_host`` did not finish either.
   * - Gate-level simulation (``make gates``)
     - Not run, because no netlist of the whole block exists.
