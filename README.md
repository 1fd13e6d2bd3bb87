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

The test command, as CI runs it:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the design. `make elab` reads
the whole design into Yosys and rejects latches, combinational loops and
undriven or multiply driven nets. `make test` builds every bench and runs
`dv/tests.list`. Other targets: `make formal` (SymbiYosys), `make model`
(rumur, outside CI), `make fuzz` (the full 200,000-stream decoder fuzz),
`make synth` and `make pnr` (the OpenROAD flow, outside CI).

The testbench needs Verilator 5, liblz4 and zlib (Debian packages
`liblz4-dev` and `zlib1g-dev`). The models need the Debian package `rumur`.

## Measured results

Filled in from the last full run.

## Known issues

See `doc/known_issues.rst`.
