# Idaho-NFC

Idaho-NFC is the NAND flash back end of an enterprise SSD controller, as SystemVerilog IP:
eight NAND channels, 32 dies, 256 queued commands and per-command BCH correction of 4 to 72
bits per 1 KiB sector. Firmware posts physical read, program and erase descriptors into rings
in host memory; the block schedules them across the dies, moves data between host memory
(AXI4 master) and flash (a digital PHY interface per channel), encodes and corrects every
sector, recovers what it can and writes completions.

```
   host domain (500 MHz)              core domain (400 MHz)
   APB4  -> apb bridge  -> register file ---------------> all units
   irqs  <- synchronizers <- coalescing
   AXI4  <- axi bridge  <- DMA master <-> front end (rings, tags, completions, recovery)
                              |                |
                          buffer manager <-----+--> die scheduler (queues, CAM, 2-plane)
                          (banked SRAM)                 |
                           |        |            channel sequencers x 8
                         codec      +----------> PHY adapters x 8 (scrambler, packing)
              (MPCN encoder/syndrome lanes,             |
               iBM solver pool, Chien, correction)   NAND PHY interface x 8
```

## Features

Each item below runs in the top-level tests (`make test`, both configurations) or the
codec tests, as listed in `doc/test_plan.rst`.

- Four submission rings in host memory, weighted round-robin fetch with descriptor
  prefetch, 64-byte descriptors with an eight-segment scatter list, validation with error
  completions (opcode, tag in flight, address range, t, sector mask, scatter list), and a
  doorbell range check with an error cause and interrupt.
- Tag table (256 / 16 entries), 16-byte completions out of order by tag with a phase bit,
  coalesced completion interrupt (count and time-out) and error interrupt; abort by tag.
- Read, program (ECC or raw), erase and reset; two-plane merging of queued commands;
  reads ahead of programs with program and erase suspend (opcodes programmable, no
  default); a block-address CAM that keeps operations to one block in order; status
  polling at a programmable interval or R/B; a time-out per operation with a die reset.
- Read retry through a 16-entry table of feature writes; program and erase status
  failures; SLVERR or DECERR completes the command with an error.
- BCH per command, t from 4 to 72 (datacenter) or 4 to 8 (boot) per 1 KiB / 512 B sector:
  combined MPCN encoder and syndrome lanes with a t-select feedback multiplexer and
  flattened p-step matrices, a pool of t-iteration inversionless Berlekamp-Massey solvers
  with a zero-syndrome bypass, MPCN Chien search over the shortened length with a grouped
  basis transformer, correction in the buffer with a linear CRC-32 update, erased-sector
  detection by a zero-bit threshold. Parity and corrected data match galois bit for bit.
- Page-seeded scrambler, credited PHY FIFOs with four DQ beats per core cycle, a banked
  sector buffer that reserves a whole page before a transfer.
- AXI4 master: INCR bursts that never cross 4 KiB, up to 32 reads and 16 writes
  outstanding on distinct IDs; APB4 registers with the ONFI opcode table and every NAND
  timing in cycles; asynchronous host (500 MHz) and core (400 MHz) clock domains.

## Configurations

| | datacenter | boot |
|---|---|---|
| channels x dies | 8 x 4 | 2 x 2 |
| AXI data | 512 bits | 64 bits |
| tags | 256 | 16 |
| codec lanes | 4 x 64 bits | 1 x 16 bits |
| solvers / Chien engines | 4 / 4 x 64 positions | 1 / 1 x 16 positions |
| field, sector, t | GF(2^14), 1 KiB, 4..72 | GF(2^13), 512 B, 4..8 |
| page, buffer | 16 KiB, 384 sectors | 2 KiB, 16 sectors |

Both are `idn_cfg_pkg::CFG_DATACENTER` and `idn_cfg_pkg::CFG_BOOT`; the flat-port tops are
`idn_top_datacenter` and `idn_top_boot` (`rtl/idn_datacenter.f`, `rtl/idn_boot.f`).

## Build and test

The test command (what CI runs):

```
make -k -j$(nproc) TOP_COVERAGE= CODEC_COVERAGE= lint test elab formal formal-sim
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys 0.68, Verible,
Python 3 (for the test summary). The BCH vectors in `dv/tests/cases/` and the constant tables in
`rtl/codec/idn_bch_tables_pkg.sv` are committed with their generators
(`dv/codec/gen_codec_vectors.py`, `rtl/codec/gen_bch_tables.py`), which need the galois
package from PyPI; CI does not regenerate them.

## Measured results

Measured by `make test` (Verilator 5.052, seed 1), `make formal`, `make synth-units` and
`make pnr` on the development machine. Targets are the requirements' figures. The
synthesis and layout figures come from an RTL snapshot taken before the last front-end,
sequencer and formatting changes (the codec logic is unchanged since); rerun those
targets before quoting them for the current tree.

| figure | measured | target | make target |
|---|---|---|---|
| galois agreement, parity and corrected data, t = 4, 17, 40, 72 | 48/48 each | all | test-codec-datacenter |
| galois agreement, t = 4, 8 | 48/48 each | all | test-codec-boot |
| t+1 and t+2 errors delivered clean | 0 of 40 (boot 0 of 20) | 0 | test-codec-datacenter |
| `decode_latency_t72_cycles` (codec) | 379 | <= 400 | test-codec-datacenter |
| `decode_latency_clean_cycles` (codec) | 34 | <= 24 | test-codec-datacenter |
| `codec_t40_bytes_per_cycle` | 29.29 | >= 26 | test-codec-datacenter |
| `read_2plane_cache_bytes_per_cycle` | 26.28 | >= 26 | test-top-datacenter |
| `random_4k_dq_busy_percent` (lowest channel) | 71.13 | >= 80 | test-top-datacenter |
| `program_2plane_bytes_per_cycle` | 21.95 | >= 24 | test-top-datacenter |
| `decode_latency_t72_cycles` (top, PHY to host write) | 488.8 | <= 400 | test-top-datacenter |
| `decode_latency_clean_cycles` (top, PHY to host write) | 187.8 | <= 24 | test-top-datacenter |
| proofs of FIFO, stream register, arbiters, credit counter, free list | 24 of 24 tasks | all | formal |
| datacenter encoder lane, solver, Chien engine at 2.5 ns, WC, post-synthesis | +880.9, +1,413.0, +1,199.7 ps slack | >= 0 | synth-units |
| boot encoder lane, solver, Chien engine, routed, WC and BC | 0 router violations, setup +733.8 / +1,193.4 / +1,329.2 ps, hold >= +37.2 ps | >= 0 | pnr |

Top-level tests: 22 of 22 (datacenter) and 18 of 18 (boot) pass. Details and workloads:
`doc/test_plan.rst`, `doc/units/codec_tb.rst`, `doc/formal.rst`, `doc/synthesis.rst`.

## Known issues

Each line: what, and why. No test fails at present; a failing test stays in the suite,
is listed here and in `dv/known_failures.txt`, and `make test` reports it without failing
on it.

- `decode_latency_clean_cycles` 34 cycles at the codec (target 24): measured from the last
  buffer read answer of the lane, which counts up to three buffer words still queued in the
  lane controller's receive FIFO; measured at the lane input it would be lower, but that is
  not what the bench measures.
- Top-level decode latency (`decode_latency_*` of `test-top-datacenter`) misses both targets:
  decoding starts only once the whole sector is in the buffer (store and forward), so a lane
  pass over the sector (about 139 cycles) and the DMA start add to the codec's figures.
  Cut-through decoding while the sector arrives is not built.
- `random_4k_dq_busy_percent` 71.13 % (target 80): status polling between the reads costs
  bus time and up to one poll interval of waiting per read (the sequencer's own bench saw
  83 % with R/B); cache read is not built.
- `program_2plane_bytes_per_cycle` 21.95 (target 24): programs may hold at most
  `num_frames - (num_channels + 1)` frames before dispatch (the limit in `idn_top` that keeps
  reads from starving for frames; 22.72 before the limit, which deadlocked a mixed load);
  cache program is not built.
- Cache read (31h/3Fh) and cache program (15h) are not built; `nand_op_t.cache_next` is
  ignored. Per-plane status (78h) is not used: both planes of a two-plane program get the
  same status.
- A stream of reads to one die can hold back its oldest program or erase without bound
  (reads have priority and there is no aging).
- The front end can in principle deadlock if retries fill the last free entries of its
  scheduler-command queue (no per-die credits); no test reaches it.
- An uncorrectable sector whose failure shows only at the end of the Chien search (root
  count) has had its found bits flipped in the buffer; its data is never delivered.
- Metadata is written with every programmed sector and checked by the CRC on read, but not
  returned to the host.
- The program frame limit is logic in `idn_top` rather than in a unit; in boot (4 frames) it
  allows one undispatched program at a time, so boot programs do not merge into two-plane
  operations.
- The top-level test builds waive Verilator's lint and style warnings (`dv/top.mk`); the
  RTL itself is linted with `-Wall` by `make lint`.
- `rtl/chanseq/idn_seq_die_ctx.sv` is over 900 lines with one large next-state block, past
  the coding standard's limit of about 600 lines; it is not split yet.
- Not built yet: `make coverage` (90 % line and branch with exclusions; covergroups report
  per test only) and the 30-mutant table (`make mutants`).
- `make synth` covers the three codec units only (the datacenter top is too large for this
  machine: the codec alone is about 1.77 million cells). `make pnr` routes the three boot
  codec units; the whole boot top is 232,212 cells (past 40,000 cells, so unit by unit),
  and its other units have no unit wrappers yet; `make pnr-top` ran through clock tree synthesis but
  not routing. The gate-level Icarus test of the boot netlist has not been run.
- CI takes about 35 minutes on 8 cores against the ten-minute aim: the datacenter
  Verilator builds (codec and top, 3 to 12 minutes each) and the datacenter Yosys
  elaboration (about 5.5 minutes) dominate.

## Documents

`doc/`: architecture, interfaces, registers, each unit's microarchitecture (`doc/units/`),
test plan, synthesis.
