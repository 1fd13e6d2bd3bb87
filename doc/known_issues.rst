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
   * - Compressor rate
     - A page alone takes a median of 554 cycles from its first line to its
       result (maximum 950 on dense pages with about one match per cycle),
       against 512 at 8 input bytes per cycle. Back to back, about 640 cycles
       a page (``comp_ratio``).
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
   * - ``top_save_restore_live``
     - Flush, allocator save, reset and restore with live pages work (every
       page reads back, free frames match, demotions follow with no
       allocator fault), but the bitmap audit after the save finds the bit
       of class-0 slot 11 set for a slot no page owns. The cause is not yet
       known.
   * - ``top_zero_pages_bitmap``
     - The bench's bitmap audit after a flush expects a bit only for slots
       that pages own, while the allocator section now also sets the bits of
       slots waiting in the prefetch. The audit has to move after a save or
       learn the prefetch rule.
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
   * - Mutants not killed
     - Three rows of the mutant table (22, 27, 28) survive their tests.
       Each is a gap in a bench, described in ``dv/mutants_open.txt``. Two
       more are waived as equivalent in use and one is proved equivalent.
   * - Top-level fuzzing
     - Corruption at the top level is directed: 64 malformed stored streams
       (``top_far_malformed``), far-tier bit flips and SLVERR in flight
       (``top_far_bitflip``, ``top_far_slverr_last``) and damaged entries
       (``top_meta_*``). No random test yet mixes entry and beat corruption
       in flight with host traffic.
   * - Far-page latency margin
     - The last line of an ``LZ4_compress_default`` page returns its first
       beat at most 413 cycles after AR with a metadata miss (median 409)
       and 344 with a hit, against 420. The miss spends 66 cycles to the
       fill, 8 to the far AR, 61 to the first far beat, up to 276 decoding
       and 2 to R (``make test``, ``top_perf_far_latency``). The same test
       run with 23 pages of each class instead of 16 (``+pages=23``) reaches
       416, so the margin is a few cycles. The decoder needs 256 cycles at 16 bytes a
       cycle, and took at most 277 from the first beat to the last line over
       504 corpus pages (``decomp_latency``).
   * - Decoder worst case
     - The slowest legal streams (zero-literal four-byte matches at offsets
       1 to 15, and at offset 1 throughout) end 355 cycles after their first
       beat in the decoder bench, within the 990 cycles the decoder keeps of
       the 1,200-cycle bound (``make test``, ``decomp_worst``). The top-level
       figure with a metadata miss has not been measured yet.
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
       an hour, so there is no timing figure for it. Unit runs of ``mtc_meta``
       (still in mapping after an hour, also with its flags in a register
       file) and ``mtc_host`` did not finish either.
   * - Gate-level simulation (``make gates``)
     - Not run, because no netlist of the whole block exists.
