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

Failing timing paths
--------------------

Setup slack at the slow corner before placement, 2,500 ps, from ``make
synth MTC_UNIT=...``. Unit ports carry the block's 40% port budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Reason
   * - ``mtc_decomp``, ``u_stream.crc_data_q`` to ``u_stream.fold_crc_q``,
       -1,820 ps
     - The CRC of a whole far beat is one chain of about 70 XOR gates,
       because ``mtc_crc32`` is written as a bit-serial loop over 32 bytes
       and mapping does not rebalance it. The matrix form that the
       compressor uses should give a tree about 9 gates deep.
   * - ``mtc_decomp``, ``u_stream.state_q`` to ``u_stream.state_q``,
       -1,812 ps
     - The same loop, run over the 32 zero bytes of the state shift and
       the eight bytes of the tail engine.
   * - ``mtc_decomp``, ``setup_i`` to ``u_parser`` registers (``seq_o``,
       ``err_q``, ``ip_q``, ``op_q``, ``state_q``), -1,282 to -637 ps
     - The parser acts on the setup input in the cycle it arrives, after the
       1,000 ps input budget. Registering the setup would remove it.
   * - ``mtc_decomp``, ``u_seq_queue.read_ptr_q`` to the page RAM read
       addresses and ``u_exec.x2_base_q`` and ``x2_sel_q``, -698 to -438 ps
     - The sequence at the queue head is read, planned and turned into
       even and odd bank addresses in one cycle.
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
