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
       416, so the margin is a few cycles. The decoder needs 256 cycles at 16
       bytes a cycle, and took at most 277 from the first beat to the last
       line over 504 corpus pages (``decomp_latency``).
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
