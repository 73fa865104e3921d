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
  weight is its descriptors per turn) with descriptor prefetch, 64-byte descriptors with an
  eight-segment scatter list, validation with error completions (opcode, tag in flight,
  address range, t, sector mask, scatter list), and a doorbell range check with an error
  cause and interrupt.
- Tag table (256 / 16 entries), 16-byte completions out of order by tag with a phase bit,
  coalesced completion interrupt (count, and a time-out that runs from the first uncounted
  completion) and error interrupt; abort by tag in every state, answered once.
- Read, program (ECC or raw), erase and reset; two-plane merging of queued commands; reads
  ahead of programs with program and erase suspend (opcodes programmable, no default), at
  most `suspend_max` suspends per operation and `resume_min` cycles between them, and an
  ageing bound (`read_pass_max` younger reads may pass a program or erase); a block-address
  CAM that keeps operations to one block in order; completion by R/B where a channel's R/B
  is wired, status polling at a programmable interval otherwise; read status enhanced
  (78h) per plane after two-plane programs and erases, reported per plane in the completion.
- One data phase per plane for a read: one column address and the sectors back to back,
  with a change of column only at gaps in the sector mask.
- Faults and recovery (`doc/recovery.rst`): completion statuses that say what the die did
  (ABORTED only before the die executed the command, otherwise the NAND result with an
  abort-too-late flag), read retry through a 16-entry table of feature writes from the
  descriptor's first entry, program and erase failures per plane, a time-out per operation
  that resets its channel (FFh to every die, `t_rst`, bounded ready poll; the channel's other
  operations end with a channel-reset status), a reset status of its own, SLVERR or DECERR
  completing the command with an error, a failed descriptor fetch reported by ring and
  index, a failed completion write retried once and then the completion ring frozen with
  its slot latched, a read's frame held until every decode job has returned.
- Front end that never stops on one die: scheduler commands wait in per-die lists with
  per-die credits, and a program that waits for a frame is parked while validation goes on.
- BCH per command, t from 4 to 72 (datacenter) or 4 to 8 (boot) per 1 KiB / 512 B sector:
  syndromes computed on the receive stream while the codeword is written to the buffer (no
  sector is read back for decoding), by combined MPCN encoder and syndrome lanes with a
  t-select feedback multiplexer, flattened p-step matrices and a state bank per channel;
  zero-syndrome and erased sectors released without the solver; a pool of t-iteration
  inversionless Berlekamp-Massey solvers; MPCN Chien search over the shortened length with a
  grouped basis transformer, idle-first dispatch and a root mask per 64-bit group;
  correction of a whole mask per buffer word with a linear CRC-32 update; a failed sector
  leaves the flash data in the buffer; erased-sector detection by a zero-bit threshold.
  Parity and corrected data match galois bit for bit.
- Page-seeded scrambler, credited PHY FIFOs with four DQ beats per core cycle, a banked
  sector buffer that reserves a whole page before a transfer, and frame credits that keep
  a reserve for reads.
- AXI4 master: INCR bursts that never cross 4 KiB, job tables for 32 reads and 16 writes
  outstanding on distinct IDs, a write address stage that runs ahead of the data.
- APB4 registers from one SystemRDL description (`rtl/regs/idn_regs.rdl`): the C header,
  the register map of `doc/registers.rst`, an IP-XACT description (`doc/ipxact/`) and the
  register test's table are generated from it (`make regs`); the ONFI opcode table and every
  NAND timing in cycles; PSLVERR on unmapped addresses.
- Asynchronous host (500 MHz) and core (400 MHz) clock domains; either reset resets both,
  and each is released to its own clock once both are released.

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
Python 3 (for the test summary). The BCH vectors in `dv/tests/cases/` and the constant tables
in `rtl/codec/idn_bch_tables_pkg.sv` are committed with their generators
(`dv/codec/gen_codec_vectors.py`, `rtl/codec/gen_bch_tables.py`), which need the galois
package from PyPI; the register outputs are committed with `rtl/regs/gen_regs.py`
(`make regs`, PeakRDL from PyPI). CI regenerates neither.

Targets outside CI: `make coverage` (line, branch and cover-point coverage merged over the
test runs, `dv/coverage/`), `make mutants` (the deliberate one-line RTL faults of
`dv/mutants/mutants.tsv`, each run on a copy), `make faults` (the fault campaign at 1,000
rounds per kind), `make regs`, and the ASAP7 flow (`make synth`, `make synth-top`,
`make pnr`, `syn/syn.mk`).

## Measured results

Measured by `make test` (Verilator 5.052; top-level tests seed 1, codec bench seed 7) and
`make formal` on the development machine, on the tree of this README. Targets are the
requirements' figures.

| figure | measured | target | make target |
|---|---|---|---|
| galois agreement, parity and corrected data, t = 4, 17, 40, 72 | 48/48 each; 7/7 at each other t from 5 to 71 | all | test-codec-datacenter |
| galois agreement, t = 4, 8 | 48/48 each; 7/7 at t = 5, 6, 7 | all | test-codec-boot |
| `decode_latency_t72_cycles` (codec, last codeword beat in to release) | 320 | <= 400 | test-codec-datacenter |
| `decode_latency_clean_cycles` (codec, same end points) | 11 | <= 24 | test-codec-datacenter |
| `codec_t40_bytes_per_cycle` | 29.43 | >= 26 | test-codec-datacenter |
| `decode_latency_t72_cycles` (top, last beat at the PHY to the first host write) | 330.83 | <= 400 | test-top-datacenter |
| `decode_latency_clean_cycles` (top, same end points) | 25.83 | <= 24 | test-top-datacenter |
| `read_2plane_cache_bytes_per_cycle` | 21.25 | >= 26 | test-top-datacenter |
| `random_4k_dq_busy_percent` (lowest channel) | 73.45 | >= 80 | test-top-datacenter |
| `program_2plane_bytes_per_cycle` | 23.20 | >= 24 | test-top-datacenter |
| `axi_reads_outstanding_peak` / `axi_writes_outstanding_peak` | 32 / 8 | >= 32 / >= 16 | test-top-datacenter |
| `wrr_share_error_percent` (datacenter and boot) | 149.48 | <= 5 | test-top-datacenter, test-top-boot |
| proofs of FIFO, stream register, arbiters, credit counter, free list, buffer bank, block CAM | 31 of 31 tasks; 8 of 8 SVA benches | all | formal |
| test runs passing (known failures listed below) | 90 of 97 runs; 7 known failures | all | test |

Details and workloads: `doc/test_plan.rst`, `doc/units/codec_tb.rst`, `doc/formal.rst`;
synthesis and layout: `doc/synthesis.rst` and the known issues.

## Known issues

Each line: what, and why. A failing test stays in the suite, is listed here and in
`dv/known_failures.txt`, and `make test` reports it without failing on it.

Figures below their targets:
- `read_2plane_cache_bytes_per_cycle` 21.25 (target 26; 26.28 in the previous release):
  with each group of this release's changes applied alone to the previous release
  (`top-datacenter-fig_read_2plane`, seed 1), the scheduler and buffer-manager changes give
  20.81 and the others 26.28 to 26.73; the frame-credit unit (`idn_buf_credit`) or the die queue's new selects slow the
  two-plane reads, not yet found which. Cache read is not built either.
- `random_4k_dq_busy_percent` 73.45 % (target 80): cache read is not built and the PHY
  adapter leaves an idle cycle between operations.
- `program_2plane_bytes_per_cycle` 23.20 (target 24): every ECC sector of a program still
  pays a change of write column (85h); cache program is not built; program frame credits
  are global, not per channel, and program data is not fetched just in time per channel.
- Top-level `decode_latency_clean_cycles` 25.83 (target 24; `decode_latency_t72_cycles`
  330.83 meets its 400): the top-level test still measures from the last codeword beat at
  the PHY to the sector's first AXI write to the host, not to the sector's release to the
  front end that the specification defines (`doc/units/codec.rst`), so the DMA start and
  the buffer read for the host are inside it. The codec bench meets both targets (above).
- `wrr_share_error_percent` 149.48 % in both configurations (target 5): ring shares do not
  follow their weights with all four rings busy (120, 119, 119, 119 descriptors for weights
  4, 3, 2, 1 in boot); the cause is not analysed; per-ring descriptor buffers are not built
  and prefetch goes into one shared staging buffer in fetch order.
- `axi_writes_outstanding_peak` 8 (target 16) under the read figure workload; reads
  reach 32.

Tests that fail (listed in `dv/known_failures.txt`):
- `cache_read`, `cache_program` (both configurations): cache read (31h/3Fh,
  00h-address-31h) and cache program (15h) are not built in the sequencer, and the
  scheduler neither chains reads nor gives a die a second operation slot.
- `top-boot-faults`: the PHY adapter's waits for status and data bytes are not bounded and
  its flush input is not built, so a die silent in a status read or one that stops in
  data-out hangs its channel (the sequencer's own waits are bounded and its channel reset
  is built). In the CI run of the campaign (two rounds per kind, seed 1), 22 of its 25
  kinds show no lost, duplicated, wrong or leaked item (die stuck busy, with its channel
  reset, among them); die_silent_status and die_stop_data_out hang as above, and
  program_fail_plane0, the kind run next in the same simulation, lost 2 commands, not yet
  separated from the hung channel before it. The datacenter run of the campaign is not in `make test` (one round of every
  kind takes over 25 minutes of simulation).
- `top-boot-hol`: with four frames in boot, programs waiting for frames still delay a read to
  another die past the test's bound (it passes in datacenter).
- `top-boot-suspend_race`: depends on timing; a suspend (61h) can reach the die after tPROG
  ended, then a resume (seen on seed 1 on one merge of this release, passing on another).
- `codec-datacenter-reset`: the test's reset trigger counts lane buffer reads, which only
  encode jobs make since decoding moved to the receive stream, so the reset lands after
  every job is done; a reset in the middle of decoding is not exercised in datacenter.

Not built, or built only in part:
- The sector buffer has no SECDED check bits: `ST_BUF_ECC`, `SEC_BUF_ECC` and
  `REG_STAT_BUF_ECC` exist but nothing produces them.
- Per-sector metadata is written with every programmed sector and checked by the CRC on
  read, but not returned to the host.
- The registers `t_cs`, `t_ch`, `t_cals`, `t_calh`, `t_clr`, `t_ar`, `t_rpre`, `t_rpst`,
  `t_wpre`, `t_wpst`, `t_ceh`, `t_ww`, `t_rr`, `t_cbsy` and `t_rcbsy` are implemented in the
  register file but not used by the sequencer or the PHY adapter yet.
- A read that times out in data-out does not yet report its decode jobs and frame in its
  NAND completion (`nand_done_t.sec_jobs`, `frame`): the front end then releases the frame
  after the results it has seen; no test reaches it while the adapter's waits are unbounded.
- When the PHY adapter gets a flush, the codec has no flush of its receive stream yet, so a
  flush between a sector's last group and its job would pair a stale syndrome with the next
  job; the flush is not built, so it does not happen today.
- Buffer slots return per frame, not per sector; the buffer manager's request cycle (slot
  address, 15-way round robin, 540-bit select) is not pipelined.
- The two-plane merge window is fixed at 2,048 cycles (not a register): a lone program or
  erase at an idle die waits that long for its other-plane partner.
- A completion-write response can wait behind a buffer-to-host response the front end is
  not taking (one shared response port); no test reaches it. Once frozen, the completion
  ring stays frozen until reset. The answer to an abort of a tag not in flight has no
  register. The front end does not yet wait for the scheduler's abort ready (an assertion in
  `idn_top` fails if more than four aborts wait).
- Per-channel logic is still per die in the sequencer (opcode mux, codeword-length table,
  retry-table mux) and the time-out counters have no shared prescaler;
  `idn_seq_die_ctx.sv` is about 590 lines.
- The Chien evaluation and the lane matrices have no partial-sum registers or replicated
  state for placed timing; the encoder-area analysis against the reference paper's shared
  MPCN loops is not done. An erased sector's stray zero bits are not cleaned.
- `make coverage` is not in CI and fails: run in boot only (`make coverage CONFIGS=boot`) on
  the tree before the unit changes of this release were merged, line 97.1 % and branch
  96.1 %, but 62 of 71 cover-point bins reach their goals (cache reads, two-plane program
  and erase, `crc_error` completions and sectors above t+1 are unhit); it has not been run
  on this tree, and datacenter coverage is not measured.
- `make mutants` is not in CI: on the tree before the unit changes of this release were
  merged, 16 of 20 mutants run were killed (target 28 of 30); 10 were not run, the table's
  old texts have not been checked against this tree, and the 4 survivors (two in `idn_seq_die_ctx`, one in `idn_frontend`, one in
  `idn_fe_tagtab`) have no test that kills them and no equivalence proof.
- Proofs of the tag table's allocation and release and of the PHY adapter's credits are not
  written (the buffer bank arbiter and the block-address CAM are proved).
- Synthesis and layout: `make synth-top` (datacenter; run on this release before the receive-stream codec
  was merged) now stops at the flow's memory check on the AXI write-channel asynchronous
  FIFO of `idn_axi_cdc` (4,616 bits, an inferred array over 4,096 bits: the clock-domain
  FIFOs have no dual-clock RAM wrapper yet), after 30 minutes in Yosys; the datacenter top is
  not synthesized or timed. The unit wrapper of the encoder/syndrome lane
  (`syn/units/`) does not match the lane's new ports, so `make synth-units` does not build;
  the figures of `doc/synthesis.rst` are from the RTL of the previous release. `make pnr`
  lays out three boot codec units, not the block; the gate-level Icarus test of the boot
  netlist has not been run.
- CI takes 19 minutes on 8 cores (1,142 s for `.ci/run`; aim: ten minutes for lint, test
  and elab): the datacenter Yosys elaboration (`elab-datacenter`, 807 s) and the datacenter
  Verilator builds and figure tests dominate.
- The top-level test builds waive Verilator's lint and style warnings (`dv/top.mk`); the
  RTL itself is linted with `-Wall` by `make lint`.

## Documents

`doc/`: architecture, interfaces, faults and recovery, registers (with the generated
register map and `doc/ipxact/`), integration, each unit's microarchitecture (`doc/units/`),
test plan, formal proofs, synthesis. `sw/`: register header, descriptor layouts and a small
driver.
