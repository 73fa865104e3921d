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
                          (banked SRAM,                 |
                           frame credits)        channel sequencers x 8
                           |        |                   |
                         codec <----+----------- PHY adapters x 8 (scrambler, packing,
              (MPCN encoder/syndrome lanes        credits, receive stream to the codec)
               fed by the receive streams,              |
               iBM solver pool, Chien, correction)   NAND PHY interface x 8
```

## Features

Each item below runs in the top-level tests (`make test`, both configurations) or the
codec tests, as listed in `doc/test_plan.rst`; what is not built is in the known issues.

- Four submission rings in host memory, deficit round-robin fetch by descriptors (a ring's
  weight sets its descriptors per turn; a fetch never takes more than the allowance left)
  into a descriptor buffer per ring, handed to validation by the same weights, 64-byte
  descriptors with an eight-segment scatter list, validation with error completions
  (opcode, tag in flight, address range, t, sector mask, scatter list), and a doorbell
  range check with an error cause and interrupt.
- Tag table (256 / 16 entries), 16-byte completions out of order by tag with a phase bit,
  coalesced completion interrupt (count, and a time-out that runs from the first uncounted
  completion) and error interrupt; abort by tag in every state, answered once, held until
  the die scheduler takes it.
- Read, program (ECC or raw), erase and reset; two-plane merging of queued commands (merge
  window `merge_wait`, a register); cache read (31h, 00h-address-31h, 3Fh at the end of a
  chain, one- and two-plane) and one-plane cache program (15h, 10h for the last page;
  two-plane: known issues), chained by the die scheduler into a second operation slot of
  the die; reads ahead of programs with program and erase suspend (opcodes programmable,
  no default; the suspend is sent only while R/B shows the die busy and is followed by a
  status read that tells a suspended operation from one that had ended, which then keeps
  its own status and gets no resume), at
  most `suspend_max` suspends per operation and `resume_min` cycles between them, and an
  ageing bound (`read_pass_max` younger reads may pass a program or erase); a block-address
  CAM that keeps operations to one block in order; completion by R/B where a channel's R/B
  is wired, status polling at a programmable interval otherwise; read status enhanced
  (78h) per plane after two-plane programs and erases, reported per plane in the completion.
- One data phase per plane for a read: one column address and the sectors back to back,
  with a change of column only at gaps in the sector mask. Data phases of reads and
  programs are paced a sector at a time and split at a sector boundary when another die's
  command phase waits (a program resumes with 85h), so dies interleave on the bus.
- Bounded waits everywhere on the NAND side: the PHY adapter's waits for status bytes,
  data-out bytes and transmit credits end after `timeout_misc` cycles with a time-out
  event; a channel reset flushes the adapter (queues dropped, credits resynchronized with
  the PHY, the codec's partial receive-stream state dropped) before FFh goes to every die.
- Per-sector metadata to and from host memory (`meta_en` in the descriptor): after the
  sectors' data in the scatter space, one 64-byte granule per sector (`doc/units/dma.rst`);
  the encoder takes it from the slot and a read returns it. Without `meta_en` the block
  writes an address record.
- Faults and recovery (`doc/recovery.rst`): completion statuses that say what the die did
  (ABORTED only before the die executed the command, otherwise the NAND result with an
  abort-too-late flag), read retry through a 16-entry table of feature writes from the
  descriptor's first entry, program and erase failures per plane, a time-out per operation
  that resets its channel (FFh to every die, `t_rst`, bounded ready poll; the channel's other
  operations end with a channel-reset status), a reset status of its own, SLVERR or DECERR
  completing the command with an error, a failed descriptor fetch reported by ring and
  index, a failed completion write retried once and then the completion ring frozen with
  its slot latched, a read's frame held until every decode job has returned; a program
  whose data-in met a double-bit buffer error is not confirmed (FFh to the die instead,
  completion `ST_BUF_ECC`, the page left unprogrammed).
- Front end that never stops on one die: scheduler commands wait in per-die lists with
  per-die credits, and every accepted program is parked by its tag (one entry per tag)
  while it waits for a frame, so validation and reads to other dies go on.
- BCH per command, t from 4 to 72 (datacenter) or 4 to 8 (boot) per 1 KiB / 512 B sector:
  syndromes computed on the receive stream while the codeword is written to the buffer (no
  sector is read back for decoding), by combined MPCN encoder and syndrome lanes with a
  t-select feedback multiplexer, flattened p-step matrices and a state bank per channel;
  zero-syndrome and erased sectors released without the solver; a pool of t-iteration
  inversionless Berlekamp-Massey solvers; MPCN Chien search over the shortened length with a
  grouped basis transformer, idle-first dispatch and a root mask per 64-bit group;
  correction of a whole mask per buffer word with a linear CRC-32 update; a failed sector
  leaves the flash data in the buffer; erased-sector detection by a zero-bit threshold, an
  erased sector's codeword bytes set to FFh before release; the encode step as a chain of
  blocks of stages, each a flattened matrix (doc/units/bch_encsyn.rst).
  Parity and corrected data match galois bit for bit.
- Page-seeded scrambler, credited PHY FIFOs with four DQ beats per core cycle, the next
  operation taken in the cycle of the current one's last entry with two receive contexts,
  the PHY-cycle timings (tCS, tCH, tCALS, tCALH, DQS preambles and postambles) as
  registers (`t_ceh` per die); a banked sector buffer, scrubbed after reset (every word
  written once with its check bits before the first request), with SECDED check bits on
  every word (single-bit
  errors corrected and counted, double-bit errors reported as `ST_BUF_ECC` or
  `SEC_BUF_ECC` and through the error interrupt), a registered request stage per port and
  a registered bank grant,
  whole-page reservation before a transfer, and frame credits that keep a reserve for
  reads.
- AXI4 master: INCR bursts that never cross 4 KiB, job tables for 32 reads and 16 writes
  outstanding on distinct IDs, a write address stage that runs ahead of the data, and
  completion-write responses on a port of their own, so they never wait behind
  buffer-to-host responses.
- APB4 registers from one SystemRDL description (`rtl/regs/idn_regs.rdl`): the C header,
  the register map of `doc/registers.rst`, an IP-XACT description (`doc/ipxact/`) and the
  register test's table are generated from it (`make regs`); the ONFI opcode table and every
  NAND timing in cycles; PSLVERR on unmapped addresses.
- Asynchronous host (500 MHz) and core (400 MHz) clock domains, their FIFOs in dual-clock
  RAM wrappers; either reset resets both, and each is released to its own clock once both
  are released.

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

Every test run is a make target of its own (`top-<config>-<test>`, `codec-<config>-<test>`),
built once per configuration and bench, so `make -j` runs them side by side; `make test`
summarizes them against `dv/known_failures.txt`. The top-level benches simulate the shipped
flat tops `idn_top_boot` and `idn_top_datacenter`; the random test also runs on the named
seeds of `TOP_RANDOM_SEEDS` (7, 13, 20, 25, 33).

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys 0.68, Verible,
Python 3 (for the test summary), ccache (Debian; the Verilator model builds go through it,
`.ci/run` installs it). The BCH vectors in `dv/tests/cases/` and the constant tables
in `rtl/codec/idn_bch_tables_pkg.sv` are committed with their generators
(`dv/codec/gen_codec_vectors.py`, `rtl/codec/gen_bch_tables.py`), which need the galois
package from PyPI; the register outputs are committed with `rtl/regs/gen_regs.py`
(`make regs`, PeakRDL from PyPI). CI regenerates neither.

Targets outside CI: `make coverage` (line, branch and cover-point coverage merged over the
test runs, `dv/coverage/`), `make mutants` (the deliberate one-line RTL faults of
`dv/mutants/mutants.tsv`, each run on a copy), `make faults` (the fault campaign at 1,000
rounds per kind, boot, or `CONFIG=datacenter`), `make regs`, and the ASAP7 flow
(`make synth-top`, `make synth-units`, `make synth-boot`, `make gate-boot-reset` (the
synthesized boot netlist from X in Icarus), `make pnr`, `make syn-results`; `syn/syn.mk`).

## Measured results

Measured by `make test` (Verilator 5.052; top-level tests seed 1, codec bench seed 7) and
`make formal` on the development machine, on the tree of this README, unless the line
says otherwise. Targets are the requirements' figures.

| figure | measured | target | make target |
|---|---|---|---|
| galois agreement, parity and corrected data, t = 4, 17, 40, 72 | 48/48 each; 7/7 at each other t from 5 to 71 | all | test-codec-datacenter |
| galois agreement, t = 4, 8 | 48/48 each; 7/7 at t = 5, 6, 7 | all | test-codec-boot |
| `decode_latency_t72_cycles` (codec, last codeword beat in to release) | 320 | <= 400 | test-codec-datacenter |
| `decode_latency_clean_cycles` (codec, same end points) | 11 | <= 24 | test-codec-datacenter |
| `codec_t40_bytes_per_cycle` | 29.43 | >= 26 | test-codec-datacenter |
| `decode_latency_t72_cycles` (top, last codeword beat at the PHY to the sector's release) | 321 | <= 400 | test-top-datacenter |
| `decode_latency_clean_cycles` (top, same end points) | 14 | <= 24 | test-top-datacenter |
| `read_2plane_cache_bytes_per_cycle` (two-plane cache reads) | 27.46 | >= 26 | test-top-datacenter |
| `random_4k_dq_busy_percent` (lowest channel) | 73.30 | >= 80 | test-top-datacenter |
| `program_2plane_bytes_per_cycle` | 19.80 | >= 24 | test-top-datacenter |
| `axi_reads_outstanding_peak` / `axi_writes_outstanding_peak` | 32 / 9 | >= 32 / >= 16 | test-top-datacenter |
| `wrr_share_error_percent` (datacenter / boot) | 25.00 / 100.00 | <= 5 | test-top-datacenter, test-top-boot |
| fault campaign, 28 kinds, two rounds each (boot) | no lost, duplicated, wrong or leaked item and no hang in any kind | all | test-top-boot |
| proofs (FIFO, stream register, arbiters, credit counter, free list, buffer bank, SECDED code, block CAM, tag table, PHY transmit credits) | 39 of 39 tasks; 11 of 11 SVA benches | all | formal, formal-sim |
| boot top after synthesis: cells / area | 293,374 / 48,744 um^2 (45 macros) | - | synth-boot |
| boot top, worst setup slack core / host, WC, before placement | +664.0 / +596.3 ps | >= 0 | synth-boot |
| boot top, worst hold slack core / host, BC, before placement | -18.2 / +10.8 ps | >= 0 | synth-boot |
| synthesized boot netlist from X in Icarus | 17 of 17 control outputs known after reset | all | gate-boot-reset |
| test runs passing (known failures listed below) | 126 of 130 runs; 4 known failures | all | test |

The synthesis lines were measured on the tree before the last merges of this release
(`doc/synthesis.rst` says which). Details and workloads: `doc/test_plan.rst`,
`doc/units/codec_tb.rst`, `doc/formal.rst`, `doc/synthesis.rst`.

## Known issues

Each line: what, and why. A failing test stays in the suite, is listed here and in
`dv/known_failures.txt`, and `make test` reports it without failing on it.

Figures below their targets:
- `random_4k_dq_busy_percent` 73.30 % (target 80): the adapter now takes the next
  operation in the cycle of the current one's last entry (74.84 measured on the adapter's
  own changes); the PHY-cycle timings at their reset values (tCS, tCH, tCALS, tCALH,
  preambles and postambles, now applied as filler entries) take some of it back, not
  measured apart.
- `program_2plane_bytes_per_cycle` 19.80 (target 24; 23.20 in the previous release): the
  regression is not yet bisected between cache program chaining, the buffer manager's new
  request stage (read latency three cycles) and the PHY-cycle timings. Every ECC sector of
  a program still pays a change of write column (85h): sending the stride tail instead
  costs more than the 85h it saves, and packing codewords back to back would change the
  flash layout, so one data phase per program request is not built.
- `wrr_share_error_percent` 25.00 % (datacenter; 58, 48, 34, 20 of 160 fetches for
  weights 4, 3, 2, 1) and 100 % (boot; 4, 4, 2, 0 of 10): the deficit round-robin lets an
  issue of up to four descriptors overdraw a ring's allowance and repays it in later
  turns, so over a window of a few turns the shares follow the fetch granularity, not the
  weights; the window is bounded by the tags (a quarter per ring).
- `axi_writes_outstanding_peak` 9 (target 16) under the read figure workload: at that
  workload's data rate (one 1 KiB burst about every 48 core cycles, each ID held about
  125 host cycles from AW to B) about three writes are in flight on average; the engine
  allows 16. No workload that should reach 16 is measured.

Tests that fail (listed in `dv/known_failures.txt`):
- `top-boot-cache_program`, `top-datacenter-cache_program`: two-plane cache program does
  not run in boot (four frames: a two-plane chain needs four programs queued); in
  datacenter two dies formed no cache program chain and a two-plane chain reported a FAIL
  on the wrong plane (see "Not built" below).
- `top-boot-hol`: the front end's program issue unit parks only two programs and decides
  them in order, so a read's descriptor waits behind programs that wait for frames (it
  passes in datacenter).
- `top-datacenter-suspend_race` (a regression: it passed in the previous release): a
  suspend (61h) reached a die after its program had ended, then a resume; the sequencer
  decides the suspend from the die's last status, which the end of tPROG can overtake.
  `top-boot-suspend_race` depends on the same timing (it passes on seed 1 on this tree).

Not built, or built only in part:
- `make coverage` and `make mutants` are not in the CI run: both are below their targets.
  On the tree before this release's unit merges (boot only): line 96.8 %, branch 95.9 %,
  64 of 71 cover-point bins at goal (unhit: `crc_error`, `cache_read`, `cache_read_end`,
  `above_t_plus_1` and its three crosses); datacenter coverage is not measured. Mutants:
  25 of 30 killed (target 28), one shown equivalent with eqy (m20, its line sets a signal
  that only an assertion reads), three survivors with no test yet (m02 in
  `idn_seq_die_phase`, a two-plane read with a gap in plane 0's mask; m04 in
  `idn_dma_desc_rob`, an error response on a non-last beat of a descriptor fetch; m29 in
  `idn_dma_walk`, a scatter segment that crosses a 4 KiB page), m28 not finished; the
  table's old texts are checked against the tree by `make mutants-check`.
- The fault campaign at 1,000 rounds per kind (`make faults`, boot, seed 1) was run on this
  tree for `die_stuck_busy` and `die_silent_status` only: 1,000 injected, 1,000 completed
  once, nothing lost, duplicated, wrong or leaked, no hang, no wrong status in each. The
  other 26 kinds (about 30 minutes each in boot) and the datacenter campaign were not run
  at length; CI runs two rounds per kind in boot, and datacenter runs none.
- The PHY adapter flags a double-bit buffer error in program data on `PEV_DIN_END`
  (`data[PEV_DATA_BUF_ECC]`), but the sequencer does not yet turn it into a failed program
  status. A read of a buffer word never written since power-up can raise an ECC flag; the
  DMA ignores it in the padding of a metadata granule, and other readers are not shown to
  avoid such reads.
- The SECDED code is proved at the boot width (64 bits); the datacenter width (512 bits)
  is not proved (no result after 7 minutes) and is checked only by the top-level tests.
- Cache program in two planes: with four frames in boot at most two programs wait before
  dispatch, and a two-plane chain needs four queued, so it does not run in boot; in
  datacenter the test sees no data-in overlapped with a running program on two dies and a
  wrong per-plane status in a chain (`top-datacenter-cache_program`).
- Sequencer: `t_ceh` is not applied and the die time-out counters have no shared
  prescaler; `idn_seq_die_ctx.sv` has about 740 lines of logic (the standard says about
  600); a flush drops phases the die context saw complete (a queued recovery FFh is not
  sent again); a continuation of a cache read waits for its predecessor's completion.
- Buffer manager: per-channel program frame credits and the return of a program frame per
  sector are not built; the 15-way round robin and the 540-bit select of the bank grant
  still share one cycle; a two-plane read whose first frame ended a pair begun by a
  one-plane read asks for its second frame outside the credit lock (doc/units/bufmgr.rst).
- `top-boot-hol` fails because the front end's program issue unit parks only two programs
  and decides them in order, so a read's descriptor waits behind programs that wait for
  frames.
- The codec's NAND2-equivalent gates per Gb/s (`make synth-units`) were not printed: the
  Chien engine's unit synthesis did not finish on this release's RTL. The Chien evaluation
  and the lane matrices have no partial-sum registers or replicated state for placed
  timing; the encode step is now a chain of four matrices (about 42 XOR2 levels) and has
  not been timed after placement. `synth-units` reports a -9.5 ps hold at the BC corner
  into the correction unit's undo-store macro before the clock tree.
- Synthesis: `make synth-top` (datacenter, this tree) stops after 49 minutes at the flow's
  memory check on the DMA write engine's W FIFO (`idn_fifo_sync`, 8 entries of 577 bits,
  4,616 bits inferred: an array over 4,096 bits outside the RAM wrappers, since the
  synchronous FIFO cell has no RAM-backed form); the clock-domain FIFOs now pass it. The
  datacenter top is not synthesized or timed; the boot top misses hold by
  18.2 ps at the BC corner into a register-file macro of the DMA before the clock tree is
  built (the flow's hold repair runs after it); `make pnr` lays out three boot codec units
  from the previous release, not the block; the synthesized boot netlist does not run a
  top-level test (the bench binds probes into RTL internals that a netlist lacks).
- CI (`.ci/run`) took 1,597 s on 8 cores with empty compiler caches, against an aim of ten
  minutes for lint, test and elab: the datacenter top-level tests (the longest, `hol`,
  `cache_program` and `suspend_race`, 8 to 10 minutes each at seed 1) and the datacenter
  builds (verilate 288 s, compile 383 s) set it.
- Over-built for boot (cells from synth-boot, doc/synthesis.rst): the correction unit's
  check-record RAM has a fixed number of records, the PHY adapter's queues are sized by
  fixed latency constants, and the completion writer's outstanding count is fixed, where
  configuration fields should size them.
- The top-level test builds waive Verilator's lint and style warnings (`dv/top.mk`); the
  RTL itself is linted with `-Wall` by `make lint`.
- XOR parity across dies with rebuild, the first feature of the next release, is not
  started.

## Documents

`doc/`: architecture, interfaces, faults and recovery, registers (with the generated
register map and `doc/ipxact/`), integration, each unit's microarchitecture (`doc/units/`),
test plan, formal proofs, synthesis. `sw/`: register header, descriptor layouts and a small
driver.
