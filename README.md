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
- Every count of the list below is a parameter of `mtc_top` and of the units
  that use it, with the specification's size as its default. Data widths,
  line, page and sector sizes and the per-cycle rates are fixed. The defaults
  are what ships, what every test runs and what `make synth` times. The
  reduced configuration of `syn/reduced.mk` is used only by the layout
  (`make pnr MTC_REDUCED=1`), the formal harnesses and one top-level test.

| Parameter | Default | Reduced | Legal values |
|---|---|---|---|
| `ReadTrackers`, `WriteTrackers` | 64, 32 | 8, 4 | powers of two from 2 to 64 |
| `ReadSlots`, `WriteSlots` | 64, 64 | 16, 8 | powers of two from 2 to 64 |
| `CacheEntries`, `CacheWays` | 4,096, 4 | 256, 4 | powers of two from 64 to 4,096, and 4 ways |
| `Mshrs`, `VictimSlots` | 16, 8 | 4, 2 | 2 to 16 |
| `LockEntries` | 4 | 4 | 2 to the job count |
| `PrefetchDepth` | 32 | 4 | 4, 8, 16 or 32 |
| `Jobs` | 4 | 4 | 4 at `mtc_top` (2 or 4 in `mtc_migrate` alone), because the metadata unit sizes its job slots from the package |
| `HashEntries` | 4,096 | 256 | powers of two from 32 to 4,096, always in 16 banks |
| `ErrLogEntries` | 64 | 8 | powers of two from 8 to 64 |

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
make -j$(( $(nproc) / 2 )) JOBS=2 lint elab formal equivalence
make coverage JOBS=2 & make test-small JOBS=2; make mutants; wait
```

CI runs the test list once, inside `make coverage`, which runs every test of
`dv/tests.list` on the instrumented benches and fails on an unexpected
failure as `make test` does. The reduced-size tests, which coverage leaves
out, run on their own bench (`make test-small`). `make test` runs the same
list on the benches built at -O2.

Bench builds go through `ccache` where it is installed (CI installs it), so
the mutant copies of the tree compile only the files that their fault
changes.

`make lint` runs Verilator `-Wall` and slang on the design. `make elab` reads
the whole design into Yosys and rejects latches, combinational loops,
undriven or multiply driven nets and any combinational path from an input of
the block to an output. `make test` builds every bench and runs
`dv/tests.list`, where a line marked `known` runs but does not fail the
suite. `make formal` runs the SymbiYosys proofs and `make equivalence` the
equivalence proof of a mutant. `make coverage` rebuilds every bench with
line coverage and the cover points of `dv/cover/mtc_cover.sv`, runs the test
list again and reports the RTL's line and branch figures and every cover
point not hit. `make mutants` applies each row of `dv/mutants.tsv` to a copy
of the RTL and runs its test. Outside CI: `make model` (rumur), `make fuzz`
(the full 200,000-stream decoder fuzz), `make synth`, `make pnr` and
`make gates` (the OpenROAD flow, and the netlist in Icarus and Verilator).
`make soak` runs the random corruption test and the mixed corruption test
(`SOAK_TESTS`) on `SOAK_SEEDS` seeds from `SOAK_FIRST`, each for
`SOAK_ROUNDS` rounds of traffic.

A full `.ci/run` on a clean clone, with an empty HOME and its processes held
to 2 cores (`taskset`), took 100 minutes 17 s (6,017 s), far over the half
hour CI aims at (known issues). Lint, elab, formal and equivalence took
1,159 s of it, and the coverage run of the test list, the reduced-size tests
and the mutants the other 4,858 s. The other cores of the machine were
running the gate-level checks meanwhile. On 8 cores with nothing else
running it took 1,769 s (29.5 minutes). Those runs were on an earlier tree.
On the current RTL and tests, with its processes held to 4 cores while a
layout ran on the other cores, it took 1,434 s (24 minutes).

The testbench needs Verilator 5, liblz4 and zlib (Debian packages
`liblz4-dev` and `zlib1g-dev`). The models need the Debian package `rumur`.

## Measured results

Figures from runs of the named targets on this design. Targets are those of
the requirements.

| Target | Required | Measured | By |
|---|---|---|---|
| Uniformly random near-tier reads, 60-cycle memory model | at least 0.9 lines per cycle | 0.438 over 4,096 random warm pages of a 65,536-page table, with 19.8% of reads missing the metadata cache, so the target is missed (known issue). Consecutive warm pages give 0.928 | `make test` (`top_perf_near_random`, `top_perf_near_throughput`) |
| Added latency on a metadata hit | at most 6 cycles | 6 (maximum and median over 256 reads) | `make test` (`top_perf_hit_latency`) |
| Last line of an `LZ4_compress_default` far page, first beat after AR, 60-cycle far and near latency | within 420 cycles | metadata miss: max 465, on a page of `libSvtAv1Enc` 2.3.0, and 227 of the 1,506 corpus and ranked ELF pages over 420, so the target is missed (known issue). The 96 corpus pages of `top_perf_far_latency` give max 342 with a hit and 410 with a miss | `make test` (`top_perf_far_latency_dense`, `top_perf_far_latency`) |
| Any stream, however malformed | ends within 1,200 cycles | 426 cycles AR to last beat at the top level, 281 cycles after the last beat in the decoder bench; the worst legal streams end 356 cycles after their first beat in the decoder bench and return their last line 493 cycles after AR at the top level with a metadata miss | `make test` (`top_far_malformed`, `decomp_fuzz_subset`, `decomp_worst`, `top_worst_streams`) |
| Compressed size over the corpus | at most 1.25 times `LZ4_compress_default` | 1.103 (ELF 1.118, Python 1.101) over 552 pages, alone and back to back | `make test` (`comp_ratio`) |
| Compressor rate, every corpus page and corner page | 8 input bytes per cycle, 512 cycles plus a fixed depth of 56 | corpus alone: median 538, worst 556 cycles from first line to result; back to back: median 536, worst 554 from result to result; corner pages alone: worst 554 | `make test` (`comp_ratio`, `comp_synthetic_rate`) |
| Fuzzed streams | 200,000, no hang, no write outside a buffer, no data after an error, at least 99.9% agreement with `LZ4_decompress_safe` | 200,000 with 0 hangs, 0 failures, 99.962% agreement (66 zero-offset streams) | `make fuzz` |
| Fuzzed streams, CI subset | as above | 40,000 with 0 failures, 99.960% agreement (14 zero-offset streams), the exact error code on all 22,774 format faults | `make test` (`decomp_fuzz_subset`) |
| Protocol models | complete with no error | both complete with no error, in seconds | `make model` |
| Formal proofs (arbiter, FIFO, free path, lock table, job bound, job ownership, host ordering and hazards, allocator slot rule, metadata answers) | proved | six proved unbounded (PDR or k-induction), host port proved to 13 cycles at 4 read and 4 write trackers (abc bmc3, 399 s on a machine with a load average of about 30, where the full-size proof to 12 cycles took 2,972 s), the allocator's five helper proofs and its slot rule unbounded at a prefetch depth of 4 (k-induction over 1 step, smtbmc bitwuzla), the slot rule in four runs of 80 to 735 s wall (54 to 561 s of CPU) where depth 32 took 261 to 1,135 s of CPU, the two metadata answers that cannot occur proved on a 64-entry cache (5 s) | `make formal` (the host proof and the slot runs timed on a loaded machine) |
| The reduced configuration works | host writes and reads, far reads, demotions and promotions checked against the model | passed at the reduced sizes of `syn/reduced.mk` | `make test` (`top_small_tier_round_trip`) |
| Coverage over the whole test list | 90% of lines and branches, every cover point hit | 98.9% of lines, 98.6% of branches, 130 of 130 cover bins, with every decoder error code raised by the crafted streams of `dv/cases` | `make coverage` (in `.ci/run`) |
| Mutants | every row killed, at most two waived | 27 of 30 killed, 2 waived, 1 proved equivalent | `make mutants` (in `.ci/run`) |

The corpus is built from the ELF files and Python sources of the machine
that runs the tests, so the compression and latency figures depend on it.
The decoder rejects zero offsets, which liblz4 1.10 accepts, and that is the
only disagreement seen in fuzzing.

## Synthesis and layout

`make synth` runs the stock OpenROAD flow on ASAP7 from `syn/config.mk`
(Yosys with `read_slang`, `SYNTH_ARGS = -noabc`, `SYNTH_HIERARCHICAL = 1`),
then times the netlist with OpenSTA at 2,500 ps at the slow corner
(`syn/sta.tcl`) and prints cell counts, area, macros and the worst path
groups (`syn/report.py`). Before placement only data pins are timed, because
the synchronized reset is still one unbuffered net. `make synth
MTC_UNIT=mtc_meta` runs one unit from the same sources, constraints and
macros. Arrays over 4,096 bits go through the RAM wrappers to the fake
macros, whose simulation models are in `syn/macros.v`. Run flat, the flow
handed ABC one netlist of 785,000 gates for the whole block and had not
mapped it after three hours, so each module above the platform's keep size
is mapped on its own (`SYNTH_HIERARCHICAL = 1`).

One SDC (`syn/constraints.sdc`) serves the block and every unit run. The
block's ports have a maximum delay of 40% of the period outside it and a
minimum delay of 50 ps, and only `mtc_top` false-paths its reset port, which
reaches nothing but the synchronizer. In a unit run the port budgets follow
the unit's neighbours, so that a path from a flop of one unit to a flop of
another is allowed one period in all:

| Boundary | Driver's output delay | Receiver's input delay |
|---|---|---|
| a port of the block | 1,000 ps (40%) | 1,000 ps (40%) |
| unit to unit | 1,250 ps | 1,250 ps |
| source unit to the arbiter, and back | 1,500 ps (source) | 1,000 ps (arbiter) |
| a chain through a pass-through port (requests and readys of `mtc_meta`, `mtc_alloc` and the compressor beat), and two boundaries with a registered driver | split by what each side needs, as listed in the SDC | the rest of the period |
| the synchronized reset into a unit | 500 ps from the synchronizer | timed for recovery and removal |

The arbiter's own pass-through paths (source payloads to the near port, and
the near readys and responses back) get the 450 ps that the near port's
external budget and the sources' 1,500 ps leave. On a boundary between units
both minimum delays are 0, so the driver holds its output for the clock
uncertainty and the receiver covers its own hold. Inputs are driven by a
`BUFx2` and outputs carry 4 fF. Port delays count from the clock at a
register of the design, so after clock tree synthesis they see the tree's
insertion delay as the neighbouring unit's flops would. Before the tree is
built the clock is ideal and this changes nothing.

### Synthesis results

The whole block by `make synth`, from the current RTL:

| Design | Cells | Area (um2) | Macros | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `mtc_top` | 868,702 | 195,935 | 16 `fakeram7_2048x39`, 100 `fakeregfile_128x64`, 33 `fakeregfile_64x64` | +28.0 | 0 |

It took 27 minutes on a machine shared with a layout, a unit synthesis and
a CI run. The worst path runs from the write trackers into the metadata way
RAM addresses (+28.0 ps). The next run from the allocator's refill class into the
waiting flags of its classes (+87.4 ps), from the count of the decoder's
sequence queue into its head (+123.1 ps) and from the host's AR size into
the flop that says whether the AR and AW stages share a line (+125.7 ps).
The slack of a path can move by more than 100 ps between runs on RTL that
differs only in other modules (the decoder's queue path had +189.0 ps and
+72.6 ps in two earlier runs of this round), with how the flow maps the
modules around it. The early reset flop of the synchronizer stays apart from the
chain, and the synchronizer's chain path does not fail.

The units under the budgets above (`make synth MTC_UNIT=...`):

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `mtc_near_arb` | 7,190 | 630 | none | +159.9 | 0 |
| `mtc_ctrl` | 36,868 | 4,920 | none | +268.7 | 0 |
| `mtc_migrate` | 74,977 | 10,730 | none | +140.3 | 0 |
| `mtc_comp` | 125,038 | 32,242 | 64 `fakeregfile_128x64` | +413.6 | 0 |
| `mtc_decomp` | 198,180 | 31,817 | 32 `fakeregfile_128x64`, 8 `fakeregfile_64x64` | +173.2 | 0 |
| `mtc_alloc` | 101,879 | 12,984 | none | -28.7 | 3 |
| `mtc_meta` | 76,296 | 64,561 | 16 `fakeram7_2048x39`, 4 `fakeregfile_128x64` | -45.9 | 47 |
| `mtc_host` | 255,158 | 38,577 | 25 `fakeregfile_64x64` | -160.9 | 202 |

Three units fail alone where the whole block passes: the host's and the
allocator's near response paths, the metadata unit's near B path, and the
host request into the metadata way RAM addresses, on which the two sides need
more than a period between them (known issues). The `mtc_near_arb`,
`mtc_meta` and `mtc_host` rows are from the current RTL. The others are from
RTL that differs from it only in units they do not contain. The decoder's
row is its netlist timed again after its start port got its own split. The
host's near response path to the read slot flags ends in
`mtc_host_read_data`, which has not changed since a run that gave it
-147.7 ps and -297.5 ps, so that figure moves with how the rest of the unit
is mapped. The path meets in the whole block. The host's request to the
metadata unit starts at the write trackers' hazard flags for a new read
(-24.8 ps).

### Gate-level checks

`make gates` runs the whole-block netlist in two simulators. Icarus starts it
from X with the ASAP7 cell models and checks, through 8 cycles of reset and 16
after it, that every VALID and READY of the three AXI ports, `PREADY`,
`PSLVERR` and the interrupt are known, and the other control fields of a
channel whenever its VALID is high (`dv/tb/gates/tb_gates.sv` with
`+reset_check`). A second run holds the reset pin at X and must fail that
check. `make gates MTC_UNIT=mtc_ctrl` runs only the reset check on one unit's
netlist, with a bench that `dv/tb/gates/unit_bench.py` writes from the unit's
ports.

The host test (layout, `INIT`, enable, then checked host writes and reads
against a near-tier memory model) runs in Verilator. Verilator was still
elaborating the netlist as 870,000 cell instances after an hour, so
`dv/tb/gates/liberty_cells.py` first rewrites it with every cell written out as
its Liberty function. A combinational cell becomes one `assign` and a flop an
`always` block on its clock and reset pins, while the netlist's modules stay
as they are. For example, an `AND2x2_ASAP7_75t_R` that drives a bit of the
read beat in `mtc_host_read_data` becomes `assign r_o[100] = ( (_04101_) &
(_04115_) );`. Verilator's DFG optimizer is switched off (`-fno-dfg`), because
its time grows much faster than the netlist, and the generated C++ is
compiled at -O0 one file at a time (`--output-groups 0`), because otherwise
two files of about 240 MB each took 3 GB of compiler memory apiece.

| Netlist | Test | Result |
|---|---|---|
| `mtc_top`, 868,702 cells (current RTL) | reset check in Icarus | passed, control outputs known in 24 of 24 cycles |
| the same | reset check with the reset pin at X | failed as it must |
| the same | host test in Verilator | passed, 396 checks in 374 cycles |
| `mtc_top`, 870,462 cells (RTL before the frame wait count of queued writes) | the same three | passed, failed as it must, passed (396 checks) |
| the 870,462-cell netlist, with the `AND2` above made a NAND in the rewritten netlist | host test in Verilator | failed as it must, 6 errors in 396 checks, each a read line with data bit 96 set wrong |
| `mtc_near_arb`, `mtc_host` (current RTL) | unit reset check in Icarus | passed (10 and 15 control terms), and the X-reset runs failed as they must |
| `mtc_ctrl`, `mtc_migrate`, `mtc_alloc` (earlier unit netlists) | unit reset check in Icarus | passed (6, 29 and 13 control terms), and the X-reset runs failed as they must |

The whole `make gates` run on the current netlist took 17 minutes with
nothing else running beside it. The planted fault was applied by hand to a
copy of the rewritten netlist outside the repository and built with the
same Verilator options, and it is a deliberate test bug, never part of the
product. It was not applied to the current netlist, whose cell names
differ.

### Layout

The block is far past 40,000 cells, so `make pnr` lays it out unit by unit
at the reduced sizes of `syn/reduced.mk`. Each entry of `LAYOUT_UNITS` in the
Makefile (the reset synchronizer, which is the only logic of `mtc_top`
outside the units, and the eight units) goes through the whole stock flow
from `syn/config.mk` and `syn/constraints.sdc` in its own work folder, two at
a time (`LAYOUT_PARALLEL`). At the end `syn/report.py --layout` prints one
line per unit with the setup, hold, recovery and removal slack of the routed
design at both corners (`syn/pnr_sta.tcl`), the router DRC violations, the
unrouted nets and any port bit of the written SDC without both a minimum and
a maximum delay. The target fails if any unit misses one of these or has no
routed result. `make pnr MTC_UNIT=mtc_ctrl` lays out one unit at full size,
`MTC_REDUCED=1` at the reduced sizes, and `PNR_STOP=cts` stops after clock
tree synthesis and reports setup and recovery at WC and hold and removal at
BC with placement parasitics (`syn/cts_sta.tcl`, `syn/report.py --placed`).

A unit gets a die for 40% utilization, except the two whose port bits need a
longer edge (`mtc_near_arb` and `mtc_migrate`), which `syn/config.mk` gives a
square die with 0.12 um of edge per port bit on one pin layer each way. The
arbiter's pins go on M4 and M6 and on M5 and M7, which halves its edge. Each
macro keeps a 5 um halo, because the register files have their pins on M4
along one long edge, and the 4 um channels that 2 um halos left between the
host's write line macros overflowed in global routing.

On a boundary between units both minimum delays are 0, so every path from an
input port to a flop carries the flop's hold time, the 50 ps clock
uncertainty and the flow's 20 ps repair margin, about 70 ps at the fast
corner, and about 120 ps into a register file, whose hold time is 50 ps. The
platform bars its hold buffers (`HB1xp67` to `HB4xp67`) along with every
other cell under unit drive, and with plain buffers the repair stopped at its
limit of 20% new instances (RSZ-0060 in `mtc_ctrl` and `mtc_migrate`).
`syn/repair.tcl` wraps the flow's repair after clock tree synthesis and after
global routing so that it may use `HB2xp67` to `HB4xp67` and add as many
buffers as the design has instances. Synthesis keeps the platform's cell
list. In the reduced `mtc_ctrl` the repair put in 2,612 `HB4xp67`. Port
delays count from the clock pin of a register that drives an output port,
because the flow removes dead logic after it reads the constraints, and the
timer crashed in `mtc_meta`'s floorplan on a reference register that had
been removed.

The reduced configuration does not shrink the decoder, which has no size
parameter (198,180 cells), or the compressor, whose hash table of 256
entries is built from flops (190,236 cells, against 125,038 at the full 4,096
entries in register files). The detailed router's memory grows with the die.
On this machine (24 GB) it took 5.4 GB with 2 threads for the reduced
`mtc_ctrl` on a core of 5,244 um2 and 16.4 GB with 3 threads for a reduced
`mtc_host` on 25,756 um2, and it had reached 17.5 GB at 30% of its first
pass on the reduced `mtc_meta` (35,660 um2), which was stopped there before
the machine ran out of memory. The compressor needs a core of 81,463 um2 at
full size, the decoder about as much, and `mtc_migrate` has a die of
192 um by 192 um for its port bits at either size. These four were placed
and timed after clock tree synthesis instead (`PNR_STOP=cts`), except the
decoder, which was not placed. Plain `make pnr` has not been run whole. Its
runs of `mtc_meta`, `mtc_migrate`, `mtc_comp` and `mtc_decomp` need more
memory than this machine has, and `mtc_alloc` fails setup before placement
at the reduced sizes, so it fails here.

Results of the unit runs (`make pnr MTC_UNIT=...`, with `MTC_REDUCED=1` where the sizes are reduced):

| Unit | Sizes | Cells synthesized | Core (um2) | Last step | Setup (ps) | Hold (ps) | Recovery, removal (ps) | Router DRC | Every net routed |
|---|---|---|---|---|---|---|---|---|---|
| `mtc_rst_sync` | one size | 10 | 40% utilization | routed to the end, 7 minutes on 1 core | WC +172.0, BC +325.4 | WC +95.9, BC +18.3 | none timed, its only asynchronous input is the block's reset port | 0 | yes |
| `mtc_near_arb` | one size | 7,190 | 7,900 | routed to the end, 1 thread, 4.9 GB | WC +73.8, BC +277.0 | WC +45.3, BC +17.6 | WC +1,607.5 and +115.5, BC +1,796.6 and +27.2 | 0 | yes |
| `mtc_ctrl` | reduced | 15,825 | 5,244 | routed to the end, 2 threads, 70 minutes, 5.4 GB | WC +50.9, BC +414.7 | WC +66.7, BC +15.7 | WC +1,083.2 and +173.4, BC +1,524.7 and +49.1 | 0 | yes |
| `mtc_host` | reduced | 36,073 | 25,678 | global routing failed with 149 overflows (GRT-0116) in the channels between the write line macros, with 2 um halos | not reached | not reached | not reached | not reached | not reached |
| `mtc_host`, RTL with a host change that was not kept (below) | reduced | 36,176 | 25,756 | routed to the end with 5 um halos, 3 threads, detailed routing 105 minutes at up to 16.4 GB | WC +16.4, BC +431.9 | WC +70.4, BC +9.5 | WC +974.4 and +151.7, BC +1,446.3 and +55.6 | 0 | yes |
| `mtc_meta` | reduced | 62,340 | 35,660 | detailed routing stopped at 17.5 GB, 30% into its first pass | after CTS, WC +5.1 | after CTS, BC +19.3 | after CTS, WC +1,012.9, BC +26.7 | not reached | not reached |
| `mtc_alloc` | reduced | 51,761 | not placed | synthesis, -149.5 ps from `near_rsp_i` to the class ring counts | -149.5 before placement | not reached | not reached | not reached | not reached |
| `mtc_migrate`, `PNR_STOP=cts` | full (the reduced sizes are the same) | 74,977 | 35,263 | CTS, 3,631 hold buffers | after CTS, WC -0.1 at the sweep's dry page register | after CTS, BC -22.0 at four bits of the `meta_req_o` register | after CTS, WC +957.3, BC +23.2 | not reached | not reached |
| `mtc_comp`, `PNR_STOP=cts` | full | 125,038 | 81,463 | CTS, hold repair stalled at the page buffer's register file write data | after CTS, WC -9.9 at the page buffer's read enable and address | after CTS, BC -107.6 at the page buffer's write data | after CTS, WC +1,138.4, BC +54.5 | not reached | not reached |
| `mtc_decomp` | one size | 198,180 (earlier run) | not placed | none | not reached | not reached | not reached | not reached | not reached |

Every row is from the current RTL unless it says otherwise, and from the
current constraints and settings, with these exceptions. `mtc_ctrl` and the
first `mtc_rst_sync` run counted port delays from the first register of the
design, before the reference moved to a register that drives an output (the
synchronizer was run again and gave the figures above). `mtc_meta` and
`mtc_comp` ran with 2 um macro halos, and nothing was run again after the
halos grew to 5 um, apart from the second `mtc_host` run. The host change of
that run moved the setting of the read slot flags a cycle behind the near R
beat and reordered the request mux to the metadata unit. It made `mtc_host`
meet its unit budgets at full size (+68.5 ps against -297.5 ps) and passed
the host bench, its proof and 39 top-level tests, but the whole block then
failed `make synth` by 2.1 ps from the write trackers into the metadata way
RAM addresses, so it was not kept. No layout of the host from the current
RTL has got past global routing.

## Release status

Release 1.0 has not been declared. Every feature of the requirements is in
the RTL and runs at the top level, and no known data corruption is open.
The whole block meets 2,500 ps before placement (+28.0 ps), and the
gate-level checks pass on its netlist.
The near and far memories may wait for WVALID before they raise AWREADY, and
no output of the block depends combinationally on an input (`make elab`).
No known hang is open for a host that keeps the rule of the Interface
specification's Ordering section, which asks it not to make its W beats,
BREADY or RREADY wait for a request that shares a line with an older request
of the other kind, or for a later request of the same channel. A host that
breaks that rule can stall the port for good (`top_channel_independence_mix`,
marked known, and `doc/known_issues.rst`). What stands in the way:

- Two targets are missed. The last line of an `LZ4_compress_default` far
  page returns up to 465 cycles after AR with a metadata miss on this build
  host's pages, against 420 (`top_perf_far_latency_dense`), and uniformly
  random near reads over a random set of 4,096 warm pages deliver 0.438
  lines per cycle, against 0.9 (`top_perf_near_random`). Both tests are
  marked known.
- Under the unit budgets, `mtc_host`, `mtc_meta` and `mtc_alloc` fail
  setup before placement at full size on paths that meet in the whole
  block, and `mtc_alloc` fails at the reduced sizes too (-149.5 ps).
- `make pnr` does not pass. `mtc_rst_sync`, `mtc_near_arb` and the reduced
  `mtc_ctrl` are routed and meet setup, hold, recovery and removal at both
  corners with no router violation. The reduced `mtc_host` from the current
  RTL failed global routing with the old macro halos and has not been run
  again, the reduced `mtc_meta` needs more memory to route than this
  machine has, the full-size `mtc_migrate` and `mtc_comp` miss setup and
  hold after CTS, and `mtc_alloc` and `mtc_decomp` have not been placed
  (Layout above).
- A full `.ci/run` takes 100 minutes on 2 cores, against the half hour
  CI aims at.

## Packages

The testbench links liblz4 and zlib from Debian (`liblz4-dev`,
`zlib1g-dev`), and the models use Debian's `rumur`. Every package named by
the requirements was served, so none is a stand-in.

## Known issues

See `doc/known_issues.rst`.
