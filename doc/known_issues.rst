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
   * - Far-page latency with a metadata miss (``top_perf_far_latency``)
     - The last line of an ``LZ4_compress_default`` page returns its first
       beat at most 437 cycles after AR (median 419) with a metadata miss,
       against 420. With a hit it is at most 413 (median 353), within the
       target. The miss pays about 70 cycles for the fill before the job
       starts, and the decoder takes up to 343 cycles from the first far beat
       to the last line (``make test``, ``decomp_latency`` and
       ``top_perf_far_latency``).
   * - Compressor rate
     - A page alone takes a median of 554 cycles from its first line to its
       result (maximum 950 on dense pages with about one match per cycle),
       against 512 at 8 input bytes per cycle. Back to back, about 640 cycles
       a page (``comp_ratio``).
   * - Serve jobs
     - A read served from the decompress buffer with no free frame took at
       most 717 cycles (``top_perf_far_latency``). No target is set for it.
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
   * - ``top_perf_far_latency``
     - The metadata-miss case above.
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
   * - Decoder worst case
     - A second or third sequence merged into one beat cannot copy from bytes
       produced in that beat, so offset-1 streams run at one sequence a
       cycle. The worst stream seen (1,021 four-byte matches at offset 1)
       ends 1,032 cycles after its start, so the 1,200-cycle bound holds only
       while the far latency stays under about 150 cycles.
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
     - The layout of the whole block has not been run. It is outside CI, and
       at this size it needs the reduced configuration the flow notes call
       for.
   * - ``make synth``
     - Started on the whole block with the stock flow, it had not finished
       technology mapping when the session ended, so there is no timing
       figure for the whole block. Unit runs of the compressor and an
       estimate of the decoder outside the make targets gave no failing path
       at 2,500 ps before placement, but they are not a sign-off figure.
   * - Gate-level simulation
     - The synthesized netlist has not been simulated from unknown values in
       Icarus.
