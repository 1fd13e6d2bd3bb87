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

Open weaknesses
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mutants not killed
     - Five rows of the mutant table (1, 10, 22, 27, 28) survive their tests.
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
   * - Decoder timing
     - The decoder alone was synthesized with the stock flow and timed with
       OpenSTA at the ASAP7 RVT slow corner before placement, at 2,500 ps
       with an ideal clock. Two register-to-register paths miss. The plan
       stage of the executor, fed from the sequence queue's read pointer
       through its head multiplexer, misses by 384 ps (the executor alone
       passes with 596 ps of slack, so the queue heads need a register
       stage). The parser's token path (``ip_q``, ``op_q`` and the check
       stage) misses by 380 ps. The stream CRC, which missed by 1,855 ps as
       a bit-serial chain, passes with 528 ps of slack as XOR matrices. These
       runs are outside the make targets and are no sign-off figure.
   * - Zero offsets
     - The decoder rejects a zero offset, which liblz4 1.10 accepts. This is
       the only disagreement seen in fuzzing: 66 of 172,479 streams with a
       matching CRC in the full run (``make fuzz``), 99.962% agreement.
   * - Retry backstop
     - The tracker's waiters share one backstop timer and re-issue between
       one and two ``RETRY_BACKSTOP`` periods after they start waiting.
   * - Host write buffer area
     - The write buffer is 64 byte-lane RAMs of 64 by 9 bits, kept in flops,
       because the RAM wrapper has no write mask. A masked wrapper would map
       it onto the register-file macros.
   * - Reset gating
     - The host port gates its valid and ready outputs with ``rst_ni``
       directly, so those outputs have a combinational path from the reset
       input.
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
       technology mapping, so there is no timing figure for the whole block.
       Unit runs of the compressor outside the make targets gave no failing
       path at 2,500 ps before placement, but they are not a sign-off figure.
       The decoder's run is described under decoder timing above.
   * - Gate-level simulation
     - The synthesized netlist has not been simulated from unknown values in
       Icarus.
