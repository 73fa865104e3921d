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

- Four submission rings in host memory: a fetch that keeps every ring's descriptor buffer
  topped up (round robin over the rings with posted descriptors, whole jobs of up to
  `desc_prefetch` descriptors, 16 buffered per ring in datacenter), hand-over to
  validation by deficit round-robin on the ring weights in turns of up to `REG_ARB_BURST`
  descriptors, never overdrawn, and per-ring token-bucket bandwidth regulators
  (`REG_RING_RATE`, `REG_RING_BURST`, hard cap or work conserving, charged at hand-over by
  each command's data bytes); 64-byte descriptors with an eight-segment scatter list, validation with error completions
  (opcode, tag in flight, address range, t, sector mask, scatter list, XOR fields: a
  descriptor with any XOR field set completes `ST_XOR_ERROR`, since XOR parity is not built
  at the top), and a doorbell range check with an error cause and interrupt.
- Tag table (256 / 16 entries), 16-byte completions out of order by tag with a phase bit,
  coalesced completion interrupt (count, and a time-out that runs from the first uncounted
  completion) and error interrupt; abort by tag in every state, answered once, held as a
  pending bit per tag until the die scheduler takes it (a round-robin pick); an abort of a
  tag not yet in the tag table is held for that tag and applied when its descriptor is
  accepted (`ST_ABORTED`, nothing reaches the die), and `REG_STAT_ABORT_MISS` counts aborts
  that could be neither applied nor held; an abort of a tag whose completion is queued or
  written and not yet consumed (its slot between `REG_CPL_HEAD` and the tail) is late: it
  is neither applied nor held (`REG_STAT_ABORT_LATE`; a late abort of a queued completion
  sets that completion's `abort_late` bit), so it never aborts the tag's next command.
- SECDED check bits on every word of the tag table, the scheduler-command payload memory
  and the descriptor buffers: single-bit errors corrected and counted
  (`REG_STAT_CTRL_ECC`); a double-bit error ends its command `ST_CTRL_ECC` with
  `ERR_CTRL_ECC`, and a descriptor whose tag word is uncorrectable is dropped and reported
  (`REG_DESC_ERR`, `REG_STAT_DESC_DROP`). The tag table keeps second copies, each with its
  own check bits, of every tag's progress word and of the ring and descriptor index its
  completion carries: a double-bit error in one copy is taken from the other and
  rewritten, so it never leaves a tag busy and never gives a completion an untrusted ring
  or index. A record lost in both copies fail-stops the block: the command completes
  `ST_CTRL_ECC` with only its trusted fields, its tag is held busy until reset (no late
  response can reach a reuse of it), `STATUS.fatal` and `ERR_CTRL_FATAL` are raised and
  no descriptor is fetched until the block is reset; the commands in flight run on.
- Block order from acceptance (`idn_fe_order`): every accepted command joins the chain of
  its die and block when it is accepted, and is handed to the die scheduler only after every
  older command of that block, so a program waiting for its host data holds back the younger
  reads and erases of its block, and only those; a reset of a die is handed over only after
  every older command of that die, and the die's younger commands wait for it.
- Read, program (ECC or raw), erase and reset; two-plane merging of queued commands (merge
  window `merge_wait`, a register) while the opcode table has the commands it needs valid
  (reads 32h and 06h, programs 11h, erases D1h, both with 78h); cache read (31h, 00h-address-31h, 3Fh at the end of a
  chain, one- and two-plane) and one- and two-plane cache program (15h, 10h for the last
  page), the continuation offered by the die scheduler into a second operation slot of the
  die at any time while its predecessor is in flight and chained when it is there at the
  confirm (a program's last confirm waits off the bus up to `REG_CACHE_WAIT` cycles for
  its continuation while the front end holds a younger program of the die); while Change Read Column Enhanced (06h) is valid in the opcode table, every read's data
  out starts each plane with 06h, column, the op's row and E0h, so the plane and page are
  named whatever page a cache read step gave the die last, and 05h-E0h only changes the
  column within that plane; with 06h not valid every data out starts with 05h-E0h, and no
  two-plane read nor cache read step into the other plane is formed, so the die was last
  given a page of the op's own plane; a lone read at an idle die
  waits up to `read_merge_wait` for its other-plane partner; reads ahead of programs with program and erase suspend (opcodes programmable,
  no default; the suspend is sent only while R/B shows the die busy, and the status read
  after the suspend's busy decides: `SR_ARDY` low, suspended; otherwise the operation had
  ended and completes with that status (a FAIL kept) and gets no resume), at
  most `suspend_max` suspends per operation and `resume_min` cycles between them, and an
  ageing bound (`read_pass_max` younger reads may pass a program or erase); a block-address
  CAM that keeps operations to one block in order; completion by R/B where a channel's R/B
  is wired, status polling at a programmable interval otherwise, R/B cross-checked with the
  status register (a status read when R/B shows ready at the first poll and before a
  time-out on R/B; a die whose R/B disagrees is reported in `REG_RB_FAULT` and polled);
  read status enhanced
  (78h) per plane after two-plane programs and erases, reported per plane in the completion.
- Packed flash pages (`CFG.page_bytes`: 18,688 bytes per plane datacenter, 2,176 boot):
  sector s of a page at column s x `sector_pitch(t)`, the codeword at the command's t
  rounded up to 8 bytes (datacenter) or 4 (boot), so 1,112 bytes at t = 40; the pad
  bytes are FFh; the column and the scrambler's position on the page come from constant
  tables in the channel's op encoder, not a multiplier. One data phase per plane for a
  read or a program: one column address and the sectors back to back, each its pitch,
  with a change of column only at gaps in the sector mask. Data phases of reads and
  programs are paced a sector at a time and split at a sector boundary when another die's
  command phase waits (a program resumes with 85h), so dies interleave on the bus.
- Bounded waits everywhere on the NAND side: the PHY adapter's waits for status bytes,
  data-out bytes and transmit credits end after `timeout_misc` cycles with a time-out
  event; a channel reset flushes the adapter (queues dropped, credits resynchronized with
  the PHY, the codec's receive-stream state and unpaired records of the channel dropped
  and acknowledged by the codec, every step bounded by `timeout_misc` counted from that
  step's start, so a transmit-credit time-out that started the flush still gives the PHY
  `timeout_misc` cycles to return its credits, and only a credit wait that expires within
  the flush resynchronizes the count, reported as the error cause `ERR_FLUSH`; the count
  never exceeds the PHY FIFO's depth) before FFh goes to every die. The flush reaches the
  adapter's units one cycle after its request, from registers, so no path runs from an
  adapter input to an adapter output.
- Per-sector metadata to and from host memory (`meta_en` in the descriptor): after the
  sectors' data in the scatter space, one 64-byte granule per sector (`doc/units/dma.rst`);
  the encoder takes it from the slot and a read returns it. Without `meta_en` the block
  writes an address record.
- Faults and recovery (`doc/recovery.rst`): completion statuses that say what the die did
  (ABORTED only before the die executed the command, otherwise the NAND result with an
  abort-too-late flag), read retry through a 16-entry table of feature writes from the
  descriptor's first entry (the completion's `retries` count the retries whose array read
  reached the die, whatever ended them afterwards; a retry ended before its read was sent,
  by a feature-write time-out, a channel reset, an abort or an offline die, is not
  counted), program and erase
  failures per plane, a time-out per operation
  that resets its die alone (FFh under its CE, `t_rst`, bounded ready poll; the channel's
  other dies keep working), a channel reset (flush, FFh to every die, the others' operations
  end with a channel-reset status) only for faults of the bus itself (status or data bytes,
  transmit credits), a die whose recovery reset fails taken offline (`REG_DIE_OFFLINE`,
  error cause; its commands complete `ST_DIE_OFFLINE` with no bus cycle; `REG_DIE_ONLINE`
  resets it and brings it back), with `REG_RECOV_CTRL.reset_lun` RESET LUN (FAh and the
  row) instead of FFh for a die's own time-out, the retry feature's default written after
  every recovery reset, a read cut by a channel reset issued again for its sectors not yet
  delivered up to `REG_RECOV_CTRL.reissue_max` times (`REG_STAT_REISSUE`; programs and
  erases cut by it complete `ST_CHAN_RESET`), a reset status of its own, SLVERR or DECERR
  completing the command with an error, an AXI response time-out (`REG_TIMEOUT_AXI`: the
  transfer's command completes `ST_AXI_TIMEOUT`, `ERR_AXI_TIMEOUT`, the ID kept out of use
  until its late response comes and is dropped), bounded AXI waits besides (the
  address and write-data ready waits timed at the host side of the clock bridge against
  the same register and reported in `REG_AXI_STALL` with `ERR_AXI_STALL`, never abandoned
  since AXI keeps a valid until its handshake; a job that waits past it for a free AXI ID ends as timed out, so a host that
  never answers stops only the transfers it holds), a failed descriptor fetch reported by
  ring and index, a failed completion write retried once and then the completion ring frozen with
  its slot latched, a read's frame held until every decode job has returned; a program
  whose data-in met a double-bit buffer error is not confirmed (FFh to the die instead,
  completion `ST_BUF_ECC`, the page left unprogrammed).
- Front end that never stops on one die: scheduler commands wait in per-die lists with
  per-die credits, and every accepted program is parked by its tag in a list of its die
  (one entry per tag) until its die has program frame credit, so validation, reads and
  programs to other dies go on. Buffer frames by credit (`doc/units/bufmgr.rst`): program
  frames per die (`prog_die_frames`) within a program pool, a read share that programs
  never hold, one request for one or two frames granted whole, no lock between requests.
- BCH per command, t from 4 to 72 (datacenter) or 4 to 8 (boot) per 1 KiB / 512 B sector:
  syndromes computed on the receive stream while the codeword is written to the buffer (no
  sector is read back for decoding), each decode sector numbered per channel on the receive
  stream and its decode job, the number kept with its syndrome and check records and
  compared at pairing (a sector cut after the codec closed it gets a discard job; a job
  that does not pair is answered `SEC_PAIR_ERR`, completed `ST_PAIR_ERROR`, never
  corrected or delivered, and raises `ERR_CODEC_PAIR`; a job answered during its
  channel's flush is marked flushed instead, and its read is issued again like any read a
  channel reset cut, never completed `ST_PAIR_ERROR`); dispatch by class (raw, encode,
  release and solver jobs each gated by their destination's room before arbitration) and a
  register slice on each receive stream; by combined MPCN encoder and syndrome lanes with a
  t-select feedback multiplexer, flattened p-step matrices and a state bank per channel;
  zero-syndrome sectors released without the solver; a pool of t-iteration
  inversionless Berlekamp-Massey solvers; MPCN Chien search over the shortened length with a
  grouped basis transformer, idle-first dispatch and a root mask per 64-bit group;
  correction of a whole mask per buffer word with a linear CRC-32 update; a failed sector
  leaves the flash data in the buffer; erased-sector detection by a zero-bit threshold
  among the sectors that fail to decode (a sector that decodes, clean or corrected with
  its CRC good, is never reported erased, whatever its zero bits), an erased sector's
  codeword bytes set to FFh before release; corrected bits counted (completion counts and
  `REG_STAT_CORR`) for clean and corrected sectors only; the encode blocks pipelined one
  block per cycle in the message phase and each parity word in two steps; the encode step
  as a chain of
  blocks of stages, each a flattened matrix (doc/units/bch_encsyn.rst).
  Parity and corrected data match galois bit for bit.
- Page-seeded scrambler, credited PHY FIFOs with four DQ beats per core cycle, the next
  operation taken in the cycle of the current one's last entry with two receive contexts,
  the PHY-cycle timings (tCS, tCH, tCALS, tCALH, tCLR and tAR counted in entries from
  CLE and ALE low to the read strobe, DQS preambles and postambles) as registers (`t_ceh`
  per die); a banked sector buffer, scrubbed after reset (every word
  written once with its check bits before the first request), with SECDED check bits on
  every word (single-bit
  errors corrected and counted, double-bit errors reported as `ST_BUF_ECC` or
  `SEC_BUF_ECC` and through the error interrupt), a registered request stage per port and
  a registered bank grant,
  whole-page reservation before a transfer (a read's frames granted whole in one
  request), and frame credits: programs not yet through data-in hold at most two frames
  per die and never the read share.
- AXI4 master: INCR bursts that never cross 4 KiB, 32 reads and 16 writes outstanding on
  distinct IDs, a write address stage that runs ahead of the data, job entries and a write
  ID kept for completion writes (data writes never hold every entry, so a completion always
  gets out), completion-write responses on a port of their own, and whole completions (on
  the 64-bit bus the beat with the phase bit is written after the response of the other
  beat; on the 512-bit bus an entry is one beat), completion writes served ahead of data
  writes in the address stage, and a response time-out per transaction (`REG_TIMEOUT_AXI`)
  whose late response is dropped while its ID stays reserved. The AXI ready waits
  (ARREADY, AWREADY, WREADY) are timed at the host side of the clock bridge in host
  cycles and reported in `REG_AXI_STALL` (`ERR_AXI_STALL`), never abandoned; a
  transaction's response time-out starts only once the host has taken it (a read's
  address; a write's address and last data beat), counted at the host side and crossed
  Gray-coded, so nothing still queued in the bridge is timed as a missing response.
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
| blocks x pages per die (page bits) | 2,048 x 512 (9) | 1,024 x 64 (6) |
| PHY transmit FIFO (`phy_tx_credits`) | 8 entries | 8 entries |

Both are `idn_cfg_pkg::CFG_DATACENTER` and `idn_cfg_pkg::CFG_BOOT`; the flat-port tops are
`idn_top_datacenter` and `idn_top_boot` (`rtl/idn_datacenter.f`, `rtl/idn_boot.f`).

## Build and test

On a fresh machine with the EDA tools of the list below on PATH, set-up is one command
(`.ci/run` makes the same installs where a package is missing):

```
sudo apt-get update && sudo apt-get install -y make gcc g++ ccache python3 python3-venv clang
```

A program and a read through the whole block (boot configuration: an erase, every page of
a block programmed and read back against the reference model, each command printed with
its die, cycles and status), and then the tests:

```
make run-boot
make -k -j$(nproc) ci
```

The second line is the test command (what CI runs, through `.ci/run`): `lint` (with
`lint-sw`, the driver built as C99 and C11 for three architectures), `test`, `elab`,
`formal`, `formal-sim`, `coverage-boot` and `coverage-datacenter` (line and branch
coverage of each configuration, 90 % each), `coverage` (the cover-point goals over both
configurations) and `make mutants` (the one-line RTL faults of `dv/mutants/mutants.tsv`,
at least 28 of 30 killed or proved equivalent). The test builds carry line, branch and cover-point
coverage, and the coverage targets merge the data the test runs wrote, so coverage costs
no second set of runs;
`TOP_COVERAGE= CODEC_COVERAGE= XOR_COVERAGE=` builds without it while iterating. `TRACE=1` on any
test target writes an FST waveform of that run into a traced build folder of its own
(`build/top_<config>_trace/`, `build/codec_<config>_trace/`); `TOP_ARGS=+IDN_VERBOSE=1`
prints every command posted, every NAND array operation and every completion. The
top-level benches are compiled from the shipped file lists `rtl/idn_<config>.f`.

Every test run is a make target of its own (`top-<config>-<test>`, `codec-<config>-<test>`,
`xor-<config>-<test>` for the XOR unit's bench), built once per configuration and bench,
so `make -j` runs them side by side; `make test`
summarizes them against `dv/figures.txt` (the figures each test must print, with their
targets) and `dv/known_failures.txt` (known failures with the error lines they print,
figures below target with their best values). The top-level benches simulate the shipped
flat tops `idn_top_boot` and `idn_top_datacenter`; the tests whose outcome rests on timing
(`TOP_RANDOM_TESTS`: `random`, `read_merge`, `cache_late`, `axi_timeout`, `reissue`,
`suspend_latency`, `credit_late_flush`, `credit_lost_flush`, `abort_retry_count`) also run on the named seeds of `TOP_RANDOM_SEEDS` (7, 13, 20, 25, 33):
in boot in `make test`, in datacenter in `make seeds` (outside CI; those 30 datacenter runs
were more than a third of the datacenter simulation time of CI, and each of the tests runs
in datacenter in `make test` on seed 1; doc/test_plan.rst, "Seeds"). The broadened random test `random_full`
(aborts, suspends, AXI errors, PHY jitter and credit delay, retries from a wrapping first
entry, shared blocks, one reset pin alone under traffic) runs on the first 4 of the 20
named seeds of `TOP_FULL_SEEDS` in boot in `make test` (none in datacenter, for
CI time), on all 20 in both configurations in
`make random-20`. The fault campaign (47 kinds, `doc/test_plan.rst`) runs in `make test`,
each kind in a simulation of its own: two rounds per kind in boot, one in datacenter.
The RAMs as they would be taped out (the RAM wrappers' ASAP7 macro tiling with the
macro models of `rtl/common/tech/asap7`) run smoke, random and prog_read_errors in both
configurations in `make test` (`top-<config>_macro-<test>`, builds of their own). The C
driver of `sw/` runs against the RTL in the test `driver` (both configurations): its own
functions bring the block up, post on the four rings and reap by phase bit, with its
register accesses served by the APB agent through DPI-C. `make mutants` applies each
one-line RTL fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs it against
its test in boot (a mutant whose line is proved unreachable, m07, is judged by its proof,
`formal-idn_sched_dieq`); it fails below 28 of 30 killed or proved.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys 0.68, Verible,
Python 3 (for the test summary), ccache (Debian; the Verilator model builds go through it,
`.ci/run` installs it). The BCH vectors in `dv/tests/cases/` and the constant tables
in `rtl/codec/idn_bch_tables_pkg.sv` are committed with their generators
(`dv/codec/gen_codec_vectors.py`, `rtl/codec/gen_bch_tables.py`), which need the galois
package from PyPI; the register outputs are committed with `rtl/regs/gen_regs.py`
(`make regs`, PeakRDL from PyPI). CI regenerates neither.

Targets outside CI: `make seeds` (the timing-dependent tests on every `TOP_RANDOM_SEEDS`
in datacenter), `make random-20` (`random_full` on its 20 named seeds, both
configurations), `make faults` (the fault campaign at 1,000
rounds per kind, boot, or `CONFIG=datacenter`), `make regs`, and the ASAP7 flow
(`make synth` (every datacenter unit once, the top summed over instances), `make
synth-top`, `make synth-units`, `make synth-boot`, `make gate-boot-reset` (the
synthesized boot netlist from X in Icarus), `make gate-boot-test` (the boot netlist under the
top-level bench), `make pnr`, `make syn-results`; `syn/syn.mk`).

## Measured results

Measured on the development machine (8 cores) by one run of the CI command (`.ci/run`:
`make ci`, Verilator 5.052, coverage builds; top-level tests seed 1, codec bench seed 7) on
a clean clone of this tree before its last commits, which change only documents (2,899 s,
cold compiler cache). Every check of that run passed: 366 of 366 test runs, lint, elab,
formal and formal-sim, the coverage targets and make mutants. Targets are the requirements'
figures; the
figures each test must print and their targets are in `dv/figures.txt`, and `make test`
fails on a figure past its target unless `dv/known_failures.txt` lists it. The throughput
windows are steady state as doc/test_plan.rst ("Figures") defines them, counted at the
block's AXI and PHY ports.

| figure | measured | target | make target |
|---|---|---|---|
| galois agreement, parity and corrected data, t = 4, 17, 40, 72 | 48/48 each; 7/7 at each other t from 5 to 71 | all | test-codec-datacenter |
| galois agreement, t = 4, 8 | 48/48 each; 7/7 at t = 5, 6, 7 | all | test-codec-boot |
| `decode_latency_t72_cycles` (codec, last codeword beat in to release) | 322 | <= 400 | codec-datacenter-latency |
| `decode_latency_clean_cycles` (codec, same end points) | 12 | <= 24 | codec-datacenter-latency |
| `decode_latency_clean_loaded_cycles` (a clean sector behind solver-bound t = 72 sectors) | 12 | <= 24 | codec-datacenter-clean_loaded |
| `codec_t40_bytes_per_cycle` | 29.23 | >= 26 | codec-datacenter-throughput |
| `decode_latency_t72_cycles` (top, last codeword beat at the PHY to the sector's release) | 323 | <= 400 | top-datacenter-fig_decode_latency |
| `decode_latency_clean_cycles` (top, same end points) | 15 | <= 24 | top-datacenter-fig_decode_latency |
| `read_2plane_cache_bytes_per_cycle` (corrected data at the AXI write responses, steady window; DQ data ceiling at the t = 40 pitch 29.47) | 28.88 (28.39 first post to last completion) | >= 26 | top-datacenter-fig_read_2plane |
| `random_4k_dq_busy_percent` (lowest channel) | 82.55 (data beats alone 82.28) | >= 80 | top-datacenter-fig_random_4k |
| `program_2plane_bytes_per_cycle` (AXI bytes into the buffers, steady window) | 27.30 (27.44 completed, 25.40 first post to last completion) | >= 24 | top-datacenter-fig_program_2plane |
| `axi_reads_outstanding_peak` / `axi_writes_outstanding_peak` (writes: host-write saturation, every write ID counted) | 32 / 16 (15.56 on average over the steady window) | >= 32 / >= 16 | top-datacenter-fig_program_2plane, top-datacenter-fig_axi_writes |
| `wrr_share_error_percent` (shares at the hand-over to validation, weights 4:3:2:1, bursts of 2, 2,000 hand-overs; boot printed) | 0.00 (boot 26.25) | <= 5 | top-datacenter-fig_wrr, top-boot-fig_wrr |
| `ring_cap_error_percent` (caps of 10, 20 and 30 % of the data rate, and a capped ring alone; boot printed) | 0.57 (boot 1.59) | <= 5 | top-datacenter-ring_regulators, top-boot-ring_regulators |
| two-plane cache program (15h) in both configurations | forms on every die of `cache_program` | all | top-datacenter-cache_program, top-boot-cache_program |
| fault campaign, 47 kinds, two rounds each (boot) and one (datacenter) | no lost, duplicated, wrong or leaked item, no hang and no wrong status in any of the 94 `faults:` lines | all | test |
| fail-stop on a progress word lost in both copies | `ctrl_fatal` passes in both configurations | all | top-<config>-ctrl_fatal |
| AXI ready holds (ARREADY, AWREADY, WREADY) and IDs held | `axi_stall` passes every case in both configurations | all | top-<config>-axi_stall |
| the C driver against the RTL (bring-up, four rings, 36 commands past a completion-ring wrap, data compared) | passes in both configurations | all | top-boot-driver, top-datacenter-driver |
| RAMs as taped out (ASAP7 macro tiling and models): smoke, random, prog_read_errors | 6 of 6 runs pass | all | top-<config>_macro-* |
| XOR unit bench (stripes, rebuild, errors, reset; seeds 1, 7, 13) | 16 of 16 runs pass | all | test (xor-datacenter-*, xor-boot-*) |
| proofs (FIFO, stream register, arbiters, credit counter, free list, buffer frame credits, buffer bank, SECDED code at 64 and 512 bits, block CAM, tag table, die queue ageing counts, PHY transmit credits) | 55 of 55 tasks; 14 of 14 SVA benches | all | formal, formal-sim |
| coverage, line / branch, boot | 97.2 % / 96.4 % | >= 90 % / >= 90 % | coverage-boot |
| coverage, line / branch, datacenter | 96.6 % / 95.8 % | >= 90 % / >= 90 % | coverage-datacenter |
| cover-point bins at goal (both configurations merged) | 89 of 89 | all | coverage |
| mutants killed or proved (of 30; two waived as equivalent) | 28: 27 killed, m07 proved unreachable | >= 28 | mutants |
| unit synthesis, worst WC setup slack, datacenter, every unit with the current constraints | codec's own logic +71.3 ps, die scheduler +124.0, front end +128.8, channel sequencer +244.2, PHY adapter +297.3, DMA +407.6 core / +617.4 host, correction +436.8, buffer manager +440.6, encoder and syndrome lane +540.9, XOR unit +855.8 (not in the top), register file +922.6 core / +579.1 host, Chien engine +1,052.2, solver +1,279.7 (the first four run again on this tree); 3,442,159 cells summed by syn-dc-table before that, 3,445,574 by addition of the four new rows | >= 0 | synth-unit-<unit>, syn-dc-table |
| `codec_nand2_gates_per_gbps` | 49,240 (every codec unit's report of this tree, the CI run's `codec_t40_bytes_per_cycle`; datapath units alone 44,112) | aim <= 30,000 | syn-codec-gates |
| test runs passing (known failures listed below) | 366 of 366 in the CI run | all | test |
| defect mended on this tree, with tests that fail on the RTL before it: a read retry counted in `retries` when its attempt ended before its array read reached the die (its feature write timed out, a channel reset cut it); a retry whose own array read timed out still counts | `retry_feat_hang` (fails before: retries 1 for 0), `retry_cut_reset` (rounds b, c fail before), `retry_read_hang` pass in both configurations; the scoreboard's retry-step check decided 15,519 read completions of the CI run (140 with a retry step), none wrong | all | top-<config>-<test> |
| CI (`.ci/run`, 8 cores, cold compiler cache, make mutants included) | 2,899 s | aim 1,800 s | .ci/run |

Details and workloads: `doc/test_plan.rst`, `doc/units/codec_tb.rst`, `doc/formal.rst`,
`doc/synthesis.rst`.

## Known issues

Each line: what, and why. A failing test stays in the suite, is listed here and in
`dv/known_failures.txt` (with the error lines it is expected to print), and `make test`
reports it without failing on it; a figure below its target is listed there with its
best value. `make test` fails on any other error line, on a listed test that passes, on a
declared figure that is not printed, and on a figure past its target that is not listed
(`dv/figures.txt`).

What stands between this tree and release 1.0: XOR parity at the top, copyback,
2 KiB sectors over GF(2^15) and eight beats per cycle at the PHY interface (the next
release's features, not built except the XOR unit on its own bench); the figures, failing
tests and open hazards below; the sign-off items not met (layout of the boot units, of the
codec's own logic and of the top's glue, routed hold at the ports, the codec area aim, the fault campaign at length, boot
sizing).

Figures and sign-off targets missed:
- `codec_nand2_gates_per_gbps` (aim 30,000 or fewer): the four codec datapath units
  (lanes, solvers, Chien, correction) give 44,112 and with the codec's own logic 49,240
  (`make syn-codec-gates` on every codec unit's synthesis report of this tree and the
  CI run's `codec_t40_bytes_per_cycle` of 29.23).
  The Chien engines' grouped basis transformers are the largest part: engines of 40
  coefficient slots paired for t above 40 are designed (doc/units/chien.rst, about 36,600
  expected) but not built.
- CI time: the aim of half an hour on 8 cores with coverage and mutants is not met
  (figure in the results above; `make mutants` alone took 3,006 s at `-j3` beside other
  builds); a two-core run was not measured.
- `make pnr` gives no release pass: its closing check (`make pnr-release`) names every
  part of the boot top and fails while any is not laid out: the codec's own logic (about
  25,000 cells in boot; its datapath units are black boxes without a LEF view, no
  abstracts are built) and the top's own cells (3,178 in boot: reset and interrupt
  synchronizers inside `idn_top` itself, which no unit wrapper holds without an RTL split)
  are not laid out by the flow. Of the units, with the current constraints: three pass,
  `make pnr-unit-bufmgr` fails in the clock tree (below), `regfile` was stopped in
  detailed routing, and `chan_seq`, `corr`, `phy_adapter`, `dma`, `die_sched` and
  `frontend` were not run.

Tests that fail (listed in `dv/known_failures.txt`):
- None in `make test` on this tree (`dv/known_failures.txt` lists no entry). `random_full`
  passes on its 20 named seeds in boot (`make random-20`'s boot runs); the firmware model
  hands a reaped tag out again only after its `REG_CPL_HEAD` write, so a test's abort of
  the tag's next command is never a late abort of the old completion.

Data integrity, hangs and resources (found by reading the RTL, by probe tests or by the
development runs; no failing test unless said):
- Fail-stop: after a record lost in both copies the held tag and its frames return only
  with a reset of the block, and programs of a die whose frame credit it held wait until
  then; an uncorrectable static word is not rewritten (a rewrite would make it trusted),
  it is reported once. The test `ctrl_fatal` reaches the progress-word case; no committed
  test reaches the static word with its copy both lost.
- Block order: one reset per die can be pending; a second reset of the same die waits in
  validation and holds up every ring behind it (bounded by the older commands of its die);
  a reset waits behind older programs still fetching host data. No committed test reaches
  a held reset. A program or erase behind a read of its block waits for the read's tag
  release, not for its NAND completion.
- AXI: an ID whose late response never comes stays reserved until reset; with every ID of
  an engine held that way every later job of that engine ends timed out (descriptor
  fetches dropped, completions failed and the completion ring frozen). A valid the host
  never accepts keeps that channel blocked for good (reported once in `REG_AXI_STALL`);
  the ID waits behind it are timed only while every transaction of the engine has been
  taken by the host, so they are not ended either.
- Channel flush: the tail of a flush whose drain or end step expired (jobs still reaching
  the codec after `flush_done`) is bounded by the front end taking codec results (in turn
  bounded by the AXI time-outs), not by `timeout_misc`, and a data-out on that channel
  waits for it; no committed test lets a drain or end step expire with jobs queued, so
  `PAIR_FLUSHED`, the re-issue of a read whose die finished and the tail ran only in unit
  probes. A decode job whose number is too low fails the next sector as well (answered
  `SEC_PAIR_ERR`, never dropped silently).
- R/B: R/B that goes high too early after showing busy ends a read's wait with no status
  read (the cross-check reads status at the first poll and before a time-out only).
- Cache program: the program-pending hint cannot tell whether the pending program is the
  running program's next page, so a confirm can wait up to `REG_CACHE_WAIT` cycles for
  nothing. Cache programs are at most two pages long. No test ends a confirm wait by a
  flush, an abort or a buffer error. A continuation's program phase asks for the bus as a
  control phase and splits other dies' data phases; its effect on mixed datacenter traffic
  was not measured.
- While AXI write responses are held, a data-write job in the front end's DMA job register
  keeps a completion write behind it in the front end's merge (bounded by the AXI time-out),
  and a die's data-out stops behind the read data waiting to be written.
- Frame credits: a request the credit unit has taken and that waits for frames holds up
  every request behind it until a frame returns; the front end takes one program at a
  time.
- A sector waiting for a solver holds its lane's syndrome output, so it blocks the other
  channel of that lane.
- A bus fault that persists makes every recovery poll of its channel fail, so every die of
  the channel goes offline; they come back only through `REG_DIE_ONLINE`.
- A read re-issued after a channel reset does not keep the cut attempt's frames. No test
  reaches a read cut more often than `reissue_max`, nor a re-issue cut during its
  data-out.
- The XOR accumulators carry no check bits (the XOR unit is not in the top).
- Erased sectors: a sector whose zero bits are at or below `ERASED_THRESH` and that fails
  to decode reads ERASED (its codeword bytes FFh) and is not retried, so a programmed
  sector with few zero bits and more than t errors reads ERASED, not UNCORRECTABLE (the
  rule decides on the zero count among failing sectors). Erased sectors go through the
  solver and the Chien search: measured with a probe of the codec (not a committed test),
  last lane read to response 202 to 362 cycles in datacenter for t = 4 to 72 (54 to 66
  under the earlier rule that released them without the solver), 464 to 487 in boot; a
  scan of erased pages occupies the solvers like a corrected read.
- Late aborts: the late-abort filter takes a completion through a register and counts it
  as queued in that cycle (asserted equal to the per-tag view without the register in
  every cycle); no committed test is known to place an abort in that cycle. Bench: tests
  that pick a tag themselves instead of through the firmware model's `alloc_tag`
  (`ring_base`, `ctrl_ecc`) can still reuse a tag before the reaper's `REG_CPL_HEAD`
  write, which would make their abort a late one by the contract.
- Statistics: `REG_STAT_CORR` keeps the corrected bits of a command whose record was lost
  in both copies, whose completion reports none.
- Retry count: a retry counts once the sequencer has proof that its array read reached the
  die (a status byte or R/B low in the busy wait after its confirm, or an adapter time-out
  with read bytes owed). A channel reset that lands after the confirm was handed to the
  PHY adapter and before that proof leaves the retry uncounted although the PHY may still
  play the confirm (the die then gets FFh, which ends the array read, and no data of it is
  transferred). On a two-plane read, R/B low in tDBSY after 32h would be taken as the
  proof should the `t_dbsy` register be shorter than the die's tDBSY (not checked).
- Bench, retries: the reference model predicts no retries for a read that ends TIMEOUT or
  CHAN_RESET and takes every cut attempt as one array read, so `retry_feat_hang`,
  `retry_read_hang` and `retry_cut_reset` carry those expectations from the specification;
  the scoreboard's retry-step check (every read completion, from the die models' logs)
  skips what it cannot decide (another retried read of the row in the window, a feature
  value of none or two of the command's steps, the last step's reads cut by a channel
  reset before a proof) and prints its count per run. `retry_slverr` and the fault kind
  `slverr_during_retry` end on their first attempt (the SLVERR stops the command before a
  retry reaches the die); SLVERR during a retry is run by `slverr_after_retry` and
  `faults_slverr_after_retry_start`.
- PHY credits: a PHY that holds its transmit credits longer than the time-out plus the
  flush's own wait is taken as empty while it still holds entries, so the count can run
  ahead of the PHY FIFO's free space (the PHY interface has no flush); a credit returned at
  a full count is not counted (an assertion flags it in simulation only). The flush's first
  cycle (the request seen, its registered copy not yet) takes no op because only the
  adapter's own time-out starts a channel reset (asserted); a channel reset with another
  cause would need the request taken at once. In `credit_late_flush` the second program of
  each round was always still queued at the reset, so a program ended `ST_CHAN_RESET` by it
  was not reached there.
- Opcode table: the valid bits are taken as static while operations run (the scheduler
  registers what they allow; assertions check it); a bit changed with operations in flight
  is not handled. With 06h not valid, reads that alternate planes neither pair nor chain
  (boot `fig_read_2plane` workload with 06h cleared: 1.36 against 1.88 bytes per cycle, a
  probe, not a committed test); with 78h not valid no program or erase pairs. The die
  model decodes the fixed ONFI opcode bytes: a valid entry rewritten with another byte is
  an unknown command to it. The die model checks the plane of a 05h-E0h and of a 06h-E0h
  data out; data read straight after 31h or 3Fh, or by 00h after a status read, is not
  checked against the last addressed plane, 78h does not count as addressing a plane, and
  81h is not modelled.
- The fault campaign at 1,000 rounds per kind (`make faults`) was not run on this tree;
  CI runs two rounds per kind in boot and one in datacenter (47 kinds).
- Ring service: `fig_wrr` measures the shares on one-sector reads that validation refuses
  (t = 0), so that every ring stays topped up from its own tag pool; with commands that
  run on the dies every tag is in flight and the shares follow the tag pools. In boot
  (16 tags, 64-bit AXI) the fetch, not the arbiter, bounds the hand-over rate, so the boot
  share figure shows the fetch order (printed, no target). A hand-over made under the
  work-conserving rule is not charged to the ring's bucket (the contract is silent).

Timing, area and sign-off:
- Unit synthesis (`make synth-unit-<unit>`, doc/synthesis.rst): every datacenter unit
  passes with the current constraints (port minimum delay 0, BUFx2 drive, 3.898 fF load,
  2,000 ps bound into every synchronizer), worst WC setup slack: the codec's own logic
  +71.3 ps (a port-to-port path, the least margin), the die scheduler +124.0, the front end
  +128.8, the channel sequencer +244.2 (its R/B input +323.9), the PHY adapter +297.3, the
  DMA +407.6 core / +617.4 host, the correction unit +436.8, the buffer manager +440.6, the
  encoder and syndrome lane +540.9, the XOR unit +855.8 (not in the top), the register
  file +922.6 core / +579.1 host, the Chien engine +1,052.2, the solver +1,279.7 (the die
  scheduler, front end, channel sequencer and PHY adapter run again on this tree, the
  others on an earlier tree with the same RTL); `make syn-dc-table` summed the datacenter
  top to 3,442,159 cells and 689,469 um^2 (the top level's own cells left out) before the
  four were run again and was not run since (its build folder held only their reports):
  by addition of their new rows the sum is 3,445,574 cells. Before placement two high-fanout nets
  set the die scheduler's figures (an input at fanout 258, the registered two-plane read
  enable at fanout 195). Paths between units are not timed.
- Hold: the synthesis targets gate on setup at WC and BC and print hold before the clock
  tree as pre-CTS hold without gating on it (layout gates on routed hold). With the ports'
  minimum delay of 0 it is negative from input ports by up to -34.7 ps into flops and
  -62.8 ps into macro data pins (DMA), besides register-to-macro paths up to -21.9 ps; all
  left to the flow's hold repair after the clock tree, which was not run on these units.
- Constant tables: the channel sequencer's tables (`idn_seq_op_enc`, up to 2,048 x 16
  bits) are inferred as ROMs; the flow's memory limit is raised to the largest table only
  for the designs that hold them, and every synthesis target fails on an inferred RAM
  over 4,096 bits (`syn/ram_check.py`). `make synth-boot`, `make synth-top` and `make
  pnr-unit-chan_seq` were not run with that setting.
- Layout, boot units on this tree (doc/synthesis.rst): `make pnr-unit-bch_encsyn`,
  `pnr-unit-chien` and `pnr-unit-kes_ibm` pass (0 router violations; routed WC setup /
  BC hold +247.7 / +18.4 ps, +1,076.4 / +17.3, +847.3 / +26.4; input-port hold repaired).
  `make pnr-unit-bufmgr` fails: hold repair after the clock tree stops at the flow's
  buffer limit with -248.5 ps left. Its input ports carry a minimum delay of 0 while the
  clock reaches its registers 177 to 336 ps late, so every flop loaded from a port through
  one cell must absorb the whole insertion delay (1,624 endpoints); a minimum input delay
  that counts the launching register's own clock latency would be the constraint change,
  not made. `make pnr-unit-regfile` was stopped in detailed routing (3,689 violations left
  in its second iteration), the other six units were not run.
- Gate level: `make gate-boot-reset` and `make gate-boot-test` passed on an earlier tree,
  with the netlist's cells replaced by their liberty functions for Verilator (not proved
  equivalent to the platform's cell models; the Icarus reset run cross-checks it); not run
  on this tree.
- Boot sized by its configuration: the boot top was 336,712 cells after synthesis on an
  earlier tree (aim 150,000 or fewer); the PHY adapter's queues are sized by fixed latency
  constants and the die queues carry per-die select logic. Every die context (32 in
  datacenter) carries a full phase engine (one engine per channel is not built).
- Style: `idn_frontend.sv`, `idn_sched_dieq.sv`, `idn_seq_die_flow.sv`,
  `idn_seq_die_phase.sv`, `idn_fe_flow.sv`, `idn_seq_die_ctx.sv` and `idn_dma_rd.sv` are
  past the coding standard's split guideline of about 600 lines of logic; `duplicates`
  still lists port-list and declaration shapes repeated inside rtl/dma; the tag table
  repeats its RAM, encoder and decoder block four times.
- The SECDED code at the datacenter width is proved in three parts; that they compose to
  the whole property is argued in doc/formal.rst, not machine-checked. The SECDED decoder's
  parity tree was changed on this tree and checked equivalent to the earlier one at four
  widths by a Yosys check outside the repository, and by the SECDED proofs of `make
  formal`. Cycle bounds on waits are checked in the bench only.
- Sequencer: the die time-outs count 256-cycle ticks of a prescaler per channel, so a
  time-out ends up to 511 cycles after its register's count, 256 more per suspend (never
  before it).
- `random_full` runs in boot only in `make test` (4 seeds); in datacenter seed 13 was run
  once outside it (`make top-datacenter-random_full-s13`, passed, 111 s of simulation
  after the build) and no other seed.

## Documents

`doc/`: architecture, interfaces, faults and recovery, registers (with the generated
register map and `doc/ipxact/`), integration, each unit's microarchitecture (`doc/units/`),
test plan, formal proofs, synthesis. `sw/`: register header, descriptor layouts and a small
polled driver (C99 and C11; barriers for Arm A64, RISC-V and x86-64, `make lint-sw`), run
against the RTL by the top-level test `driver` through DPI-C (doc/integration.rst).
