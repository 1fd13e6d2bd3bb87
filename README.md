# Domestic-MTC

Domestic-MTC is an inline memory compression and tiering controller for a
memory-expansion chip, written in SystemVerilog. It presents 512 GiB of host
memory in 4 KiB pages over a 512-bit AXI4 slave, keeps hot pages in a
128 GiB near tier and stores cold pages LZ4-compressed in 512-byte sectors of
an untrusted 256 GiB far tier. It is built for 400 MHz on ASAP7 and one
64-byte line per cycle. Everything read back from the far tier or the
metadata table is checked, and a failed check ends in poison, a logged error
and a quarantined page, never in silently corrupted data.

```
                 host AXI4 slave (512 bit)                 APB
                          |                                 |
                 +--------v---------+               +-------v-------+
                 | mtc_host         |<-- fwd lines--| mtc_ctrl      |
                 | trackers, hazards|               | registers,    |
                 | line buffers     |               | log, counters |
                 +---+---------+----+               +-------+-------+
                     | lookups |                            | commands
                     |  +------v-----------------+          |
                     |  | mtc_meta               |<---------+
                     |  | entry cache, SECDED,   |
                     |  | MSHRs, victims, locks  |
                     |  +------+-----------------+
                     |         | jobs
                     |  +------v-----------------+    +-------------+
                     |  | mtc_migrate            |<-->| mtc_decomp  |
                     |  | jobs, sweep, free path |<-->| mtc_comp    |
                     |  +--+----------------+----+    +-------------+
                     |     |                |     +-----------+
                     |     |                +---->| mtc_alloc |
                  +--v-----v---------+            +-----+-----+
                  | mtc_near_arb     |<-----------------+
                  +--------+---------+
                           |                         far AXI4 master (256 bit)
                  near AXI4 master (512 bit)         from mtc_migrate
```

## Features

- AXI4 slave with 64 reads and 32 writes outstanding, INCR, WRAP and FIXED
  bursts, narrow transfers, per-ID ordering and same-line hazard ordering.
  Errors answer SLVERR with a poison bit in RUSER.
- Metadata entries of 16 bytes with their own SECDED code, cached in a
  4,096-entry, 4-way write-back cache with 16 misses in flight, a victim
  buffer and a per-page lock table.
- LZ4 block decoder to exactly 4,096 bytes at up to 16 bytes per cycle with
  CRC-32 and full bounds checking, and an LZ4 encoder at 8 input bytes per
  cycle with a 16-bank hash table.
- Far-tier allocator with size classes of 1 to 7 sectors, free rings in the
  near tier, on-chip prefetch and an allocation bitmap.
- Migration engine with demand and background jobs, a CLOCK sweep, a
  bandwidth cap and a delayed free path.
- APB registers, a 64-entry error log, counters and interrupts.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/mtc.f` |
| `dv/` | testbenches (`dv/tb`), test list (`dv/tests.list`), formal harnesses (`dv/formal`), mutant table (`dv/mutants.tsv`), test inputs (`dv/cases`) |
| `doc/` | specification (`doc/interface.rst`), architecture, verification plan, design review, known issues |
| `model/` | Murphi models of the page protocol and the metadata pipeline |
| `syn/` | structural checks and the OpenROAD flow configuration |
| `sw/` | the C register header |

## Building and testing

The test command, as CI runs it (`.ci/run` installs the packages first):

```
make -j4 JOBS=2 lint elab test formal equivalence
make coverage
make mutants
```

`make lint` runs Verilator `-Wall` and slang on the design. `make elab` reads
the whole design into Yosys and rejects latches, combinational loops and
undriven or multiply driven nets. `make test` builds every bench and runs
`dv/tests.list`, where a line marked `known` runs but does not fail the
suite. `make formal` runs the SymbiYosys proofs and `make equivalence` the
equivalence proof of a mutant. `make coverage` rebuilds every bench with
line coverage and the cover points of `dv/cover/mtc_cover.sv`, runs the test
list again and reports the RTL's line and branch figures and every cover
point not hit. `make mutants` applies each row of `dv/mutants.tsv` to a copy
of the RTL and runs its test. Outside CI: `make model` (rumur), `make fuzz`
(the full 200,000-stream decoder fuzz), `make synth`, `make pnr` and
`make gates` (the OpenROAD flow, and the netlist in Icarus and Verilator).
`make soak` runs the random corruption test on `SOAK_SEEDS` seeds from
`SOAK_FIRST`, each for `SOAK_ROUNDS` rounds of traffic.

A full `.ci/run` took 49 minutes on an 8-core machine shared with a synthesis run, against the half hour it aims at.

The testbench needs Verilator 5, liblz4 and zlib (Debian packages
`liblz4-dev` and `zlib1g-dev`). The models need the Debian package `rumur`.

## Measured results

Figures from runs of the named targets on this design. Targets are those of
the requirements.

| Target | Required | Measured | By |
|---|---|---|---|
| Random near reads, 60-cycle model, 4,096 consecutive warm pages | at least 0.9 lines per cycle | 0.928 (0.450 on a random warm page set, 0.197 with cold metadata) | `make test` (`top_perf_near_throughput`) |
| Added latency on a metadata hit | at most 6 cycles | 6 (maximum and median over 256 reads) | `make test` (`top_perf_hit_latency`) |
| Last line of an `LZ4_compress_default` far page, first beat after AR, 60-cycle far and near latency | within 420 cycles | metadata hit: max 341, median 339; metadata miss: max 408, median 406; the 16 densest ELF pages (520 to 725 sequences): max 342 with a hit, 409 with a miss | `make test` (`top_perf_far_latency`, `top_perf_far_latency_dense`) |
| Any stream, however malformed | ends within 1,200 cycles | 439 cycles AR to last beat at the top level, 281 cycles after the last beat in the decoder bench; the worst legal streams end 356 cycles after their first beat in the decoder bench and return their last line 491 cycles after AR at the top level with a metadata miss | `make test` (`top_far_malformed`, `decomp_fuzz_subset`, `decomp_worst`, `top_worst_streams`) |
| Compressed size over the corpus | at most 1.25 times `LZ4_compress_default` | 1.103 (ELF 1.118, Python 1.101) over 552 pages, alone and back to back | `make test` (`comp_ratio`) |
| Compressor rate, every corpus page and corner page | 8 input bytes per cycle, 512 cycles plus a fixed depth of 56 | corpus alone: median 538, worst 556 cycles from first line to result; back to back: median 536, worst 554 from result to result; corner pages alone: worst 554 | `make test` (`comp_ratio`, `comp_synthetic_rate`) |
| Fuzzed streams | 200,000, no hang, no write outside a buffer, no data after an error, at least 99.9% agreement with `LZ4_decompress_safe` | 200,000 with 0 hangs, 0 failures, 99.962% agreement (66 zero-offset streams) | `make fuzz` |
| Fuzzed streams, CI subset | as above | 40,000 with 0 failures, 99.948% agreement | `make test` (`decomp_fuzz_subset`) |
| Protocol models | complete with no error | both complete with no error, in seconds | `make model` |
| Formal proofs (arbiter, FIFO, free path, lock table, job bound, job ownership, host ordering and hazards, allocator slot rule) | proved | six proved unbounded (PDR or k-induction), host port proved to 8 cycles at full size, the allocator's five helper proofs unbounded (k-induction), its slot rule not proved (induction fails on the harness's reading of the prefetch, see the known issues) | `make formal` |
| Coverage over the whole test list | 90% of lines and branches, every cover point hit | 98.9% of lines, 98.5% of branches, 130 of 134 cover bins (the 4 not hit are listed in the known issues) | `make coverage` |
| Mutants | every row killed, at most two waived | 27 of 30 killed, 2 waived, 1 proved equivalent | `make mutants` |

The corpus is built from the ELF files and Python sources of the machine
that runs the tests, so the compression and latency figures depend on it.
The decoder rejects zero offsets, which liblz4 1.10 accepts, and that is the
only disagreement seen in fuzzing.

## Synthesis and layout

`make synth` runs the stock OpenROAD flow (Yosys with `read_slang`,
`SYNTH_ARGS = -noabc`) on ASAP7 from `syn/config.mk`, then times the netlist
with OpenSTA at 2,500 ps at the slow corner (`syn/sta.tcl`) and prints cell
counts, area and the worst path groups (`syn/report.py`). Before placement
only data pins are timed, because the synchronized reset is still one
unbuffered net. Every port has a maximum delay of 40% of the period and a
minimum delay of 50 ps (`syn/constraints.sdc`). `make synth MTC_UNIT=mtc_meta`
runs one unit from the same sources, constraints and macros, and
`make synth-units` runs them all, each in its own work folder outside the
repository (`FLOW_WORK`).

Arrays over 4,096 bits go through the RAM wrappers to the fake macros
`fakeregfile_64x64`, `fakeregfile_128x64`, `fakeram7_64x256`,
`fakeram7_128x64`, `fakeram7_256x256` and `fakeram7_2048x39`. Their simulation
models are in `syn/macros.v`.

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) | Failing endpoints | Yosys CPU time |
|---|---|---|---|---|---|---|
| `mtc_near_arb` | 7,233 | 637 | none | -50 | 582 | 23 s |
| `mtc_ctrl` | 36,003 | 4,867 | none | +591 | 0 | 157 s |
| `mtc_migrate` | 67,750 | 9,723 | none | +281 | 0 | 228 s |
| `mtc_comp` | 124,701 | 32,117 | 64 `fakeregfile_128x64` | -67.7 | 45 | 745 s |
| `mtc_alloc` | 102,136 | 12,957 | none | +6.5 | 0 | 413 s |
| `mtc_decomp` | 190,499 | 30,864 | 32 `fakeregfile_128x64`, 8 `fakeregfile_64x64` | +390 | 0 | 1,545 s (59 min wall on a loaded machine) |
| `mtc_host` | 225,570 | 35,234 | 25 `fakeregfile_64x64` | -239 | 829 | 1,046 s |
| `mtc_meta` | 65,980 | 63,549 | 16 `fakeram7_2048x39`, 4 `fakeregfile_128x64` | -43.6 | 3 | 598 s |
| `mtc_top` | not finished | | | | | stopped at 3 hours |

Figures are from `make synth MTC_UNIT=...`. The allocator row is from a run
with `SYNTH_HIERARCHICAL=1`, which keeps the boundary of each submodule. The
decoder row is from the
decoder with four sequences a beat, and its worst path is the stream CRC
fold. Most of the time is spent in technology mapping. `mtc_meta` did not
get through mapping in an hour while its valid and dirty bits were 8,192
flops. With every cache flag in register files it maps 71,640 generic gates
and finishes in 34 minutes on a loaded machine. Its three failing endpoints
are input-to-output paths to the request ready outputs (see the known
issues). Moving the host write buffer from 64 byte lanes
in flops to nine `fakeregfile_64x64` macros behind a masked RAM wrapper took
the host port from about 300,000 to 222,000 generic gates before mapping.
That mapping was stopped, unfinished, after 20 minutes. With the trackers'
burst fields kept apart from their state, so that a release no longer clears
them and they need no multiplexer per bit, ABC mapped the flattened unit in
1,285 s of CPU time (49 minutes wall on a loaded machine), and every failing
path then started at an input port or ended at `meta_req_o`. A unit's ports
carry the same 40% budget as the block's, so a combinational path from an
input to an output of a unit has only 450 ps.

The `mtc_host` row is from `make synth MTC_UNIT=mtc_host
SYNTH_HIERARCHICAL=1`, which keeps module boundaries as the whole block is
synthesized, and took 18 minutes wall. It was run after the configuration was
registered in the host port, DECERR was decided at the handshake, finished
trackers were made to clear hazards a cycle later and the read tracker ages
were kept in registers. No path from `cfg_i` and none to `meta_req_o` fails
any more (the worst path to `meta_req_o` has +147 ps), `fwd_i` no longer
reaches the write trackers, and every register-to-register path passes. The
remaining failing paths all start at `fwd_i` and are listed in the known
issues.

`make gates` simulates a netlist of `make synth` with the ASAP7 cell models.
For the whole block (the default, or `GATES_NETLIST=...`) Icarus first runs
the bench `dv/tb/gates/tb_gates.sv` with the PDK's Verilog models, started
from X. With `+reset_check` the bench ends after 8 cycles of reset and 16
after it. In each of those cycles every VALID and READY of the three AXI
ports, `PREADY`, `PSLVERR` and the interrupt must be known, and the IDs,
lengths, sizes, bursts, responses, strobes and `LAST` of a channel must be
known whenever its VALID is high. A second run holds the reset pin at X and
must fail the same check, which shows that the check reads the netlist.

The host test then runs on the same netlist in Verilator, from random initial
state (`+verilator+rand+reset+2`). It programs the layout, runs `INIT`,
enables the block and does checked host writes and reads against a near-tier
memory model, and any read that differs from the expected line fails it.
Icarus had not finished the cold start after 50 minutes. Verilator has no X,
so it cannot do the reset check. Verilator 5.052 accepts the PDK cell models,
including their sequential UDP tables, but its elaboration of the block with
them passed 7.9 GB within 90 s on the shared build machine and was stopped.
We therefore give Verilator two-state models that
`dv/tb/gates/liberty_cells.py` writes at build time from the functions in the
ASAP7 Liberty files. Each logic cell becomes an assign, and each flop an
edge-triggered register whose output also follows an asserted clear or
preset directly, because a reset that is low from time zero has no edge.
Verilator has not yet finished elaborating the block's netlist (see the
known issues), so the host test has not run on it and `make gates` does not
pass for the block.

With `MTC_UNIT=mtc_ctrl` (for example) the target runs one unit netlist
instead, in Icarus only. `dv/tb/gates/unit_bench.py` then writes a bench from
the unit's RTL ports that holds every input at zero and checks every output
that is not a struct, and every `valid` or `ready` field of a struct output,
through 8 cycles of reset and 16 after it. It is run a second time with the
reset pin held at X, and that run must report unknown control outputs. Only
the whole-block test counts for the requirement. The unit bench shows that a
unit leaves reset cleanly.

| Netlist | Test | Result |
|---|---|---|
| `mtc_near_arb` (from `make pnr MTC_UNIT=mtc_near_arb`) | reset check, 10 control terms | passed, and the X-reset run failed as it must |
| `mtc_ctrl` (from `make pnr MTC_UNIT=mtc_ctrl`) | reset check, 6 control terms | passed, and the X-reset run failed as it must |
| `mtc_migrate` (from `make synth MTC_UNIT=mtc_migrate`) | reset check, 29 control terms | passed, and the X-reset run failed as it must |
| `mtc_alloc` (from `make synth MTC_UNIT=mtc_alloc`) | reset check, 13 control terms | passed, and the X-reset run failed as it must |
| `mtc_top` (hierarchical `make synth`, 870,525 cells) | reset check in Icarus, 24 cycles | passed, control outputs known in 24 of 24 cycles (compile 2 min 43 s, run 2 min 15 s) |
| `mtc_top` (same netlist) | reset check in Icarus with the reset pin at X | failed as it must, control outputs unknown in 24 of 24 cycles (run 2 min 26 s) |
| `mtc_top` (same netlist) | host test in Verilator | not run, Verilator was still elaborating the netlist after 60 minutes (8.1 GB) and was stopped |

`make pnr` runs the whole stock flow and then reports setup and hold slack of
the routed design at both corners, router DRC violations, unrouted nets and
any port bit of the written SDC without both a minimum and a maximum delay
(`syn/pnr_sta.tcl`, `syn/report.py --layout`). The reset port is given the
same delays as the data inputs, and a false path, because it is synchronized
inside the block. The block is far past 40,000 cells, so the layout is run
unit by unit from the same config and SDC (`make pnr MTC_UNIT=mtc_ctrl`), one
unit at a time with `JOBS=3`.

A unit normally gets a die for 40% utilization. Two units carry many more
port bits than that die edge can hold. The pin placer keeps two M4 or M5
tracks between pins, so `mtc_near_arb` (6,192 port bits, 637 um2 of cells)
would need a perimeter of 594 um against the 168 um it gets at 40%.
`syn/config.mk` lists the port bits of such units and gives them a square die
with 0.12 um of edge per port bit. That is 186 um on a side for
`mtc_near_arb` and 192 um for `mtc_migrate`. The cells then use about 2% of
the core, and the wires to the pins are long (678,000 um of I/O net length in
`mtc_near_arb`). Inside the block these units sit next to their neighbours,
so their unit layouts are pessimistic for the paths that start or end at a
port.

Reduced-size layouts of the large units were considered and not built. Their
size comes mostly from the 512-bit line datapaths and the per-cycle rates
that the requirements set (16 bytes a cycle in the decoder, 8 in the
compressor with its 16-bank hash table), which no package constant scales
without changing the design. Scaling the tracker and cache counts would
shrink `mtc_host` and `mtc_meta`, but even a reduced unit of 40,000 cells
needs well over an hour to route on this machine. The units `mtc_migrate`,
`mtc_alloc`, `mtc_comp`, `mtc_decomp`, `mtc_host` and `mtc_meta` have not
been laid out.

| Unit | Cells | Die (um) | Last step | Worst setup, WC (ps) | Worst hold, BC (ps) | Router DRC | Every net routed |
|---|---|---|---|---|---|---|---|
| `mtc_near_arb` | 7,233 | 186 x 186 | global routing, stopped | -345 after CTS | +0.3 after CTS | not reached | not reached |
| `mtc_ctrl` | 36,003 | 112 x 112 | global routing, stopped | +134 after CTS | 0.0 after CTS | not reached | not reached |

The figures are from `make pnr MTC_UNIT=...`. No unit was routed to the
end. The `mtc_near_arb` run was stopped in the timing repair after global
routing, which had iterated for 25 minutes (1,500 passes) without getting
past -376 ps, to free the machine for `mtc_ctrl`. The `mtc_ctrl` run reached
global routing after 50 minutes and was still in its pin access 30 minutes
later, on a machine shared with other builds, so it was stopped as it could
not finish in the time left. It met setup and hold after CTS at 40%
utilization.

The `mtc_near_arb` failing paths run from a source's request valid
(`src_req_i`) through the round-robin pick and the request multiplexer to
`near_req_o`. They take 795 ps from input to output after CTS against the
450 ps that the two port budgets leave, and were at -29 ps before placement.
The arbiter is combinational from its inputs to the near port, so this is a
matter for the RTL and is listed in the known issues.

## Packages

The testbench links liblz4 and zlib from Debian (`liblz4-dev`,
`zlib1g-dev`), and the models use Debian's `rumur`. Every package named by
the requirements was served, so none is a stand-in.

## Known issues

See `doc/known_issues.rst`.
