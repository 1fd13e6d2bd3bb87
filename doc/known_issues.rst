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
   * - ``comp_synthetic_rate``
     - Literals are packed only once the match that ends their run has been
       found, at 16 bytes a cycle, so a long literal run that ends late in
       the page is still being packed after the scan. Pages of 3,500 to 3,552
       random bytes before a repeating tail take up to 689 cycles against the
       bound of 568. Every corpus page meets the bound (``make test``,
       ``comp_ratio``: worst 564 cycles alone, 562 back to back).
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
   * - Compressor drops
     - The match finder drops hits while it trails the scan, which costs
       compression on dense pages. Over the corpus 24 pages that
       ``LZ4_compress_default`` fits in 7 sectors stay NEAR as incompressible
       (``make test``, ``comp_ratio``).
   * - Compressor timing
     - A run of ``mtc_comp`` alone outside the make targets (Yosys and ABC at
       the slow corner, global placement and ``repair_design`` in OpenROAD,
       no timing repair) fails 2,500 ps by up to 3.7 ns. Every worst path
       ends at the read address of the match finder's page buffer port. The
       worst starts at a register and passes about 35 gates plus buffer
       chains, and its stages were not traced because the netlist was
       flattened without names. The loop from the page buffer read data
       through the
       compare and the chain pick back to the next read address fails by
       1.5 ns. The chain has to be split over two cycles, or its reads
       predicted, before sign-off. The figures are not sign-off figures,
       because the resizer only buffered the nets and did not repair timing.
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
     - The layout of the whole block has not been run. It is outside CI, and
       at this size it needs the reduced configuration the flow notes call
       for.
   * - ``make synth``
     - Started on the whole block with the stock flow, it had not finished
       technology mapping when the session ended, so there is no timing
       figure for the whole block. An estimate of the decoder outside the
       make targets gave no failing path at 2,500 ps before placement, and
       the compressor's own run is under the open weaknesses. Neither is a
       sign-off figure.
   * - Gate-level simulation
     - The synthesized netlist has not been simulated from unknown values in
       Icarus.
