Top-level test plan
===================

This plan maps the features and corner cases of the specification to the top-level tests
of ``dv/top`` and to their cover points, and states the exact workload of each acceptance
figure. The unit bench of the codec has its own document (``doc/units/codec_tb.rst``).
Everything below is written from the specification (``doc/interfaces.rst``,
``doc/registers.rst``, ``doc/architecture.rst``); expected values come from the
environment's reference model, never from the design.

Environment
-----------

Layers, one class per file in ``dv/top`` (package ``idn_dv_pkg``, configuration and struct
types in ``idn_dv_cfg_pkg``):

* Models at the block's ports. ``idn_phy_model`` per channel: transmit FIFO of
  ``phy_tx_credits`` entries, one entry played per core cycle, one credit per played entry,
  read bytes returned ``rx_latency`` (3) cycles after their entry, packed from beat 0, in
  request order. Receive-timing knobs set by tests (``idn_env::set_rx_timing``): the bytes
  due in a cycle split over two or more cycles (``rx_split_pct``), pauses of up to
  ``rx_pause_max`` cycles inside a data phase (``rx_pause_pct``), and the pair mode, in
  which channels 2k and 2k+1 hold their due bytes (at most 24 cycles) until both deliver in
  the same cycle; held bytes drain at up to four per cycle, in order. A byte that a silent
  die does not drive is never returned. An entry holds its FIFO slot from its push until
  its credit is returned (or lost, below); a push while ``phy_tx_credits`` slots are held
  (an overflow of the PHY's FIFO, a push without a credit) is an error in every test.
  Transmit-hold fault (``hold_tx``, set by tests): over a window of cycles the FIFO stalls
  (nothing played, no credit returned; the held entries then play one per cycle, each with
  its credit), or the credits of the entries played are lost (``credit_lost``, which the
  PHY checker counts as returned);
  decodes command, address and data cycles for the die selected by CE and checks every
  timing register as a minimum (``t_wc``, ``t_adl``, ``t_whr``, ``t_rhw``, ``t_wb``,
  ``t_ccs``, ``t_rr``, ``t_feat``; ``t_dbsy`` as the dies' dummy busy), and ``t_clr`` and
  ``t_ar`` as the register map defines them (tCLR: CLE low to RE low; tAR: ALE low to RE
  low), in played entries: from the first entry with CLE (ALE) low after a command
  (address) cycle to the die's next read strobe, whatever cycles come between (``t_clr``
  for status after 70h and data out after E0h, also after 78h-address; ``t_ar`` for
  status after 78h-address and data out after 05h-address-E0h); a cycle with no entry to
  play keeps the levels of the last entry. The bench programs ``T_CALH``, ``T_CLR`` and ``T_AR`` at
  their reset values (2, 4, 4) unless a test sets them; ``randomize_values`` leaves them
  there. ``idn_nand_die``:
  sparse page array (``CFG.page_bytes`` bytes, erased 0xFF; every column address of a read,
  program or column change must be a sector start of a packed page, a multiple of
  ``pack_bytes``, inside the page), page and cache
  registers per plane, busy timers (tR, tPROG, tBERS per die, set per test), R/B, status
  register (RDY bit 6, ARDY bit 5, FAILC bit 1, FAIL bit 0, and per plane for read status
  enhanced 78h with its three-cycle row address), the ONFI commands of the opcode table,
  suspend and resume with opcodes chosen by the test, a log of every feature write, bit flips
  applied to the stored bytes as the array reads them (on every read, or on the first k
  reads only), program and erase status failures per row (so per plane), and die faults:
  stuck busy until reset, silent from its next status read until reset (drives no byte),
  stopping after a given number of bytes of its next data-out, and a hang of a read
  retry's step: the set features that writes a chosen value stays busy until reset
  (``feat_hang_armed``), or the array read after it does (``read_hang_armed``). ONFI
  rules checked: a command other than status, reset or suspend to a busy die; while a
  cache read runs in
  the array (RDY high, ARDY low) only status, column changes, 31h, 3Fh, a random cache read
  (00h-address-31h, or 00h-address-32h first for two planes) and reset; while a cache
  program runs in the array only status, the next 80h-data-15h/10h and reset (a plain
  program or erase in the array accepts status and reset only); cache program: 15h is
  ready again after tCBSY, 10h after the array is done, and a confirm that arrives while
  the previous page still programs waits for it; a sequential cache read past the block's
  last page; 31h or 3Fh with no page read open; a 78h read before its three address
  cycles; a program confirm (10h, 11h, 15h) or a two-cycle change write column (85h) with no
  data-in open, as after a reset that ended a data-in; the plane of a data out: the die
  keeps the plane it last had addressed by a row (00h-address-30h/31h/32h, 06h-address-E0h,
  60h-D0h/D1h, 80h, 85h with a row) and the page in each plane's cache register, and a
  Change Read Column 05h-E0h (which names no plane) whose data would come from the other
  plane than the last addressed one (the cache register just loaded by a cache read step
  whose 00h-address-31h named the other plane) is a rule error, the die then outputting the
  last addressed plane's cache register (so the scoreboard sees the wrong data too;
  ``n_chg_rcol_wrong_plane``); Change Read Column Enhanced 06h-E0h selects the plane of its
  row, and a row that is not the page in that plane's cache register is a rule error.
  Opcode table: the die models know the block's opcode table through
  ``idn_opc_table``, the environment's copy of it, at the register map's reset values
  (suspend and resume without a default) and updated by an APB monitor on every write the
  block completes on its register port, whoever makes it (the firmware driver, a test, the
  C driver over DPI-C), back to the reset values while the block's reset is asserted; a
  command byte that is the opcode of a not-valid entry and of no valid entry is a rule
  error and is not executed (its address, data-in and confirm cycles are ignored;
  ``n_opc_refused``).
  Reset (FFh) after a program's
  data-in without its confirm clears the page register and leaves the page as it was
  (counted per row, ``n_din_reset``, ``din_reset_rows``; a reset that ends a program or
  erase in the array is counted apart, ``n_reset_abort``). Suspend: taken only while a
  program or erase runs in the array (busy for tSUS, then RDY high with ARDY low until the
  resume); a suspend that finds no program or erase running (its tPROG or tBERS already
  ended) is ignored as a real die ignores it, the die stays ready and its status keeps the
  operation's FAIL bits (``n_suspend_idle``); a resume with nothing suspended is a rule
  error. Statistics per die: cache reads by kind (sequential, random, two-plane, 3Fh, and
  one-plane random cache read steps whose row lies in the other plane than the prior op's
  page, ``n_cache_plane_switch``),
  cache programs and those whose data-in overlapped a running program, 78h reads, suspends
  per operation and the shortest resumed interval, and a log of the planes and failed
  planes of the last program of each row and erase of each block. ``idn_axi_slave``: sparse host memory, latency random
  in a range or fixed, ready and valid gaps, SLVERR/DECERR by address range or at random,
  class checks of the master (4 KiB, INCR full width, WLAST, outstanding bursts, distinct IDs,
  writes only into posted read buffers and the completion ring).
* Drivers. ``idn_apb_driver`` (APB4, host clock) and ``idn_fw_driver`` (register
  programming, descriptors and scatter lists in host memory, four rings and doorbells,
  completion reaping by phase bit with REG_CPL_HEAD write-back, a reaped tag handed out
  again only after that write, interrupt edge counting).
* Reference. ``idn_ref_model`` predicts every completion (tag, status, failed and erased
  masks, corrected counts and retries where determined), every delivered byte and every
  programmed page, from its own BCH encoder (``idn_bch_ref``: GF(2^m) from the
  configuration's primitive polynomial, minimal polynomials from the cyclotomic cosets,
  serial division by g_t(x)), CRC-32/BZIP2 (``idn_crc32_ref``) and scrambler
  (``idn_scrambler_ref``).
* Checks. ``idn_scoreboard`` (every completion against its prediction, every byte of each
  delivered sector in host memory, also under UNCORRECTABLE and CRC_ERROR, the
  corrected-bit counts of every read that completed with its sector results, whatever its
  status, the host bytes of failed and erased sectors (never copied) and of a rejected
  descriptor's buffer unchanged from the firmware's fill pattern, each programmed page on
  the die, exactly one completion per posted descriptor, nothing pending at the end; with
  ``check_plane_fail``, ``cpl_t.plane_fail`` of program and erase completions against the
  die's operation log; on every read completion of every test, ``cpl_t.retries`` against
  the highest retry step of the die's array reads of the command's row in its life, each
  at the step of the read-retry feature value in force (a re-issue reads again at its
  step), skipped and counted by reason where the die's logs cannot tell (another read of
  the row at a retry step in the window, a value of no step or of two, a last step's read
  met by a channel reset before a data out or a second status read), with one ``sb:
  retries checked`` line per run; a descriptor
  the model rejects gets no write permission in the AXI model, so any DMA write into its
  buffer is an error),
  the end-of-test resource check of ``idn_env`` (every test that runs the block: after the
  last completion, within 4,000 cycles, the buffer manager's free-frame count equals the
  number of frames and no tag is busy in the tag table; read through ``idn_dv_res_probe``,
  bound into ``idn_bufmgr`` and ``idn_fe_tagtab``, since no status register shows them),
  the cycle watchdog of ``idn_env``,
  and concurrent SVA bound to the interfaces: ``idn_axi_checker``, ``idn_apb_checker``,
  ``idn_phy_checker``.
* Probes inside the block (bound from ``idn_dv_binds``; the bench observes these points
  inside the DUT, by ``bind``, because the specification's end points are internal):
  ``idn_dv_rel_probe`` on the codec response port of ``idn_top`` (``codec_rsp_valid``,
  ``codec_rsp_ready``, ``codec_rsp``: a sector released to the front end) logs each
  handshake with its time, tag, sector and mode for the decode latency figures, and turns
  an armed buffer bit flip into a request for one word of the released sector's slot (bank
  and row by the buffer's address mapping); ``idn_dv_buf_flip``, bound into every
  ``idn_ram_1p`` and active only in the sector buffer's bank RAMs (instance path
  ``gen_bank[b].u_bank.u_ram``), flips one or two random bits of that row of the RAM
  model's array, check bits included. ``idn_dv_res_probe`` as above.
* Coverage. ``idn_coverage``: ``cg_cpl`` (status, opcode, raw, retries), ``cg_sector``
  (errors per sector against t: clean, below t, t, t+1, above; crossed with t_min, middle,
  t_max), ``cg_nand`` (NAND commands seen on the buses), ``cg_event`` (suspend, time-out,
  abort, AXI error, doorbell error, retry feature write, reset under traffic, completion ring
  wrap, completion and error interrupts, a single- and a double-bit buffer flip applied, an
  abort burst past the scheduler's abort queue; ``cache_plane_switch``: a one-plane
  random cache read step whose row lies in the other plane than the prior op's page,
  sampled by the environment in the cycle a die model counts one in
  ``n_cache_plane_switch``; ``clr_beyond_whr``: a read strobe checked
  against ``t_clr`` where ``t_clr`` exceeds ``t_whr - t_calh``; ``ar_status_enhanced``: a
  read status enhanced byte checked against ``t_ar``, both sampled in the cycle after the
  PHY model counted them; ``abort_retry_dropped`` and ``abort_retry_read``: an abort of a
  read written after its first attempt's array read, the die then reading no retry, or one,
  sampled by ``abort_retry_count``; ``chg_rcol_enh_off``: a Change Read Column 05h-E0h a
  die model took while the opcode table's ``OPC_CHG_RCOL_ENH`` entry is not valid, sampled
  by the environment in the cycle the die counts it in ``n_chg_rcol_enh_off``). ``cg_cpl``
  has a bin for ``ST_BUF_ECC``;
  ``cg_nand`` has bins for 15h (cache program) and 78h (read status enhanced). Each point is
  sampled only when its event happens: a NAND command in the cycle the PHY model decodes
  it on the bus (the suspend bin on the suspend opcode there), and four ``cg_event`` bins
  where the RTL shows the event, counted by ``idn_dv_cov_probe`` bound into the unit
  (``dv/top/idn_dv_binds.sv``) and sampled in that cycle: ``t_change_solver_busy`` (the
  solver pool ``idn_kes_pool`` takes a sector whose t differs from the last one taken while
  a solver is busy), ``suspend_near_timeout`` (in a die context ``idn_seq_die_ctx``,
  a read waiting to suspend the die's program or erase, which waits busy, and the
  operation time-out rise within 32 cycles of each other),
  ``axi_error_in_retry`` and ``abort_in_data_out`` (at the tag table's update stage: an
  event that sets the AXI error of a command with retries, a decoded sector of a busy tag
  whose abort bit is set). Two ``cg_event`` bins are sampled by the credit tests:
  ``credits_back_in_flush`` (a channel reset after a transmit-credit time-out whose flush
  got every owed credit back within its wait) and ``credits_resync_in_flush`` (one whose
  flush's credit wait expired and resynchronized the count, ``ERR_FLUSH``). Reported with
  ``get_inst_coverage()`` at the end of every test;
  every bin has a goal in ``dv/coverage/cover_goals.txt``.

Every test runs from random initial state (``--x-assign unique --x-initial unique``,
``+verilator+rand+reset+2``) on a fixed seed (``TOP_SEED``, default 1), with assertions on.
Named seeds of the timing-dependent tests (``TOP_RANDOM_TESTS``): each also runs on seeds
7, 13, 20, 25 and 33 (``TOP_RANDOM_SEEDS`` in ``dv/top.mk``), as ``<test>-s<seed>``, in
boot in ``make test`` and in datacenter in ``make seeds`` (section "Seeds").
``random_full`` runs only on named seeds, as ``random_full-s<seed>``: the 20 of
``TOP_FULL_SEEDS`` (1 2 3 5 8 13 21 34 55 89 101 211 307 401 503 601 701 809 907 997) in
``make random-20`` (both configurations), the first ``TOP_FULL_CI_boot`` (4) of them in
boot in ``make test`` (``TOP_FULL_CI_datacenter`` is 0: a datacenter run had not ended
after 25 minutes).
Data comes from ``$urandom``; ``randomize()`` is not used. ``make test-top-datacenter`` and
``make test-top-boot`` build under ``build/top_<config>/`` and run the lists of
``dv/top.mk``. The design is compiled from the configuration's shipped file list
(``rtl/idn_<config>.f``); ``make lint-tb-<config>`` (part of ``make lint``) lints the bench
with ``-Wall`` and the waivers of ``lint/tb.vlt``, each with its reason.

Waveforms and verbose runs:

- ``TRACE=1`` on any top-level or codec test target (``top-<config>-<test>``,
  ``test-top-<config>``, ``codec-<config>-<test>``, ``test-codec-<config>``, ``faults-<kind>``,
  ``run-boot``) builds a traced model in its own folder (``build/top_<config>_trace/``,
  ``build/codec_<config>_trace/``) and writes one FST waveform per run there,
  ``<run>.fst``, of every signal of the bench from time 0; its results go to
  ``build/results_trace/``, so the normal build and its results are untouched. Example:
  ``make TRACE=1 top-boot-smoke``, then ``gtkwave build/top_boot_trace/smoke.fst``.
- ``TOP_ARGS=+IDN_VERBOSE=1`` makes the top-level bench print one ``VERBOSE:`` line per
  command posted (tag, opcode, die, block, page, ring, core cycle), per NAND array
  operation a die model starts (die, kind, rows, core cycle, busy cycles) and per
  completion reaped (tag, status, die, core cycles from post to reap).
- ``make run-boot`` runs the test ``block_walk`` in the boot configuration with
  ``+IDN_VERBOSE=1``: an erase of one block, a program of each of its pages in order, then a
  read of each page, each checked against the reference model; it prints the commands and
  completions and fails unless the test passes.

Features and corner cases
-------------------------

Status: *exists* means the test is written and runs in both configurations unless noted;
results of the latest run are in the section "Results" below. *Not yet* means no test
checks it.

============================================ ========================= ==================== =========
feature or corner case                       test                      cover point          status
============================================ ========================= ==================== =========
reference CRC-32 and BCH against galois      ref_selftest              (none)               exists
die model commands, ONFI rules and faults    die_selftest              (none)               exists
program then read, one page, t_min           smoke                     cg_cpl.success       exists
erase, program and read of a whole block     block_walk (run-boot)     (directed)           exists
program/read at t = t_min, middle, t_max     prog_read_errors          cg_sector.cp_t       exists
0, 1, t-1, t errors corrected, counts        prog_read_errors          cg_sector.cp_err     exists
t+1 errors never delivered as clean          prog_read_errors, random  cg_sector t_plus_1   exists
errors in parity only                        prog_read_errors          (directed)           exists
errors in the last partial beat / lane word  prog_read_errors          (directed)           exists
flips in parity pad bits ignored             prog_read_errors          (directed)           exists
t changing between back-to-back sectors      mixed_t                   x_err_t              exists
failed and erased masks, max/total counts    prog_read_errors, random  cg_cpl               exists
erase, two-plane erase, read as ERASED       erase                     cg_nand.erase(2p)    exists
erased detection with flips below threshold  erase                     cg_cpl.erased        exists
programmed sector with few zero bits (all    programmed_ff             cg_cpl.success       exists
FFh data and metadata) delivered, corrected
threshold decides only failed sectors:       programmed_ff (d), (e)    cg_cpl.erased        exists
t+1 errors below it ERASED, erased pages
raw program and raw read                     raw                       cg_cpl.cp_raw        exists
every validation code                        bad_desc                  cg_cpl.bad_*         exists
failed descriptor reaches no other unit      bad_desc (PHY activity)   (directed)           exists
doorbell past ring size, ERR_CAUSE, irq_err  doorbell_err              cg_event.doorbell    exists
W1C of ERR_CAUSE and IRQ_STATUS              doorbell_err              (directed)           exists
completion interrupt                         doorbell_err              cg_event.irq_cpl     exists
SLVERR and DECERR on data transfers          axi_error                 cg_cpl.axi_error     exists
read retry through the feature table         retry                     cg_event.retry_feat  exists
retry exhausted, retry_max 0                 retry                     cg_cpl.cp_retries    exists
SLVERR during a retry                        retry_slverr              cg_cpl.axi_error     exists
program and erase status FAIL                status_fail               cg_cpl.*_fail        exists
die time-out, die reset, recovery            status_fail               cg_cpl.timeout       exists
read suspends a program (suspend/resume)     suspend (a)               cg_event.suspend     exists
read suspends a program, time-out at once    suspend (b)               cg_event.timeout     exists
abort of a queued command                    abort (a)                 cg_cpl.aborted       exists
abort mid data-out                           abort (b)                 cg_event.abort       exists
abort during tR, tPROG, tBERS                abort (c), (d), (e)       cg_event.abort       exists
reset under traffic                          reset_traffic             cg_event.reset       exists
four rings, weights, random mix, backpress.  random                    cg_cpl, cg_nand      exists
random stream with aborts, suspends, AXI     random_full               cg_event.*           exists
errors, PHY jitter, credit delay, retries
from a wrapping first entry, shared blocks
one reset pin alone under traffic            random_full               cg_event.reset       exists
random NAND timing registers, R/B polling    random                    (knobs)              exists
two-plane read/program merge                 fig_read_2plane, fig_pr.. cg_nand 2-plane      exists
cache read (31h/3Fh)                         cache_read (a), (b)       cg_nand 31h, 3Fh     exists *
random cache read (00h-address-31h)          cache_read (c)            die n_cache_random   exists *
no sequential cache read past a block's end  cache_read (d)            (die rule)           exists *
one-plane cache read steps alternating       cache_read_plane_switch   cg_event.cache_plan. exists
planes: prior page's data out names its
plane (06h); 05h-E0h there a die rule error
cache program 15h, last page 10h, tCBSY      cache_program             cg_nand 15h          exists *
two-plane cache program                      cache_program (b)         die n_prog_2plane    exists *
per-plane status (78h), plane_fail           plane_status              die n_status_enh     exists *
suspend as tPROG ends keeps its own status   suspend_race              cg_event.suspend     exists *
suspend after tPROG ended ignored by the die die_selftest,             (die counter)        exists
                                             suspend_race
program data-in with a double-bit buffer     prog_buf_ecc              cg_event.buf_flip_d. exists *
error: BUF_ECC, page unprogrammed, FFh
reads cannot livelock a program (limits)     suspend_aging             cg_event.suspend     exists *
time-out in the same cycle as a suspend      suspend_timeout           cg_event.timeout     exists
read waiting to suspend at a time-out        suspend_near_timeout      cg_event.susp_near.. exists
head of line: programs of one die, reads     hol                       (directed)           exists *
fault campaign, per fault kind               faults_<kind>             cg_event.*           exists *
single-bit buffer error corrected, counted   faults_buf_flip_single    cg_event.buf_flip_s. exists *
double-bit buffer error: BUF_ECC, ERR_CAUSE  faults_buf_flip_double    cg_event.buf_flip_d. exists *
aborts past the scheduler's abort queue      faults_abort_burst        cg_event.abort_burst exists *
corrected counts under a failing status      prog_read_errors, retry   (check)              exists
delivered sectors under UNCORR / CRC_ERROR   prog_read_errors, random  (check)              exists
failed and erased sectors not copied         prog_read_errors, erase   (check)              exists
rejected descriptor: no DMA write            bad_desc                  (check)              exists
status FAIL on either plane in a cache chain cache_program (c), (d)    die n_prog_cache_end exists *
host metadata to and from the host buffer    meta                      (directed)           exists
PHY receive timing (split, pauses, pairs)    rx_timing                 (knob statistics)    exists
all frames free, no tag busy at test end     every test                (check)              exists
change read column 05h/06h-E0h               reads (05h: gaps, splits) cg_nand              exists
change write column 85h                      all programs              cg_nand              exists
AXI: 4 KiB, IDs, outstanding, handshakes     every test (SVA, class)   (assertions)         exists
APB4 handshake                               every test (SVA)          (assertions)         exists
PHY credits, strobes, timing registers       every test (SVA, model)   (assertions)         exists
tCLR and tAR past t_whr and t_ccs (T_CALH    t_clr_ar                  cg_event.clr_beyond. exists
2-6, T_CLR, T_AR 20-40), cache and 2-plane                             cg_event.ar_status..
read retries counted as the die read them    abort_retry_count         cg_event.abort_ret.. exists
after an abort between attempts
a retry cut by a channel reset: retries      retry_cut_reset           (die log)            exists
count only retry reads that reached the die
retry whose feature write times out: not     retry_feat_hang           (directed)           exists
counted, TIMEOUT, die reset alone, default
retry whose array read times out: counted    retry_read_hang           (directed)           exists
one-plane reads with 06h and 32h (31h and    opc_rcol_enh_off          cg_event.chg_rcol_e. exists
3Fh in a phase) not valid: SUCCESS, no 06h
or 32h on the bus
programs and erases of both planes with      opc_two_plane_off         cg_cpl.*_fail        exists
11h, D1h, 78h not valid: one-plane results
scrambler on (key) and data layout           every ECC test            (always on)          exists
completion ring wrap and phase               random (ring of 16)       cg_event.cpl_wrap    exists
scrambler disabled (CTRL bit 1 clear)        smoke (second part)       (directed)           exists
read ID 90h, get features EEh                none                      none                 not yet
AXI error on descriptor fetch (ERR_CAUSE 1)  axi_meta_error (b)        cg_event.axi_error   exists
AXI error on completion write (ERR_CAUSE 2)  axi_meta_error (a)        cg_event.axi_error   exists
completion ring full (block must wait)       random (slow reaper)      (seed dependent)     exists
interrupt coalescing count and time-out      irq_coal                  cg_event.irq_cpl     exists
weighted round-robin shares between rings    fig_wrr                   (figure)             exists
per-ring bandwidth regulators                ring_regulators           (figure)             exists
fail-stop on a progress word lost twice      ctrl_fatal                (directed)           exists
packed flash pages (pitch, pads, raw at t)   ref_selftest, raw, all    (directed)           exists
register reset values, access, PSLVERR       regs                      (map table)          exists
AXI outstanding peaks (read, program loads)  fig_read_2plane, fig_pr.. (figure)             exists
STAT_CORR (corrected bits total) equals the  stat_corr, mixed_t, meta  cg_sector t_plus_1   exists
sum of the completions' total corrected
STAT_CPL, CFG_INFO, STATUS.IDLE              irq_coal                  (directed)           exists
erase suspend                                suspend (c)               cg_event.suspend     exists
block order from acceptance, one doorbell    order_same_block          (die log)            exists *
block-order insert during a chain event      order_chain_collide       (die log)            exists *
abort before the descriptor is fetched       abort_before_fetch        cg_event.abort       exists *
completion writes never starved by B2H       cpl_wr_deadlock           (directed)           exists *
phase bit never before the rest of an entry  cpl_whole                 (host memory check)  exists *
XOR fields refused (ST_XOR_ERROR)            xor_fields_refused        (directed)           exists *
completion written after its data's B        every test                (check)              exists
die time-out resets that die alone           die_timeout_local         (directed)           exists +
time-outs on two dies, on two channels       die_timeout_local         (directed)           exists +
die offline after a failed reset, back       die_offline               (directed)           exists +
flush in each phase of a decode sector       flush_decode_phases       (directed)           exists +
read re-issued after a flush, SUCCESS        flush_decode_phases       (directed)           exists #
read plane-pair merge window                 read_merge                (directed)           exists #
stuck read's plane partner joined, offline   die_offline               (directed)           exists #
late-bound cache read and cache program      cache_late                (directed)           exists #
read closes an open program chain            cache_late                (directed)           exists #
SLVERR armed after a retry has started       slverr_after_retry        cg_event.retry_feat  exists +
credits withheld past timeout_misc, back     credit_late_flush         cg_event.credits_ba. exists
within the flush's wait: no FIFO overflow,
every credit back, no ERR_FLUSH, recovery
credits lost: the flush resynchronizes       credit_lost_flush         cg_event.credits_re. exists
(ERR_FLUSH), the channel recovers
credits back at the time-out, before the     credit_at_timeout         cg_event.credits_ba. exists
flush: no entry from the time-out to the
flush's end (the flush probe, every test)
the C driver brings the block up, posts,     driver                    (directed)           exists
reaps by phase bit (DPI-C, APB agent)
RAMs as taped out (ASAP7 macro tiling of     smoke, random,            (build _macro)       exists
the RAM wrappers, macro models)              prog_read_errors
============================================ ========================= ==================== =========

\* Written from the specification for features that the RTL of this release does not
have yet (cache read and cache program, per-plane status, bounded suspend and aging,
per-die command queues, channel reset, a program ended without its confirm after a
double-bit buffer error, a suspend decided from what the die tells); each fails until its
feature lands and is listed in ``dv/known_failures.txt`` with its reason (on the tree it
was run on; the list says which are known to fail). ``fig_read_2plane`` also posts sequential
pages, so it will use cache reads when the sequencer issues them. ``order_same_block``,
``abort_before_fetch``, ``cpl_wr_deadlock``, ``cpl_whole`` and ``xor_fields_refused`` are
written from the contract of block order from acceptance, aborts before fetch, DMA write
entries for completions, whole completions and the XOR-field refusal; they fail on RTL
without those rules and are not listed in ``dv/known_failures.txt``.

\+ Written from the interface contract's section "Sector pairing, per-die recovery, block
order and completion integrity" for the per-die recovery, offline dies and the flush
agreed with the codec, while the RTL of those features was being changed; see "Recovery
tests" below for what was run on which RTL. They are not in ``dv/known_failures.txt``.

\# Written from the interface contract's section "Late aborts, command-memory checks, host
time-outs, read re-issue and frame economy" (reads re-issued after a channel reset, the
read plane-pair merge window), its section "Cache operations, flush, buffer ECC and host
metadata" (continuations bound late) and the die scheduler chapter ("Reads beside a program
chain"); see "Re-issue, merge window and late-bound cache tests" below for what was run.

New directed tests
------------------

Each runs in both configurations (``TOP_TESTS_COMMON``); the pass criteria below are the
checks the test makes, beside the scoreboard, the model's ONFI rules and the end-of-test
resource check.

``die_selftest``
  No block activity: a die model object driven directly. Legal sequences without a rule
  error and with the right bytes (sequential cache read 00h-30h, 31h, 3Fh; cache program
  80h-15h, ready after tCBSY with ARDY low, then 80h-10h waiting for it, both pages
  written; a two-plane program failing on plane 1, 78h FAIL on plane 1 only); illegal ones
  each raising exactly one rule error (31h past the block's last page, 80h during a cache
  read, 60h during a cache program, a 78h read with one address cycle, 10h after a reset
  that ended a data-in, 85h with no data-in open, a resume with nothing suspended; printed
  as ``EXPECTED ERROR`` and taken back out of the count); the plane of a data out:
  00h-30h on plane 0 then 00h-address-31h on plane 1 (counted in ``n_cache_plane_switch``),
  06h-E0h naming the prior page outputs its bytes, also after a second switch and after
  3Fh, without a rule error; a 05h-E0h after the switch is one rule error and outputs
  plane 1's cache register; 06h-E0h naming the page still in the page register is one rule
  error; a silent die drives no status
  byte until FFh, and a die armed to stop after 10 data-out bytes drives exactly 10. Reset
  and suspend: FFh after 80h-address-data leaves the page erased and is counted for its
  row; a suspend to an idle ready die is ignored (no busy time, no error); a suspend during
  tPROG gives RDY high with ARDY low after tSUS, and the resume finishes the program (page
  written); a suspend after a failed program ended is ignored, the status keeping FAIL with
  ARDY high.

``cache_read``
  (a) six sequential pages of one block on one die, posted together; (b) the same on both
  planes of a die; (c) six pages of one block in random order; (d) the last three pages of
  a block and page 0 of the next block of the plane. Sectors carry t/2 random errors (t_max
  in (a) and (c), t_min in (b) and (d)); tR 2,000 cycles, tRCBSY 30. Fails when die (a) saw
  no sequential 31h or no 3Fh, die (b) no two-plane cache read or no 3Fh, die (c) no random
  cache read or no 3Fh. Cover points: the die's cache-read counters, ``cg_nand``.

``cache_read_plane_switch``
  On every die, pages 0 to 5, page p from block 24 + (p & 1), so consecutive pages
  alternate planes and no two share a page (none merges into a two-plane read); posted
  together (ring d mod 4), t_max on even dies and t_min on odd ones, t/2 random errors per
  sector, tR 2,000 cycles, tRCBSY 30. Each continuation is a one-plane random cache read
  (00h-address-31h) naming the other plane than its predecessor's page, so the
  predecessor's data out must name its plane and page (06h-column-row-E0h); the die model
  reports a 05h-E0h there as a rule error and outputs the other plane's cache register,
  and the scoreboard checks every byte against the reference model. Fails when a die saw
  no plane-switching random cache read (``n_cache_plane_switch``) or no 3Fh. Cover point:
  ``cg_event.cache_plane_switch``. Runs on ``TOP_SEED`` only. Run in boot: with a channel
  sequencer that reads the prior page by 05h-E0h after the plane switch it fails (seeds 1,
  7 and 13: 16 die rule errors and 16 scoreboard errors each, ERASED or UNCORRECTABLE where
  SUCCESS was expected), as do ``plane_status``, ``random``, ``cache_wait`` and
  ``cache_program`` on seed 1; with one that starts each plane's data out with
  06h-column-row-E0h it passes (seeds 1, 7, 13 and 20; 16 hits of the cover point on seed
  1). Not run in datacenter.

``cache_program``
  (a) five sequential pages of one block on one die at t_max, (b) five pages on both planes
  of a die at t_min, posted together; tPROG 4,000, tCBSY 40; then every page is read back.
  (c) a one-plane chain of five pages on a plane-1 block with a status FAIL on its second
  page, (d) a two-plane chain with FAIL on plane 0 of its third page and plane 1 of its
  fourth; every program completes with its own status (PROGRAM_FAIL and plane_fail for
  the failed page only, checked with ``check_plane_fail``), and the pages that passed are
  read back. Fails when a die saw no 15h, no data-in that overlapped a running program, no
  10h ending a chain (die counter ``n_prog_cache_end``), a chain left open (last confirm
  15h), or (b), (d) no two-plane program.

``plane_status``
  Two-plane programs posted as pairs with FAIL on plane 0, plane 1 and both; two-plane
  erases with FAIL on plane 1 and plane 0; a one-plane program FAIL. Each command's status
  is its own plane's (the model), ``plane_fail`` is checked on all eleven completions, the
  operations must have run as two-plane ones, the dies must have seen 78h, and the passed
  planes' pages are read back.

``suspend_race``
  The post-to-die latency of a read is measured on an idle die; then twelve programs
  (every third with an injected FAIL), each with a read of another block of the die that
  reaches the die from 240 cycles before to 120 cycles after the end of tPROG (tPROG
  5,000). A suspend that reaches the die after tPROG ended is ignored by the die model, as
  by a real die; a resume with nothing suspended is a rule error. Every program completes
  with its own status as the model predicts at posting (PROGRAM_FAIL where injected,
  SUCCESS with its page checked on the die), and the status agrees with the result the die
  logged for the row (a completion for a program the die never ran fails); every suspend
  the die took is resumed and the die is not left suspended. Fails when no suspend
  happened at all. The log gives the suspends taken and ignored.

``prog_buf_ecc``
  A program whose buffer sector gets a double-bit error after its DMA-in and before its
  data-in (the interfaces chapter, the ``NST_BUF_ECC`` paragraph): three rounds (t_min,
  t_max, middle; dies 1, 4, 7 modulo the die count), each arming two flipped bits in one
  random data word of one random sector of the program's slot at that sector's encode
  response (``idn_dv_rel_probe`` with ``flip_on_enc``, ``idn_dv_buf_flip``), with a plain
  program on another die of the channel posted just before it. Checks: completion
  ST_BUF_ECC (reference model) and the page on the die as it was before (erased; the
  scoreboard compares it); the die took no confirm (``n_prog`` unchanged) and got a reset
  with the data-in of that row open (``n_din_reset``, ``din_reset_rows``) that ended no
  array operation; the other die was not reset and its program succeeded (page checked);
  ``ERR_BUF_ECC`` in ``REG_ERR_CAUSE``; every frame free and no tag busy; a read of the page
  completes ERASED; a new program of the same page is confirmed and succeeds, and its read
  returns the data. Fails when no bit was flipped (encode response or bank RAM not found).

``suspend_aging``
  (a) a program with tPROG 20,000 under a stream of reads to another block of its die (two
  outstanding): it must complete while the stream runs, with at most ``suspend_max``
  suspends and at least ``resume_min`` cycles between a resume and the next suspend;
  (b) a program posted into the running stream reaches the die after at most
  ``read_pass_max`` younger reads (the two posted before it not counted). The limits are
  the registers' reset values (4, 2,000, 16).

``suspend_timeout``
  Program time-out 3,000 cycles, tPROG 30,000; eight rounds, each with a read posted so
  that its suspend reaches the die from 150 cycles before to 150 cycles after the
  time-out. The program must complete TIMEOUT (or CHAN_RESET), the read SUCCESS, TIMEOUT
  or CHAN_RESET, exactly once each; the die must be reset and serve the next read.

``suspend_near_timeout``
  tPROG 30,000 cycles against a program time-out of 3,000, so every program of die
  ``DIES_PER_CH + 1`` times out; host latency fixed. With R/B wired the poll waits off the
  bus and a read that arrives in the preempt slot suspends the program at once, unless a
  resume came less than ``resume_min`` cycles before; on R/B the time-out is decided by
  one status read (70h) when the count runs out, and the read arriving during that status
  read is the cover point's event (a read waiting to suspend and the time-out within 32
  cycles). SUSPEND_CTRL.resume_min is 3,000 in the rounds (past the busy time left after
  the resume; at its reset value, 2,000, the time-out, which ends on a tick of the
  channel's 256-cycle prescaler and holds its count while the first read runs, came later
  and the second read suspended the program again, which is why the earlier form of the
  test never showed the event). Each round's program is posted on the same phase of that
  prescaler as the first round's, and each round posts a first read that suspends the
  program (it runs under it and the program resumes). The first round, without a second
  read, measures the cycles from the first read's post to its suspend at the die (99 in
  boot: the latency to the preempt slot; a read at an idle die, 374 cycles from post to
  its array read, also waits the read merge window) and from the expected time-out (the
  busy time left at the suspend, counted from the resume) to the status read before the
  time-out at the die (316 in boot) and to the die's reset (354). In the next 7 rounds a
  second read is posted so that it arrives X cycles after that status read starts, X from
  -8 to +40 in steps of 8. Each round: the program completes TIMEOUT, both reads SUCCESS
  with the reference model's data (``doc/recovery.rst``: a read waiting at the time-out
  runs after the reset as a normal read), one suspend and one reset of the die, the reset
  within a tick and a half of the first round's. Then, with tPROG 1,000 and resume_min
  back at 2,000, a program and a read of it on that die succeed; no tag or frame is left.
  The cover point ``suspend_near_timeout`` is counted by the probe ``u_dv_cov_susp_tmo``
  in the die context, not by the test; the test fails when the probe counted no event.
  Boot, seed 1: 8 rounds, 95,920 cycles (32 rounds and 360,230 cycles before), 4 probe
  events (X = 8, 16, 24 and 32), every reset 356 cycles after the expected time-out.
  Datacenter, seed 1 (the CI run of the merged tree): 8 rounds, 8 suspends, 4 probe
  events; passes.

``hol``
  Die 0 gets ``min(2 * die_queue_depth, num_tags - 4)`` programs (tPROG 12,000); every
  other die then gets reads one at a time (two rounds in boot, one in datacenter). Each
  read must complete within twice the idle-block read latency plus 500 cycles (plus one
  page data-in for dies on die 0's channel); some of die 0's programs must still be
  pending at the end, or the test did not block anything.

``fig_wrr``
  Ring shares where service is decided: every descriptor the fetch unit hands over to
  validation, logged by ``idn_dv_hand_probe`` (bound into ``idn_frontend`` on the stage
  handshake between ``idn_fe_fetch`` and ``idn_fe_ctrl``), counted per ring. Weights 4, 3,
  2, 1; ``REG_ARB_BURST`` 2 for every ring (written, not the reset value); rings of 256
  entries; AXI without latency or backpressure. Every ring is kept topped up from a tag pool
  of its own (the tags t with t mod 4 = r: 64 datacenter, 4 boot; a feeder per ring posts a
  descriptor on every free tag of its pool and rings the doorbell once per pass), so no
  ring waits for a tag that another ring's commands hold. Workload: one-sector reads with
  t = 0, which validation refuses (ST_BAD_T, no data moved, each checked by the
  scoreboard): their tags come back within a few hundred cycles, so the rings stay topped up
  while the hand-over runs at the rate of validation. With commands that run on the dies
  every tag is in flight, the rings are empty and each ring is served as soon as a tag of
  its pool returns, so the shares would follow the pools and never the weights. Window:
  2,000 hand-overs datacenter (200 whole turns of the weights), 400 boot, after the first
  ``2 * num_tags``. Figure ``wrr_share_error_percent`` (``_boot`` in boot): the largest
  relative deviation of a ring's share of the window's hand-overs from its weight's share,
  in percent, target at most 5. Also printed per ring: the fewest of its commands posted
  and not yet completed during the window (0: the ring ran dry and the window does not
  show the arbiter alone).

``ring_regulators``
  The per-ring bandwidth regulators of the interface contract ("Ring arbitration burst and
  bandwidth regulators"), measured at the same hand-over (``idn_dv_hand_probe``) in charged
  bytes: the sectors of the descriptor's mask times ``sector_bytes`` (erase and reset 0),
  computed by the bench from the descriptor. Workload: reads of one or two sectors of
  erased pages (random die, block, page; they complete ERASED), every ring topped up from
  its own tag pool as in ``fig_wrr``, weights 1, ``REG_ARB_BURST`` at its reset value.
  (1) The data rate R: charged bytes per core cycle handed over with no ring regulated,
  over 1,000 hand-overs datacenter (400 boot) after ``2 * num_tags``. (2) Caps of 10 %,
  20 % and 30 % of R on rings 0, 1, 2 (``REG_RING_RATE``: the cap times R times
  ``RING_RATE_PERIOD`` bytes, rounded; ``REG_RING_BURST`` four sectors' bytes), ring 3 not
  regulated; window of 1,000 hand-overs datacenter (400 boot) from the hand-over by which
  every ring has had eight since the caps were written (and at least ``num_tags``). A
  capped ring's share is its charged bytes per cycle over R; its error is the share's
  relative deviation from its programmed cap (the rounded rate over ``R *
  RING_RATE_PERIOD``). (3) Ring 0 alone with its cap, the other rings idle: without work
  conserving its share must stay within the tolerance of the cap (counted in the figure);
  with ``REG_RING_RATE[16]`` set it must exceed the cap by more than 5 %. Between steps
  the feeders stop, the rates are written to 0 and every command completes. Figure
  ``ring_cap_error_percent`` (``_boot`` in boot): the largest error of steps 2 and 3, in
  percent, target at most 5. Also printed: each ring's share of the window's bytes
  (ring 3 takes what the capped rings leave).

``ctrl_fatal``
  Fail-stop on a progress word lost in both copies (interface contract, "Fail-stop on a
  lost progress word"). After a smoke round, two reads of other dies with tR 30,000 are
  accepted and left in their array reads (the commands in flight); then two adjacent bits
  of the victim tag's progress word in both copies (``u_prog_ram`` and
  ``u_prog_copy_ram``) are flipped right after the same write (``idn_dv_cmem_flip``, armed
  for both RAMs through ``cmem_flip_any_q``). Expected: the victim completes ST_CTRL_ECC,
  ``ERR_CAUSE.ctrl_fatal`` is set and the error interrupt rises, ``STATUS.fatal`` is set
  and reads set after every later step until the reset; descriptors then posted into every
  ring (two each, with doorbells) are not fetched (the AXI model's fetch log does not grow)
  and no ring's ``REG_RING_HEAD`` moves over 30,000 cycles; the reads in flight complete
  with the model's data; after a reset of the block ``STATUS.fatal`` and ``ERR_CAUSE`` are
  clear and, with the registers programmed again and every die reset, a smoke round (a
  read on every die, a program and its read-back on two dies) completes exact with every
  tag and frame free. A victim whose progress word is written again before it is read
  completes normally (the flips healed, allowed by the contract); the test then arms the
  next command, up to four, and fails if none stops the block.

Runs of the packed-page bench and of the three tests above, boot only, seed 1 unless
named, builds without line coverage, on merges of this tree with the other branches of
the same round (their RTL as it stood at the time):

* With the packed-page RTL (channel sequencer and PHY adapter at the pitch): the whole
  boot list of ``make test-top-boot`` (149 runs, the bench before the random_full fix
  below): 146 pass, ``axi_stall`` and ``suspend_near_timeout`` fail as their
  known-failure lines say, and ``random_full-s2`` failed with ``status 08, expected one of
  00`` on a read aborted in data-out (the watcher fault below, fixed since). Against the
  RTL of this tree alone (slot strides) every test that moves page data fails, as it
  must: the die model reports data past the page of ``CFG.page_bytes``.
* With the ring-service RTL as well: ``ring_regulators`` passes, R 1.894 bytes per
  cycle, capped shares 9.98, 20.12 and 30.10 % of R against programmed caps of 10.10,
  20.00 and 30.10 % (ring 3, not regulated, 38.42 %), ring 0 alone 10.11 % without and
  81.12 % with work conserving, ``ring_cap_error_percent_boot`` 1.24; ``fig_wrr`` prints
  ``wrr_share_error_percent_boot`` 43.75 (shares 28.0, 29.0, 28.75, 14.25 % for weights
  4:3:2:1): boot's 16 tags leave four per ring, too few to keep a ring topped up against
  the round trip of a refused descriptor (the window ran at one hand-over per 16.7 cycles,
  validation takes one per four), so the boot window shows the pools more than the
  weights.
* With the fail-stop RTL as well: ``ctrl_fatal``, ``ctrl_ecc``, ``ctrl_ecc_copies``,
  ``smoke`` pass. Without it ``ctrl_fatal`` fails (the victim completes ST_CTRL_ECC with
  ERR_CTRL_ECC alone, STATUS.fatal stays clear and the rings' heads move on).
* ``random_full`` on its 20 named seeds on this tree's RTL and the bench before the
  packed layout (``make random-20``'s boot half): 18 pass, seed 307 among them (listed
  as a known failure until now). Seed 211 failed with ``(late abort): status 08, expected
  one of 00``: the abort-in-data-out watcher took the die's page register, still holding
  the victim's row from an earlier read with its column past the target, for the
  victim's data-out and wrote the abort before the victim reached the die, so ABORTED was
  right; the watcher now waits for an array read of the row since the victim's post, and
  seed 211 passes with it. Seed 601 failed with ``status 00, expected one of 08`` on a read
  whose abort was written before its descriptor was posted (the abort-before-fetch case),
  a fault of the bench: the firmware model freed an automatic tag in its reap loop,
  before its REG_CPL_HEAD write. Traced (``TRACE=1``, on the tree where it failed): the
  reaper took tag 9's ABORTED completion in slot 13 and waited for the APB bus behind a
  doorbell write; the test took tag 9 for its next read, and its REG_ABORT write and the
  read's doorbell both won the bus before the head write; ``idn_fe_late`` judged that abort
  with the head at 13 and the tail wrapped to 0 in the ring of 16 (three entries
  unconsumed, tag 9's among them), so it was late, neither applied nor held, as the
  contract of late aborts says; the head write of 14 reached it 42.5 ns later and the read
  ran to ``SUCCESS``. The block was right. The firmware model now hands a reaped tag out
  again only after the REG_CPL_HEAD write that moves the head past its completion (the
  contract's rule for reusing a tag); with that change seed 601 passes on the same tree
  (its timing then differs).
* On the merge with all three RTL branches and the bench with the watcher fix:
  ``random_full`` seeds 1, 2, 3, 5, 211 and 601 pass (601's timing differs there).

Not run: any of these in datacenter (no big-build slot came free in time), the fault
campaign at length (``make faults``), seeds other than those named.

``regs``
  Against ``idn_regs_map_pkg`` (the constant table generated from the SystemRDL
  description): right after reset every readable register reads without PSLVERR and its
  defined reset bits (``reset_mask``) hold the reset value; every register without a write
  side effect gets alternating-bit and random patterns over its read-write bits (clamped
  fields inside their range, once above it, read back as the maximum): read-write bits
  read back, read-only bits with a defined value unchanged, write-1-to-clear bits not set
  by a write; the reset value is written back; every word address outside the map answers
  a read with PSLVERR, every fourth one a write; then one read through the block.

AXI outstanding peaks
  The AXI model records the most read and write bursts outstanding at once;
  ``fig_program_2plane`` prints ``figure: axi_reads_outstanding_peak <n> target >= 32``
  (host data of programs are AXI reads), with the target of the configuration
  (``axi_max_reads``). The write peak is the figure of its own workload,
  ``fig_axi_writes`` (see "Figures"); ``fig_read_2plane`` prints the model's write peak of
  the read workload as ``read_2plane_writes_peak``, without a target (it shows that
  workload's demand, about three writes in flight on average, not what the block can keep
  outstanding).

``meta``
  Host metadata (``desc_t.meta_en``, layout of the DMA chapter, "Host metadata": the
  sectors' data, then one 64-byte granule per sector in mask order, metadata bytes first).
  Every command has an eight-segment scatter list whose segments each end on a 4 KiB
  boundary. Per t (t_min, middle, t_max), on one die: (a) a program with random data and
  metadata from the host, then a read of the page with metadata: data and metadata byte
  exact, the metadata the host's; (b) a read of three sectors with metadata, with t/2 - 1
  data errors and one metadata error per sector: the corrected metadata delivered; (c) the
  page read without metadata (the CRC covers the host's metadata); (d) a page written
  without metadata read with it: the front end's address record comes back. The model
  encodes the host's metadata into the codeword and predicts the stored metadata of every
  delivered sector; the scoreboard compares the metadata bytes of each delivered sector
  (the padding after them is not compared) and every programmed page on the die. At the
  end ``REG_STAT_CORR`` must have risen by the sum of the completions' total corrected
  counts (``check_stat_corr``; ``mixed_t`` makes the same check).

``programmed_ff``
  A sector whose codeword decodes is never erased: the erased threshold decides only
  among sectors that fail to decode or fail their CRC (the correction chapter's rule).
  Scrambling off, ``ERASED_THRESH`` 64, t = 4, host metadata, full mask, one die, on
  ``TOP_SEED`` only (each outcome rests on the sector's bits, not on timing). (a) A
  program whose every data and metadata byte is FFh, then a read of the page: SUCCESS,
  every sector and metadata granule delivered, nothing corrected (the stored sector's only
  zero bits are those of its CRC and parity: 45 in boot, printed by the test); (b) another
  such page with 1 to t bit errors per sector: SUCCESS, the injected total and maximum
  corrected; (c) a page whose sector 0 has twelve zero bits in otherwise FFh data (chosen
  so that it stays at or below the threshold with two more), read whole, then sector 0
  with two bit errors: SUCCESS; (d) an all-FFh page with t + 1 errors in sector 0: that
  sector fails to decode and reads ERASED (erased mask 1), the others are delivered; (e) a
  page never programmed, and one with ten zero bits per sector: ERASED, full erased mask,
  nothing delivered. Before each read the test requires every sector of the mask to be at
  or below the threshold as the read sees it; it asserts status, masks and its own
  corrected counts, and the model's prediction of which sectors are delivered; the
  scoreboard compares data and metadata byte for byte and the untouched host bytes of
  erased sectors.

``stat_corr``
  ``REG_STAT_CORR`` ("Corrected bits, total") counts only the corrected bits of clean and
  corrected sectors. Per t (datacenter 5 and 40, boot 5 and 8), six pages each (preloaded
  with the model's encoding, scrambling on): full-mask reads one at a time whose sector 0
  has t + 1 or t + 2 random errors (uncorrectable; its locator may have roots), or on every
  third page the miscorrection pattern of ``cov_miscorrect`` (CRC_ERROR), the other
  sectors 0 to t errors; after each a read of another page with 0 to t errors per sector.
  ``REG_STAT_CORR`` is read over APB around every read and must rise by that completion's
  total corrected count (checked by the scoreboard against the model; the test requires
  the model to know the counts), and once over the whole test; sector 0 must be in the
  failed mask. ``TOP_SEED`` only.

The reference model's read prediction behind both (``idn_ref_model::predict_read``): a
sector programmed at the command's t with at most t errors decodes (CLEAN or CORRECTED,
whatever its zero count); one programmed with more than t errors, or never programmed,
fails to decode, and the threshold then gives ERASED (at or below) or a failed sector; a
sector of unknown contents (a cut program, raw, another t) stays unknown (masks, counts
and retries not checked; at or below the threshold SUCCESS or ERASED allowed).

Runs of ``programmed_ff`` and ``stat_corr``, boot, builds without line coverage, seed 1
unless named:

* On this tree's RTL: ``programmed_ff`` fails (every read of a programmed all-FFh page
  completes ST_ERASED with the erased mask full and nothing delivered, corrected 0/0 where
  10/4 were injected; case (d) reads erased mask Fh where 1h is expected; the
  never-programmed pages pass); ``stat_corr`` fails on five reads (seed 1: the register
  rose by 1 over a t + 1 read at t = 5 whose completion counted none of sector 0, and by
  t over each miscorrected read, 5 at t = 5 and 8 at t = 8), and on eight reads on seeds
  7 and 13 each (seed 7: extra rises of 1 and 2 over t + 1 and t + 2 reads at both t).
  ``smoke``, ``prog_read_errors``, ``erase``, ``mixed_t``, ``meta``, ``raw``, ``random``
  (seed 1 and seeds 7, 13, 20, 25, 33) and ``cov_miscorrect`` pass with this model, and
  the codec bench's ``erased``.
* With the decode-first codec RTL and the front end that counts only CLEAN and CORRECTED
  results merged in: both pass on seeds 1, 7, 13, 20, 25 and 33, and so do every test of
  the previous item. With the front-end change alone, ``stat_corr`` passes and
  ``programmed_ff`` fails as on this tree.
* Datacenter, this tree's RTL, seed 1: ``programmed_ff`` fails as in boot (an all-FFh
  sector at t = 4 stores 42 zero bits; erased mask FFFFh, corrected 0/0 where 40/4 were
  injected); ``stat_corr`` fails on nine reads (rises of 1 to 3 over the completions'
  counts for t + 1 and t + 2 reads at t = 5 and 40, of t for each miscorrected read);
  ``smoke``, ``prog_read_errors``, ``erase``, ``mixed_t``, ``meta``, ``raw``, ``random``
  and ``cov_miscorrect`` pass with this model. Not run in datacenter: either test on the
  merge with the mended RTL (no build slot in time), other seeds.

``rx_timing``
  Full-page reads on every die with t errors per sector (t_min and t_max alternating) with
  split groups (40 %), then pauses (4 %), then the pair mode, then all three. Fails when a
  knob never took effect.

``order_same_block``
  Block order from acceptance. Per round, in one doorbell, on fresh blocks of dies spread
  over the channels: a program then a read of the same page, a program then an erase of
  the same block, a read of an erased page then a program of it; each page is read back in
  a later doorbell. Round 2 slows the program's host data (AXI latency 200 to 400 cycles).
  The model predicts in acceptance order, so the later command must see the earlier one's
  effect (the read returns the programmed data; the page reads ERASED after the erase; the
  read before the program completes ERASED). Fails also when the die's log of array
  operations on a block differs from the model's acceptance order (``exp_block_ops``,
  e.g. ``P0 R0 R0``) or a page was programmed without being erased. Does not cover
  commands of one block posted on different rings (their order is the fetch's), two-plane
  pairs, or order across a reset or a time-out.

``order_chain_collide``
  Block-order chains built while other chains change. Every die of a round gets two fresh
  blocks and each block the chain program page 0, read page 0, program page 1, read page 1, read page
  2 (erased), erase, read page 3 (every operation kind on a row of its own, so the
  per-command count of array operations applies), posted step by step across all blocks
  with one doorbell per step, so that commands are inserted behind the pending youngest
  command of their block in cycles in which a command of another block leaves its chain
  or a read of the same block is linked. Three rounds, with AXI latency 4 to 60, 104 to
  260 and 204 to 460 cycles. Fails when a command is not completed (wait for idle), on any
  scoreboard mismatch of data, status or array-operation count, when a block's log of
  array operations differs from the model's acceptance order or a page was programmed
  without being erased. Sized by configuration (the test's ``CH_DIES``): a round uses as
  many dies of each channel as keep one step's pages on a channel within 16 sectors, at
  least one: every die in boot (two per channel, 4-sector pages: 8 blocks a round, 168
  commands in all), one die per channel in datacenter (16-sector pages: 16 blocks a round,
  336 commands), at channel position ``r`` modulo the channel's dies in round ``r``, so the
  three rounds use three positions. Each die of a round gets the same two chains in both
  configurations; the datacenter workload per channel is bound by the data phases on the
  channel's bus, which made the earlier form (every die, 1,344 commands of 16 KiB pages)
  outlast the bench's 600,000-cycle watchdog. Boot is unchanged by the sizing. Run on this
  tree (coverage builds): boot seeds 1, 7 and 13 pass (24 of 24 blocks in acceptance order,
  153,372 to 154,834 cycles); datacenter seeds 1 and 7 pass (48 of 48 blocks in acceptance
  order, 229,494 and 229,636 cycles, 340 and 345 s of CPU time each). Written for mutant
  m23 (see Mutants), which it does not kill.

``abort_before_fetch``
  Aborts before fetch. A read, a program and an erase, each aborted (a) before the
  doorbell, (b) after it with every read address refused (before the fetch), (c) with the
  descriptor's read burst accepted and held (in flight), (d) right after it with a
  300-cycle AXI latency: each must complete ``ST_ABORTED`` without abort_late, with no
  array operation on its row or block since it was posted and, for a read, its host
  buffer untouched. A tag aborted three times before its descriptor, then posted: one
  ``ST_ABORTED``, two misses; an abort of a read queued behind a slow read is applied, not a
  miss; ``REG_STAT_ABORT_MISS`` must be 0 after reset and count exactly the model's
  misses. Afterwards every tag used runs a plain read (no pending abort left), the aborted
  program's page reads ERASED and the aborted erase's block still holds its data. Does
  not cover a pending abort across a block reset, a pending abort whose descriptor fails
  validation, or an abort racing the descriptor's acceptance cycle.

``cpl_wr_deadlock``
  DMA write entries for completions. Four reads on one die and three erases on each of
  three other dies are posted with every AXI write response held for 15,000 host cycles
  (``idn_axi_slave::hold_b``); six rounds with tBERS 1,500 to 10,000 cycles, so the erases
  finish before, while and after the reads' host writes hold the write entries. Every
  command must complete once within 10,000 host cycles of the release, plus the erase
  time that outlasts the hold and the array read and page data out (at ``dq_beats``
  bytes per core cycle) of each read not done at the release: the held responses stop
  the read die's data out, and in datacenter four 16 KiB pages take about 24,000 host
  cycles to leave the die (the firmware's time-outs are far longer); the test also fails
  when no write was issued during the hold. The workload is boot-sized and runs unchanged
  in datacenter. Does not argue the
  absence of a cycle of waits; it samples six timings per seed.

``cpl_whole``
  Whole completions. With ``cpl_whole_check`` the host memory checks, when a completion's
  phase bit becomes visible (at the B response of the burst carrying dword 0), that bytes
  4 to 15 of the entry were made visible by an earlier burst since the slot's previous
  phase change, or are in the same beat as the phase (one beat per entry at 512 bits, two
  at 64 bits). A 16-entry ring wraps at least five times under reads, programs and erases
  on every die with B latency 1 to 300 cycles, B valid 50 % and read beats interleaved
  across IDs (30 %). Fails also when fewer phase changes than completions were checked,
  the ring did not wrap or no read burst was interleaved. Checks bytes 0 to 2 of dword 0
  only through the scoreboard; does not check entries written by a narrow-strobe burst
  that rewrites the phase byte alone.

``xor_fields_refused``
  XOR fields refused until the XOR commands are built: a program with ``XOR_ARG_ADD``
  (dword 2 bit 27), a program with a reserved arg bit, a read and a raw read with
  ``XOR_ARG_AUTO`` complete ``ST_XOR_ERROR`` with ``xor_info`` ``XE_BAD_FIELDS``; opcodes
  5 (rebuild) and 6 (parity program) ``ST_BAD_OPCODE``. None may run an array operation
  (``check_no_die_op``) or write a read's host buffer; the refused programs' pages then
  read ERASED and the reads' pages read back their data. The model checks the XOR arg
  after the other validation codes and ignores ``idx`` when the arg is zero; neither
  order is exercised, nor erase or reset with XOR fields.

Models that see replays and ordering (every test): ``idn_axi_slave`` makes a write burst's
bytes visible at its B response (not at WLAST), and interleaves read beats across IDs with
``r_interleave_pct`` (0 by default; ``+AXI_R_INTERLEAVE=<percent>`` for any test); the
scoreboard checks that every completion's first write address comes after every B response
of the writes to its command's host buffer (records kept by ``idn_host_mem``); the die model
flags a program of a page that is not erased (``n_prog_not_erased``) and logs every array
read, program and erase when it starts (``arr_log``). With ``check_op_count`` (set by the
five tests above) the scoreboard counts each command's array operations on its row (its
block for an erase) between posting and completion against the model: one read per
attempt (the predicted retries), one program, one erase; the other tests leave it off,
since their rows can see several commands at once.

tCLR, tAR and retries under an abort
------------------------------------

Each runs in both configurations (``TOP_TESTS_COMMON``).

``t_clr_ar``
  ``T_WHR`` 4 and ``T_CCS`` 4 (``board_init``), then five settings of ``T_CALH`` /
  ``T_CLR`` / ``T_AR``, written while the block is idle: 2/31/20, 6/20/40, 4/40/33,
  3/27/24, 5/36/29; tR 2,000 cycles, tRCBSY 30. Under each: a whole-page read at t_max with
  t_max/2 errors in sector 0 and a read of a mask with a gap (05h-address-E0h, a second
  05h-E0h in the data phase) on die 0; a two-plane read (06h-address-E0h) on die 1; four
  sequential pages of one block posted together on die ``DIES_PER_CH`` (cache read 31h,
  3Fh); a two-plane program (status by 78h-address per plane) and then a one-plane program
  (status by 70h) on die ``DIES_PER_CH + 1``, whose three pages are read back. The PHY
  models' ``t_clr`` and ``t_ar`` checks (above) print ``t_clr (CLE low to RE)`` or ``t_ar
  (ALE low to RE)`` with the entries seen and the register minimum; the scoreboard compares
  every byte. The test fails when a setting saw no ``t_clr`` check beyond ``t_whr -
  t_calh``, no ``t_ar`` check of a status enhanced byte, or no 05h, 06h, 31h, 3Fh, 70h or
  78h. Cover points ``clr_beyond_whr``, ``ar_status_enhanced``.

``abort_retry_count``
  Completion fields under an abort between a read's attempts (``doc/recovery.rst``,
  "Completion fields": ``retries`` are the retries used). One sector at t_min + 1 with
  t + 1 errors that only the first array read sees, ``retry_max`` 3, read retry enabled
  (the firmware's table): the model predicts an uncorrectable first attempt and a
  correcting first retry. The abort of its tag is written 500, 525, ... 1,100 cycles past
  the end of tR (300) of the first array read, one command per step, a fresh page each
  (dies 1 and ``DIES_PER_CH + 1`` in turn). The expected completion is the model's result
  of the last attempt the die read (``idn_ref_model::end_after_reads``, from the die's
  array log of the command, updated while the command runs): ``retries`` the die's array
  reads minus one, its status and failed mask, counts and delivered bytes; ``abort_late``
  set (the die executed the read); a retry's feature write followed by the default; the
  array reads counted against the retries (``check_op_count``). A command that completes
  before its step's abort gets no abort (it would be held for the tag) and is counted
  apart. The test fails unless the sweep saw both a retry dropped (the die read once) and
  a retry read. Cover points ``abort_retry_dropped``, ``abort_retry_read``. Its outcome
  rests on timing: it also runs on every seed of ``TOP_RANDOM_SEEDS``.

Runs of the two tests and of the ``t_clr`` and ``t_ar`` checks, builds with line
coverage:

* This tree, boot: ``make test-top-boot``, 158 runs: 151 pass; the 7 that fail are
  ``t_clr_ar`` and ``abort_retry_count`` on seed 1 and ``abort_retry_count`` on seeds 7,
  13, 20, 25 and 33. Every other test passes with the ``t_clr`` and ``t_ar`` checks at the
  bench's reset values (``T_CALH`` 2, ``T_CLR`` 4, ``T_AR`` 4), the random tests with
  their random ``T_WHR`` and ``T_CCS`` among them. ``t_clr_ar`` fails with 94 errors, each
  first read strobe ``T_CALH`` entries short of the minimum (``t_clr (CLE low to RE) 29
  cycles, register minimum 31`` at ``T_CALH`` 2; ``14 ... 20`` at 6; ``t_ar (ALE low to
  RE) 34 cycles, register minimum 40`` after 78h-address and ``27 cycles`` after
  05h-address-E0h at ``T_CALH`` 6, ``T_CCS`` 4): the sequencer counts these waits from the
  command or address strobe while the PHY adapter holds CLE or ALE ``T_CALH`` entries
  inside them. ``abort_retry_count`` fails on every seed for the aborts 625 to 875 cycles
  past tR (11 of 25 steps): the die read the page once, the completion is UNCORRECTABLE
  with the first attempt's mask and ``abort_late``, but ``retries 1, the die read the page
  1 times (0 retries)``; aborts at 500 to 600 cycles complete with ``retries`` 0 and at
  900 to 1,100 after the retry read with ``retries`` 1, SUCCESS. These runs are listed in
  ``dv/known_failures.txt`` with their error lines.
* This tree, datacenter, seed 1: ``smoke``, ``retry``, ``plane_status``, ``cache_read``,
  ``suspend`` and ``rx_timing`` pass with the checks; ``t_clr_ar`` fails with 116 errors
  of the same kinds and sizes (1,295 s of wall time on a loaded machine; every byte of
  its 70 completions matched); ``abort_retry_count`` fails for the aborts 525 to 725
  cycles past tR (9 of 25 steps: the die read once, ``retries 1``), 500 completes with
  ``retries`` 0 and 750 to 1,100 after the retry read with ``retries`` 1.
* The same tree merged with the channel sequencer, PHY adapter and front-end changes that
  count tCLR and tAR from CLE and ALE low and count only the retries the die took (boot,
  seed 1): ``t_clr_ar``, ``abort_retry_count`` (also seeds 7, 13, 20, 25, 33: 16 retries
  dropped, 9 read, each), ``smoke``, ``retry``, ``cache_read``, ``plane_status``,
  ``suspend``, ``rx_timing``, ``random``, ``abort``, ``late_abort``, ``cache_program``,
  ``reset_traffic``, ``retry_slverr``, ``slverr_after_retry``, ``suspend_race`` and
  ``fig_read_2plane`` pass. Datacenter, seed 1: ``abort_retry_count`` (10 retries
  dropped, 15 read) and ``smoke`` pass; ``t_clr_ar`` was started there and had not ended
  when this record was written (about 22 minutes on this tree): not measured.

Retries counted when a retry's step hangs
-----------------------------------------

Written from the faults and recovery chapter ("Completion fields", "Abort by tag", "Die busy
too long") and the interface contract ("Fault, recovery and scheduling fields",
``nand_done_t.read_sent``): ``retries`` counts the read retries whose array read reached
the die, whatever ends them afterwards; a retry whose attempt ended before its read command
was sent is not counted. Both tests share ``idn_test_retry_hang_base`` and run in both
configurations (``TOP_TESTS_COMMON``). Read retry on: ``REG_RETRY_FEAT`` 189h (valid,
feature address 89h), ``REG_RETRY_DEFAULT`` 01020304h, the firmware's 16 table entries;
tR 300. Each round reads a fresh page of one die (the whole page in boot, four sectors in
datacenter), ECC at t_min or (t_min + t_max) / 2, with ``retry_max`` r and ``retry_first``
f; one sector has t + 2 errors, 0 to t of them on every read and the rest on the first h
array reads only, so the reference model predicts h failed attempts and a correcting
retry h (checked; the round fails otherwise). The die model hangs retry h, the set
features that writes table entry ``(f + h - 1) mod 16`` (``feat_hang_armed``,
``read_hang_armed``). While it hangs, a read of the channel's other die is posted. Checks
of every round: the status and ``retries`` of the completion (below); the die's feature
writes before its FFh are the entries of retries 1 to h in order at feature 89h (the
default between them allowed); the die read the page h times before retry h's feature
write; exactly one reset (FFh or FAh) in the round, to that die, none to any other die;
``ERR_CAUSE.CHAN_RESET`` not set; the die not offline; after the FFh the default
01020304h written to feature 89h before the die's next array read, and held; the
neighbour's read and a read of the die after the round complete SUCCESS with the model's
data; the scoreboard counts each command's array reads against its retries
(``check_op_count``). Dies ``k * (DIES_PER_CH + 1) mod NUM_DIES`` for round k (every
position of a channel, several channels).

``retry_feat_hang``
  The die stays busy after retry h's set features (R/B low, status not ready) until its
  FFh, so that retry's 00h-address-30h is never sent; the set features' time-out
  (``timeout_misc``) resets the die alone. Seven rounds (r, h, f, ``timeout_misc``): 3, 1,
  0, 2,505; 1, 1, 5, 1,500; 2, 1, 15, 3,000; 3, 2, 14, 2,505; 2, 2, 9, 1,500; 3, 3, 15,
  3,000; 3, 1, 3, 1,500. Expected: ``ST_TIMEOUT`` with ``retries`` h - 1, no array read
  and no 30h between the hung feature write and the FFh.

``retry_read_hang``
  Retry h's set features completes and its 00h-address-30h goes out, then the die stays
  busy in that array read until its FFh (the read's time-out, ``timeout_read``, resets the
  die alone). Six rounds (r, h, f, ``timeout_misc``, ``timeout_read``): 1, 1, 0, 2,505,
  3,000; 3, 2, 6, 2,505, 3,000; 3, 1, 15, 1,500, 2,000; 2, 2, 14, 3,000, 2,500; 3, 3, 15,
  1,500, 3,000; 2, 1, 8, 3,000, 2,000. Expected: ``ST_TIMEOUT`` with ``retries`` h,
  exactly one array read of the page (with its 30h) between retry h's feature write and
  the FFh, h + 1 array reads of the page in all.

Runs, seed 1, builds with line coverage (``make top-<config>-<test>``):

* The tree before the front end counted retries from ``nand_done_t.read_sent`` (it counted
  every retry whose attempt ended other than ``NST_ABORTED`` or ``NST_OFFLINE``), boot:
  ``retry_feat_hang`` fails in all seven rounds, each with the hung retry counted
  (``completed status 06 retries 1, expected 06 (TIMEOUT) 0`` for h = 1, 2 for 1 at h = 2,
  3 for 2 at h = 3; 14 errors, also on seeds 7 and 13); every other check of the rounds
  passes (ST_TIMEOUT, the die's FFh 1,815 to 3,264 cycles after the hung feature write,
  ``timeout_misc`` plus 123 to 353, to that die alone, the default written back).
  ``retry_read_hang`` passes. With the die model's new knobs, ``retry``,
  ``abort_retry_count``, ``die_timeout_local``, ``retry_default_after_reset``,
  ``die_selftest``, ``retry_slverr``, ``slverr_after_retry`` and all 47 fault kinds
  (``faults_<kind>``) pass there in boot. Datacenter: the same, ``retry_feat_hang`` fails
  in all seven rounds (14 errors), ``retry_read_hang`` passes.
* The front end counting from ``nand_done_t.read_sent`` with a sequencer that leaves it
  clear, boot and datacenter: ``retry_read_hang`` fails in all six rounds, one retry short
  (``completed status 06 retries 0, expected 06 (TIMEOUT) 1``; 12 errors);
  ``retry_feat_hang`` passes. On that tree ``retry`` and ``abort_retry_count`` fail too in
  boot (``0 retries used, expected 1``).
* The same with the channel sequencer setting ``read_sent`` from an event of the busy wait
  after the read's 30h: both pass in boot (also on seeds 7, 13 and 20) and datacenter
  (85 s and 81 s of wall time); ``retry``, ``abort_retry_count``, ``die_timeout_local``,
  ``retry_default_after_reset``, ``retry_slverr``, ``slverr_after_retry`` and the fault
  kinds ``timeout_retry_feat``, ``retry_corrected``, ``retry_exhausted`` and
  ``die_stuck_busy`` pass in boot, ``retry`` and ``die_timeout_local`` in datacenter.
* The checks were each seen to fail once, in a boot run of ``retry_feat_hang`` with the
  test's expected values changed on purpose (another default value, one array read expected
  after the hung feature write, two resets expected, the entries one step off,
  ``ERR_CAUSE.CHAN_RESET`` and the offline bit expected set).

Opcode-table valid bits
-----------------------

Written from the register map (the opcode table, each entry's valid bit "Valid: the
operation may be issued") and the channel sequencer and die scheduler chapters. The die
models refuse every opcode whose entry is not valid (section "Environment"). Both run in
both configurations (``TOP_TESTS_COMMON``).

``opc_rcol_enh_off``
  A one-plane part without Change Read Column Enhanced: the bring-up writes
  ``OPC_CHG_RCOL_ENH`` = 006h, ``OPC_READ_2PLANE`` = 032h, ``OPC_READ_CACHE_SEQ`` = 031h
  and ``OPC_READ_CACHE_END`` = 03Fh (valid clear) with the other opcode entries; tR 2,000
  cycles, tRCBSY 30; pages programmed through the block. Phase 1: eight reads posted alone,
  each waited for (dies 0 to 7 modulo the die count, both planes, t from t_min to t_max,
  masks full, halves, alternate sectors, one sector, the middle sectors), then both planes
  of four pages of one die posted together (the pairs a two-plane read would take). Phase
  2, the cache read entries written valid again with the block idle (06h and 32h still not
  valid): six sequential pages of one block, six pages of one block in random order, six
  pages alternating planes (block 74 + (p & 1)) and both planes of four pages, each on a
  die of its own, posted together. Every sector of a read carries 0 to t random bit errors
  (the first sector of its mask exactly t). Fails unless every read completes SUCCESS (the
  model predicts it, the scoreboard checks every byte), when the die models saw a 06h or a
  32h command cycle in the test or a 31h or 3Fh in phase 1 (each also refused by the die
  models), when in phase 2 the die of the sequential pages saw no 31h or no 3Fh or the die
  of the random order no random cache read (the one-plane sequences chain: channel
  sequencer chapter, "Cache sequences"), or when the registers of the opcode table read
  otherwise than the bench's copy.
  Cover point ``cg_event.chg_rcol_enh_off``.

``opc_two_plane_off``
  A one-plane part: the bring-up writes ``OPC_PROG_2PLANE`` = 011h, ``OPC_ERASE_2PLANE`` =
  0D1h and ``OPC_READ_STATUS_ENH`` = 078h (valid clear); ``check_plane_fail`` on. On die
  1 and die ``DIES_PER_CH + 1``: erases of blocks 40 and 41 and of blocks 42 and 43 (an
  erase FAIL on block 43) posted together, then programs of blocks 40 and 41 at pages 0, 1
  (a program FAIL on block 41) and 2 (a program FAIL on block 40) posted together, then
  reads of the four pages that passed. Fails unless each program and erase completes with
  its own result, SUCCESS with ``plane_fail`` 0 or PROGRAM_FAIL / ERASE_FAIL with
  ``plane_fail`` bit 0 as for any one-plane operation (the interface contract; also the
  scoreboard's check against the operation each die ran), unless the reads complete
  SUCCESS, or when the die models saw an 11h, D1h or 78h command cycle.

Runs (seed 1):

* The bench of this tree on the RTL before the sequencer and die scheduler kept these
  valid bits (every read's data out started with 06h; pairs formed whatever the table
  said), boot: ``make top-boot-opc_rcol_enh_off`` fails (12,966 errors): the die
  models refuse a 06h in every read (42 of 42, the first ``die 0: ONFI rule: command 06 is
  the opcode of OPC_CHG_RCOL_ENH, not valid in the opcode table: not executed``) and six
  32h (plane pairs read as two-plane reads); 17 of 42 reads complete SUCCESS, the others
  UNCORRECTABLE or ERASED, with the die's reads past the page where the refused 06h left
  its column. ``make top-boot-opc_two_plane_off`` fails (65 errors): six 11h, four D1h and
  20 78h refused (the first ``die 1: ONFI rule: command d1 is the opcode of
  OPC_ERASE_2PLANE, not valid in the opcode table: not executed``), erase and program
  statuses and ``plane_fail`` other than the one-plane results, 4 of 8 reads SUCCESS. With
  the die models' opcode check, ``smoke``, ``die_selftest``, ``cache_read``,
  ``cache_read_plane_switch``, ``suspend``, ``suspend_race``, ``suspend_aging``,
  ``suspend_timeout``, ``suspend_latency``, ``suspend_near_timeout``, ``random`` (seeds 1
  and 7), ``random_full-s1``, ``driver``, ``regs``, ``fig_random_4k``, ``fig_read_2plane``,
  ``plane_status``, ``reset_traffic``, ``reset_lun``, ``cache_program``, ``cache_late``,
  ``read_merge``, ``faults_suspend_timeout``, ``faults_reset_traffic``,
  ``faults_core_reset_traffic`` and ``faults_host_reset_traffic`` pass.
* This tree (06h only while its entry is valid, two-plane operations merged only while
  their opcodes are valid), boot: both tests pass (``opc_rcol_enh_off``: 42 of 42 reads SUCCESS, no 06h, 32h,
  nor 31h or 3Fh in phase 1; in phase 2 four 31h and two 3Fh on die 0, four random cache
  reads on die 2, no plane-switching cache read on die 3; 55 hits of
  ``chg_rcol_enh_off``; ``opc_two_plane_off``: no 11h, D1h or 78h, statuses 22 SUCCESS, 4
  PROGRAM_FAIL, 2 ERASE_FAIL, as the model predicts), and so do all the boot tests listed
  above. Datacenter: ``opc_two_plane_off`` passes (79 s), ``opc_rcol_enh_off`` passes
  (422 s; 42 of 42 reads SUCCESS, no 06h or 32h, the same cache read counts as in boot).
  Neither test was run in datacenter on the RTL before the change.

Recovery tests
--------------

Each runs in both configurations (``TOP_TESTS_COMMON``), written from the interface
contract (``doc/interfaces.rst``, "Per-die recovery", "Dies taken offline") and checked by
the reference model (which predicts TIMEOUT for the stuck die's operation, the normal
result for the other dies, and DIE_OFFLINE for every command to a die while the test has
seen it offline). The die model's fault knobs: ``stuck_next`` (the next array operation
never ends until FFh), ``reset_fails`` (FFh leaves the die busy while set), the data-out
stop (``arm_stop_dout``); its log: ``cmd_log`` (every command with its cycle) and
``n_bus`` (command, address, data-in cycles and read strobes to the die).

``die_timeout_local``
  One die of channel 0 stuck busy under a read (time-out 3,000 cycles), a program or an
  erase (12,000), in turn for each die position, while every other die of the channel runs
  a program (tPROG 7,000), an erase (tBERS 9,000) and a t_max read, so they are busy when
  the stuck die's wait expires; then two dies of channel 0 at once (datacenter) and one die
  on each of channels 0 and 1 at once. The stuck die's operation completes TIMEOUT and the
  die gets FFh (its command log); the others complete SUCCESS with the model's data, never
  CHAN_RESET, and get no FFh from the round's start on. Each stuck die then serves a read.

``die_offline``
  Die 1, then the last die: stuck busy under a read with ``reset_fails`` set. Checks:
  REG_DIE_OFFLINE shows bit d alone (polled, bounded), ERR_DIE_OFFLINE in REG_ERR_CAUSE
  with the error interrupt high; the stuck read completes TIMEOUT; a read and an erase
  queued behind it, and a read, a program and an erase posted afterwards, complete
  DIE_OFFLINE with no bus cycle to the die after it went offline and no host bytes written;
  the channel's other dies run a program, a read and an erase each, complete SUCCESS and
  get no FFh. Then ``reset_fails`` is cleared and bit d written to REG_DIE_ONLINE: the die
  gets FFh, its REG_DIE_OFFLINE bit clears, a t_max read, a program and a read of the
  programmed page succeed. The read queued behind the stuck read is page 3 of another
  block, which the read merge window cannot join to it. A third round on die 1 posts the
  stuck read's plane partner (the other plane's block, same page) in the same doorbell:
  the die model must log one two-plane array read of both rows, and both reads complete
  TIMEOUT with no host bytes written; the rest of the round is as above.

``flush_decode_phases``
  Die 0 stops driving part way through its full-page read's data-out (``timeout_misc``
  1,000 cycles), so the adapter's data-byte wait times out and the channel is flushed and
  reset, while die 1 of the same channel reads a full page (posted before or after die 0's
  read). The stop lands in sector k of die 0's data-out: 2 bytes in (header), half the
  codeword (body), at the codeword's end (its pad not yet), right after the lane word that
  closes the codeword (the whole pitch), two bytes into the next sector
  (``idn_dv_cfg_pkg::dout_stop_at``); at t_min and t_max, both posting orders (the t
  values between them run in ``flush_results``, which runs every round of this test with
  more checks).
  Die 0's read must complete TIMEOUT with one array read of its page; every round must
  send FFh to die 1 (the flush landed). A read the flush cuts is issued again up to
  REG_RECOV_CTRL.reissue_max times (must read 2, its reset value), so die 1's read must
  complete SUCCESS with every sector's data in host memory and at most reissue_max
  re-issues (REG_STAT_REISSUE over the round), or CHAN_RESET after exactly reissue_max;
  its array reads of the page are at most one more than its re-issues. A round counts die
  1's read as cut when REG_STAT_REISSUE advanced or it completed CHAN_RESET. For die 0's
  read every sector's host bytes must be either the model's data or the untouched fill
  pattern, and the sectors reported before the time-out must hold their data: every
  sector before sector k, and sector k itself where die 0 stopped past the lane word that
  closes its codeword (after close, tail, stride end), since a time-out stop ends such a
  sector with its decode job and ``PEV_DOUT_END`` (interface contract, the discard rule:
  only a flush ends it with a discard). That check killed mutant m08 on the slot-stride
  layout; on the packed page it passes with the mutant in boot (the test then fails only on
  the PHY guard's own assertion of the mutated output), and m08's test is
  ``credit_at_timeout``. Both dies then serve
  a one-sector read. Fails when no round cut die 1's read, or no round of some phase. In
  boot, seed 1: 20 rounds, 110,025 cycles (30 rounds and 216,888 cycles before; full-page
  reads after the flush); ``flush_results`` 30 rounds, 164,904 cycles. Datacenter, seed 1,
  coverage build: 20 rounds (10 with die 1's read cut, 10 re-issues, 640 sectors checked),
  184,883 cycles, 433 s of wall time and 400 CPU-s at load 30 on 8 cores (40 rounds and
  1,827 s of wall time in the last CI run). Not
  controlled: which phase of die 1's own sector the flush meets (the stop is placed in die
  0's sector; die 1's data phases interleave with it sector by sector).

``credit_late_flush``
  Transmit credits that come back late, inside the flush of the channel reset they caused
  (interface contract, "PHY interface protocol", "Cache operations, flush, buffer ECC and
  host metadata", "Flush agreed with the codec"; the faults and recovery chapter, "Channel
  reset", "What a flushed operation becomes"). ``timeout_misc`` is drawn per seed from 800
  to 1,500 cycles. Two rounds, one die of channel 0 and one of the last channel: two
  programs to pages 0 and 1 of one block of the die, posted together; once the die has
  taken the first program's data-in up to a random column (an eighth to half of the page)
  the channel's PHY model stalls its FIFO (``hold_tx``) from cycle t0 to t0 +
  ``timeout_misc`` + D (D: ``+CREDIT_LATE_D``, 400 unless given), then plays the held
  entries one per cycle, each with its credit. Checks: one ``PEV_TIMEOUT`` of the channel
  and one flush (``idn_dv_flush_probe``, bound into every PHY adapter); ERR_CHAN_RESET and
  only the channel's bit of REG_ERR_CHAN; no push into a full PHY FIFO (the PHY model) and
  no more entries in flight than ``phy_tx_credits`` (the PHY checker's
  ``entries_within_credits``; the adapter's own credit assertions are on); the flush ends
  with every credit back (the PHY model holds no slot when ``flush_done_o`` rises) and no
  wait of it expired (no ``flush_timeout_o``, ERR_FLUSH clear); FFh to every die of the
  channel, none offline; the first program completes TIMEOUT (its bus wait expired;
  reference model: ``exp_bus_timeout``), the second CHAN_RESET if the sequencer held it
  when the reset came, else SUCCESS with its page on flash as the model predicts
  (dispatched after the reset; which one is the design's timing); then a program and a
  read of a fresh block on every die of the channel pass, compared by the scoreboard. Fails
  when the stall held no entry past ``timeout_misc`` or when D does not fall inside the
  flush's wait. Cover point: ``cg_event.credits_back_in_flush``. In ``TOP_RANDOM_TESTS``.

``credit_lost_flush``
  ``credit_late_flush`` with the credits lost instead (``hold_tx`` with ``lose``): from t0
  to t0 + ``timeout_misc`` the PHY model plays the entries it holds and returns none of
  their credits (``credit_lost``). The flush's credit wait then expires and
  resynchronizes the count: exactly one expired flush wait (``flush_timeout_o``) and
  ERR_FLUSH set, the PHY holding no slot at the flush's end; the other checks as in
  ``credit_late_flush`` (no credit lost fails the run). Cover point:
  ``cg_event.credits_resync_in_flush``. In ``TOP_RANDOM_TESTS``.

``credit_at_timeout``
  ``credit_late_flush`` with the stall ended by the time-out itself (``hold_to_timeout``
  of the PHY model): from t0 the FIFO stalls until the PHY cycle after the channel's
  ``PEV_TIMEOUT`` leaves the adapter (the flush probe's count), then the held entries play
  one per cycle, each with its credit. Their credits reach the adapter while the time-out
  stops it and before the flush reaches its units (``flush_i`` rises a cycle after the
  event reaches the sequencer's channel reset, ``flushing_o`` a cycle later), with the
  data-in's next entries waiting for credits. Checks (the PHY adapter chapter, "Bounded
  waits": stopped until a flush, no entry written, no op taken; "Flush": no entry): no
  entry reaches the PHY from the cycle after the ``PEV_TIMEOUT`` through the first cycle
  after ``flush_done_o`` (``idn_dv_flush_probe``: its assertion
  ``no_entry_from_timeout_to_flush_end`` in every test, and its count, which
  ``credit_late_flush`` and ``credit_lost_flush`` check per round too); the other checks
  as in ``credit_late_flush`` (every credit back at the flush's end, no expired wait, no
  ERR_FLUSH). Fails when a round's stall did not end after the ``PEV_TIMEOUT`` and before
  the flush's start with entries owed (case not reached). The end is keyed to the event, not
  to the seed, so it runs on ``TOP_SEED`` only. It kills mutant m08 (the guard's stop held
  only during a flush): the adapter sends the data-in's next entry before the flush
  reaches it. Run (coverage builds): boot, seeds 1, 7, 13, 20, 25 and 33, all passing, 8 s
  each (seed 1: ``timeout_misc`` 810, both rounds with 8 entries held at the stall's end,
  the stall ended one cycle after the ``PEV_TIMEOUT`` and one before the flush's start);
  datacenter, seed 1, passing in 209 s (channels 0 and 7, 8 entries held each). With the
  probe's check and count added, ``credit_late_flush`` (boot seeds 1, 7 and 13,
  datacenter seed 1) and ``credit_lost_flush`` (boot seeds 1 and 7, datacenter seed 1)
  pass, and so do the boot tests with a channel flush (seed 1: ``flush_decode_phases``,
  ``flush_results``, ``die_timeout_local``, ``die_offline``, ``reissue``, ``rb_fault``,
  ``reset_traffic``, ``random``, ``reset_lun``, ``retry_default_after_reset``,
  ``suspend_near_timeout``, ``suspend_timeout`` and the fault kinds ``phy_credit_loss``,
  ``die_silent_status``, ``die_stop_data_out``, ``flush_decode_phase``,
  ``timeout_retry_feat``, ``timeout_two_dies``, ``timeout_two_channels``, ``rb_stuck_low``,
  ``rb_stuck_high``, ``die_stuck_busy``, ``reset_traffic``, ``core_reset_traffic`` and
  ``suspend_timeout``); the rest of ``make test`` was not run with it.

  The flush starts inside the stall in ``credit_late_flush`` by construction: the only
  ``PEV_TIMEOUT`` of the round needs ``timeout_misc`` cycles without a credit, which only
  the stall gives, and it ends 400 cycles (D) after that time; the flush's end with no
  slot held then means the credits came back within its wait. Run in boot, coverage
  builds, seeds 1, 7, 13, 20, 25 and 33 (``timeout_misc`` 810, 1,116, 1,313, 826, 1,342
  and 1,082): on this tree ``credit_late_flush`` fails on every
  seed: the flush sets the credit count back to ``phy_tx_credits`` in its first cycle
  while the stalled PHY still holds eight entries, the PHY model reports pushes into its
  full FIFO (52 a round on seed 1), the PHY checker's ``entries_within_credits`` and the
  adapter's ``assert_credit_no_overflow`` fire, and a second time-out, a second flush with
  an expired wait and ERR_FLUSH follow; ``credit_lost_flush`` passes on every seed. With
  the PHY guard's flush waits counted from the flush's start (and the adapter's credit
  count held at ``phy_tx_credits``), both pass on all six seeds, every round with eight
  entries held at the stall's end, the second program SUCCESS (never held by the
  sequencer when the reset came, so the CHAN_RESET outcome was not seen), and
  ``faults_phy_credit_loss`` fails there on seeds 1, 7 and 13
  (``idn_seq_die_phase.sv`` ``assert_bus_req_held_until_fire`` during the round, where
  the flush now waits its full ``timeout_misc`` of 16,000 cycles for the lost credits);
  it passes on this tree. In datacenter, coverage build, with that guard: both tests pass
  on seeds 1 and 7 (``timeout_misc`` 810 and 1,116; eight entries held at each stall's
  end; about 1,150 s of wall time each at a load of about 20 on 8 cores), and
  ``faults_phy_credit_loss`` fails on seed 1 the same way (channel 3). Not run: these
  tests in datacenter on this tree, datacenter seeds 13 to 33, ``make test``.

``retry_cut_reset``
  Completion fields of a read whose retry a channel reset cuts (the faults and recovery
  chapter, "Completion fields", "What a flushed operation becomes", "Channel reset"; the
  interface contract, "Fault, recovery and scheduling fields", ``nand_done_t.read_sent``):
  ``retries`` counts the retries whose array read reached the die, a re-issue counts none. Read retry on (retry feature 89h,
  the firmware's default and 16 table entries), R/B not used (REG_RB_WIRED 0, busy waits
  by status polling every 32 cycles), ``timeout_misc`` 4,097 (the PHY adapter's status
  wait expires before a busy wait loaded with it, which counts whole ticks of 256 cycles).
  Die 0 (V) reads a page at t_min + 1 whose sector s has t + 2 errors that only the first
  array read sees, ``retry_max`` 2: the first attempt fails, retry 1 (table entry 0)
  corrects. Die 1 (A, same channel) reads under a tR of 60,000 cycles. The fault is a die
  model that goes silent at its next status read (``silent_status_next``), armed at a
  point the die logs show: (a) on A once V's retry feature write reached V (V's tFEAT 400
  cycles, so V is in its feature busy wait), ``reissue_max`` 2: V's read ends NST_FLUSHED,
  is re-issued at the same retry step and completes SUCCESS with ``retries`` 1
  (REG_STAT_REISSUE + 1); (b) the same with ``reissue_max`` 0: CHAN_RESET, ``retries`` 0;
  (c) on V itself, so its tFEAT poll is the status read whose wait expires: TIMEOUT,
  ``retries`` 0; (d) on A once V's retry array read has started (retry tR 20,000 cycles)
  and a second status poll of that tR shows the first one answered: SUCCESS with
  ``retries`` 1 after one re-issue (``reissue_max`` 2), CHAN_RESET with ``retries`` 1
  (``reissue_max`` 0). A's read completes TIMEOUT (model: ``exp_bus_timeout``). The
  statuses, the data and, where the model predicts them (SUCCESS), the retries are the
  model's (``exp_cuts``, ``exp_bus_timeout``); the retries of CHAN_RESET and TIMEOUT are
  the rule's. A round fails unless the die logs show its scenario: the retry's feature
  write of entry 0, the silent status read after it, FFh on V and on A after the fault and
  ERR_CHAN_RESET (a channel reset, not a die reset), no array read of the page between the
  feature write and the FFh in (a) to (c) and exactly one in (d), with the FFh inside that
  read's tR; after a re-issue a feature write of entry 0 again followed by an array read,
  none without one; array reads of the page 1 + cut reads + re-issues; no feature write
  but entry 0 and the default, the default last. Every wait is bounded in cycles; in
  ``TOP_TESTS_COMMON``, seed 1 only (the fault points are keyed to the die logs).
  Runs, seed 1, builds with coverage (``make top-<config>-retry_cut_reset``): on the tree
  whose front end counts a retry from every NAND completion but NST_ABORTED and
  NST_OFFLINE, boot: (a), (d1), (d2) pass, (b) and (c) fail with ``retries`` 1 ("V's read
  completed with retries 1, expected 0 (the retry's array read never reached the die)").
  On the tree whose front end counts from ``read_sent`` while the sequencer leaves it
  clear, boot and datacenter: (b) and (c) pass, (a), (d1) and (d2) fail with ``retries``
  0 ("expected 1 (the retry's array read reached the die once)", and the scoreboard's "0
  retries used, expected 1" in (a) and (d1)). With the sequencer that sets ``read_sent``
  from an event of the read's own busy wait, boot and datacenter: every round passes (5 s
  and 131 s of wall time; boot also on seeds 7, 13, 20, 25 and 33, the simulator run
  alone). Boot, seed 1: in (a) the retry's feature write reaches V at cycle 3,035, A's
  status read goes silent at 3,064 and V gets the channel reset's FFh at 7,248; in (c) V's
  tFEAT poll goes silent 58 cycles after its feature write; in (d) A goes silent 266
  cycles after V's retry feature write, inside the retry's tR.

``random_full``
  The random stream of ``random`` widened to the faults and controls of the interface
  contract, on the seed of the run (``dv/top/idn_test_random_full.svh``). Per seed:
  suspend on (CTRL.suspend, opcodes 61h/D2h) on three seeds of four; PHY receive jitter
  (split groups up to 30 %, pauses up to 20 % of cycles, pair mode on half the seeds) and
  transmit credits delayed by 1..12 cycles on up to 40 % of the played entries (the credit
  knob of ``idn_phy_model``); random AXI latency and backpressure; random NAND timing
  registers; R/B or status polling; rings of 8 to 64 slots and a completion ring of 16 with
  a fast or a slow reaper. 160 commands in four epochs: reads of preloaded pages at mixed t
  with 0..t+1 errors per sector (36 %); erase, programs of the next page and reads of
  programmed pages of one shared block per die, all through ring ``die % 4`` so that
  acceptance order is posting order, the order the model predicts in (22 %); reads of a
  fresh page with t+1 errors in one sector on its first one to three reads, retry_max from
  one below to one above that, ``retry_first`` drawn from 0..15 with half the draws in
  13..15 so that the entries wrap to 0 (8 %; a quarter of them with SLVERR or DECERR on the
  read data); raw reads; SLVERR or DECERR on the read data of reads and on the host data
  of programs (some on the shared block, which is then erased before its next use); aborts
  before the fetch (written before the descriptor is posted: ABORTED, nothing on the die),
  soon after posting (ABORTED, or the NAND result with ``abort_late``), and while the die
  sends the victim's page (a row with no other command in flight; only the NAND result
  with ``abort_late`` is allowed). Each epoch ends at a checkpoint: the block drains (every
  frame free, no tag busy), or, after epoch 1 always and after epoch 0 or 2 on half the
  seeds, one reset pin is asserted alone under traffic (``rst_ni`` or ``hrst_ni``, drawn;
  by the contract either resets both domains, and the bench's agents and checkers see both
  pins combined). At a reset every command posted before it has completed and been checked
  or is dropped: a completion after the reset for a dropped command is an unexpected
  completion; right after the reset every frame must be free and no tag busy; the model
  forgets the pages of dropped programs, the shared blocks of dies with a dropped program
  or erase are erased before their next use, and every injected error is cleared in the
  dies and the model. Then the firmware programs the registers again and resets every die
  by descriptor. At each checkpoint the read-retry feature writes of every die since the
  last one must be exactly the table entries ``(retry_first + k) mod 16`` of the retries
  the model predicted (a prefix of them for a read that ended in an AXI error or was
  dropped; the default is not counted). At the end every known page of the shared blocks
  is read back. Prints the counts per kind and the resets.
  Run on this tree with the firmware model that frees a tag only after its REG_CPL_HEAD
  write (builds with coverage): all 20 named seeds pass in boot (``make random-20``'s
  boot half, each seed its own target), and so do the 173 top-level runs of ``make
  test-top-boot`` (its XOR unit bench runs not run); the same 20 seeds pass in boot on the
  tree before that change.
  In datacenter seed 13 passes (``make top-datacenter-random_full-s13``, 111 s of wall
  time after a build of 16 minutes); no other datacenter seed and no other datacenter
  test was run with the change.

``slverr_after_retry``
  Six full-page reads (t_min and t_max, the errored sector first, last or in the middle of
  the page) with t+1 errors on the first read of one sector and retry_max 3. The model
  predicts the read without an AXI error (one retry); once the die has taken the retry's
  feature write, the command's host buffer answers SLVERR on writes. The completion must be
  AXI_ERROR with the model's retry count (at least one); the page then reads back normally.
  Fails unless SLVERR was armed during a retry in every round.

Run on this tree's RTL (the sequencer's channel-wide reset, no offline dies), boot, seed
1, builds without coverage (``make test-top-boot``: 73 of 76 runs pass; the failures are
``cache_program``, listed, and the two below): ``flush_decode_phases`` passes (30 rounds,
15 with die 1's read cut by the flush, 240 sectors checked, none wrong) and
``slverr_after_retry`` passes (six rounds, SLVERR armed after the retry's feature write
in each). ``die_timeout_local`` fails as it should on that RTL: the healthy dies get FFh
and their operations end CHAN_RESET ("healthy die 1 got 1 FFh (channel reset)",
"status 0a, expected one of 00"). ``die_offline`` fails as it should: REG_DIE_OFFLINE
answers PSLVERR (not in this tree's register file), a neighbour's erase ends CHAN_RESET,
and the die whose reset failed stays in service (commands sent to it while busy).
Datacenter, seed 1, build without coverage, the four tests alone: ``flush_decode_phases``
passes (40 rounds, 20 with die 1's read cut, 1,280 sectors checked, none wrong),
``slverr_after_retry`` passes, ``die_timeout_local`` fails as in boot (the three healthy
dies get FFh, their reads end CHAN_RESET) and, with two dies of channel 0 stuck at once,
the second stuck die's read ends CHAN_RESET instead of TIMEOUT (its time-out event lost
at the first die's flush); ``die_offline`` fails as in boot (REG_DIE_OFFLINE answers
PSLVERR, the neighbours' reads end CHAN_RESET, commands reach the busy die). None of the
four has run against RTL with per-die recovery and offline dies.

``read_merge``
  On one idle die, each case after every earlier command completed. REG_READ_MERGE must
  read 256 after reset. (a) The two planes of one page (blocks 2k and 2k + 1) posted in
  one doorbell: one two-plane array read of both rows and a 32h on the die, no other
  array read of either row. (b) Window 0: three lone reads give the base time from post
  to the die's 00h (must be under 800 cycles). (c) Window 3,000: a lone read's post to
  00h must lie between 3,000 and 3,000 plus the base time plus 400. (d) A lone read, then
  a read of another page 1,200 cycles later: the first read's 00h must come after the
  second post, within the base time plus 400 of it and before the window's end. (e) A
  lone read, then its plane partner 1,200 cycles later: one two-plane read (32h), its 00h
  after the partner's post.

``cache_late``
  tR 5,000 cycles, tADL 12,000 cycles (so a program's confirm comes well after the next
  page's host copy and encoding could reach the sequencer), tCBSY 40, tRCBSY 30. (a) On
  dies 1 and 0: page 0 of a block alone; once its 30h is on the die, page 1 is posted: a
  31h and then a 3Fh must follow page 0's 30h, no further 30h, one array read of each
  page, page 1 posted before page 0's tR ended. (b) On die dies_per_channel + 1 and on
  die 1: page 0 of a fresh block alone; once its 80h is on the die, page 1: page 0
  confirmed 15h, page 1 10h, page 0's confirm after page 1's post, no chain left open.
  (c) On die 0 and die dies_per_channel + 1: as (b), with a read of another block posted
  first in page 1's doorbell: no 15h, both pages confirmed 10h, the read's array read
  before page 1's program, no suspend (suspend disabled). The programmed pages are read
  back; the scoreboard checks every byte against the reference model.

Re-issue, merge window and late-bound cache tests
  Run on the integration tree with the sequencer's read re-issue, the read merge window
  and the late-bound continuations, builds without coverage. Boot, ``make
  top-boot-<run>``: ``read_merge`` and ``cache_late`` pass on seeds 1, 7, 13, 20, 25 and
  33; ``flush_decode_phases`` and ``die_offline`` pass on seeds 1, 7 and 13
  (``flush_decode_phases`` seed 1: 30 rounds, 15 with die 1's read cut, each re-issued
  once and completed SUCCESS, three cut rounds in every phase, 240 sectors checked, none
  wrong). In ``read_merge`` (boot) the base time from post to 00h was 108 to 127 cycles,
  a lone read at a 3,000-cycle window reached 00h 3,085 to 3,128 cycles after its post,
  and the read that waited ended its wait 91 to 130 cycles after the second read's post.
  Datacenter, seed 1: ``read_merge`` (also seeds 7, 13, 20, 25, 33), ``cache_late`` and
  ``die_offline`` pass, and ``flush_decode_phases`` passes (40 rounds, 20 with die 1's
  read cut, each re-issued once and completed SUCCESS, four in every phase, 1,280 sectors
  checked, none wrong); ``cache_late`` also passes on seeds 7 and 13. Not run:
  ``cache_late`` on seeds 20, 25 and 33 in datacenter (started, stopped unfinished), ``flush_decode_phases`` and
  ``die_offline`` on further datacenter seeds, the suspend-enabled variant of a read
  closing a program chain, ``make test``. No planted bug was applied to check that the new
  checks fail.

R/B faults, AXI stalls, trusted tag-table words, flush results and cache-program waits
--------------------------------------------------------------------------------------

Each runs in both configurations (``TOP_TESTS_COMMON``); the behaviour checked is the
interface contract's section "R/B cross-check, AXI stalls, command-memory copies, flush
results and cache-program waits", with every command checked by the scoreboard against
the reference model.

``rb_fault``
  R/B polling on (``CTRL_POLL_RB``), ``REG_TIMEOUT_READ`` 8,000. R/B of die 0 forced high
  from the start, R/B of the first die of the last channel forced low once its first array
  read runs; per round a read, a program, an erase and a read-back of the program on every
  die. Every command must complete with the model's status and data (on the stuck-high
  die the status read at the first ready sample finds the die busy; on the stuck-low die
  the status read before the time-out finds it ready; never TIMEOUT or UNCORRECTABLE).
  Then REG_RB_FAULT must hold exactly those two bits, ERR_RB_FAULT must be set and the
  error interrupt must have risen; a second round with R/B still forced and the bits set
  (status polling) must complete exact; R/B released and the bits written (write 1 to
  clear), REG_RB_FAULT must read zero and a last round must complete exact without
  setting a bit or ERR_RB_FAULT again.

``axi_stall``
  ``REG_TIMEOUT_AXI`` 2,000 core cycles. The AXI model withholds ARREADY, AWREADY, then
  WREADY from the next valid of its channel for 7,500 host cycles (about three time-outs)
  while a read and a program run: both complete exact, the channel's bit of REG_AXI_STALL
  (``AXI_STALL_AR``, ``_AW``, ``_W``) alone and ERR_AXI_STALL are set, and the bit reads
  zero after its write 1 to clear; holds of 1,200 host cycles (half a time-out) on AR and W
  set no bit and no ERR_AXI_STALL. Then the model never answers the next
  ``axi_max_writes - DMA_CPL_IDS`` data writes, so every data-write ID stays taken: the
  reads posted then (that many and three more) complete ``ST_AXI_TIMEOUT``, a program and
  an erase beside them complete normally, AXI_STALL_WID and ERR_AXI_STALL are set,
  REG_STAT_AXI_TIMEOUT grows, and the test goes on by completions (every tag and frame
  back, no wait on the watchdog). The withheld responses are then given: the block must
  take them (dropped as late) and reads must complete exact again. The AXI model flags a
  valid withdrawn while its ready is held.

``ctrl_ecc_copies``
  Through ``idn_dv_cmem_flip``, right after a write of the command's word, with the
  storage instances and layouts of the front end chapter (``u_prog_ram`` and
  ``u_prog_copy_ram`` for the progress word, ``u_cpl_copy_ram`` for the second copy of the
  completion fields): two adjacent bits of the progress word in either copy, or of the
  completion-field copy: the command must complete with the model's status and data,
  REG_STAT_CTRL_ECC must grow, no tag busy and every frame free; two adjacent bits of the
  static word outside its completion fields (the retry fields above ring and desc_index
  in ``fe_static_t``): ST_CTRL_ECC with ERR_CTRL_ECC and the completion's own ring and
  index (a completion the scoreboard can match only by its tag is an error). Reads and
  programs, two rounds on two dies, beside reads of other dies. Not built: both copies of
  one word uncorrectable at once.

``flush_results``
  ``flush_decode_phases`` with the flush-result checks: in every round neither read may
  complete ST_PAIR_ERROR and ERR_CODEC_PAIR must stay clear (reserved for a pairing
  mismatch outside a flush); the neighbour's read cut by the flush must complete SUCCESS
  with every sector's data (host memory compared with the model) or CHAN_RESET after
  exactly reissue_max re-issues, as in ``flush_decode_phases``.

``cache_wait``
  Two-plane programs of pages 0..3 of blocks 40 and 41 of die 1 posted together, tPROG
  12,000, tCBSY 40; the AXI model answers every read burst of the host data of pages 1..3
  600 host cycles late (200 in datacenter). REG_CACHE_WAIT must read 4,096 at reset; with
  it the die must see at least one 15h and a chain ended by 10h; the same on blocks 44 and
  45 with REG_CACHE_WAIT = 0 must use no 15h. Every program's completion is checked and
  every page is read back against the model.

``order_insert_event``
  Block-order inserts in the cycle of another block's chain exit (the case of mutant
  m23). A descriptor burst is accepted at least nine cycles apart and a command that
  waits for nothing links five cycles after its acceptance, so the commands of one burst
  never meet that way; the test makes a cascade of chain exits instead: a program of die
  dy's block Y whose host data the AXI model holds (fixed AXI latency of 8 host cycles),
  with six erases of Y parked behind it, and on die dz (tR 5,000 for its first read) a
  long-pending read of block Z followed by a burst of six reads and a program of Z, each
  inserted behind Z's pending youngest command. When the data is let go the program links
  and every parked erase follows, one exit every four cycles. A probe bound into
  ``idn_fe_order`` (``idn_dv_order_probe``) records the cycles of inserts and chain events:
  round 0 measures the cascade's and the inserts' offsets (its doorbell 1,600 cycles after
  the release, or once the cascade has come where it comes later, as a datacenter page's
  fetch and encoding may take longer), and rounds 1 to 24 place the burst's doorbell so
  that its first inserts fall on the cascade, one cycle later per round; a round whose
  cascade comes more than 96 cycles from the calibrated one (and within 3,200 cycles of
  the release: a run found later is another group of chain events) sets the offsets of
  the rounds after it. Datacenter, seed 1, the earlier form of the test (the offsets of
  round 0 only): the burst's inserts came 4 cycles apart (43, 47, ... 67 cycles after the
  doorbell), the cascade 1,264 cycles after the release in round 0 but 644 and 640 in
  rounds 1 and 2, so every insert fell some 600 cycles after the cascade and none in an
  exit's cycle. The reworked test in datacenter, seed 1 (the CI run of the merged tree):
  inserts fell in a chain exit's cycle in round 6 (7 of them), every block in acceptance
  order; passes. The sweep ends
  once three inserts have fallen in a chain exit's cycle (every round run is checked in
  full; the rounds left would only repeat the case at other alignments). In boot, seed 1:
  round 0's doorbell stays at 1,600 cycles (the cascade at 1,184), inserts fell in an
  exit's cycle in rounds 2, 3 and 5, so six rounds run (100,362 cycles, against 25 rounds
  and 416,627 cycles before). Fails when no insert fell in a chain exit's cycle, when a
  command is not
  completed, on any scoreboard mismatch of data or status, or when a block's log of array
  operations differs from the model's acceptance order (the per-command count of array
  operations is off: the erases of Y share a row).

The reset kinds of the fault campaign check the error interrupt line through every reset
(the campaign's table), and the campaign has the kinds ``axi_no_response_write``,
``cmem_flip_single`` and ``cmem_flip_double``; ``rb_stuck_low`` and ``rb_stuck_high``
expect the R/B cross-check's outcome.

Run in boot only, seed 1 unless named, builds without coverage. On this tree alone (the
R/B cross-check, the AXI stall reports, the tag-table copies, the flush results and the
cache-program wait not in it): ``flush_results``, ``order_insert_event`` (27 inserts in a
chain exit's cycle, in 19 of its 25 rounds), ``faults_axi_no_response_write``,
``faults_cmem_flip_single``, the three reset kinds, and ``flush_decode_phases``,
``ctrl_ecc``, ``axi_timeout``, ``faults_axi_no_response_read`` and ``smoke`` (after the
bench changes) pass; ``rb_fault``, ``faults_rb_stuck_high`` (commands to the busy die,
status 01h), ``faults_rb_stuck_low`` (status 06h, no REG_RB_FAULT bit), ``ctrl_ecc_copies``
and ``faults_cmem_flip_double`` (a progress word uncorrectable in its one copy completes
ST_CTRL_ECC), ``axi_stall`` and ``cache_wait`` fail. On a merge of this tree with the
sequencer's R/B cross-check, the tag table's copies and the flush results (without the AXI
stall reports and the cache-program wait): ``rb_fault`` (seeds 1 and 7),
``faults_rb_stuck_high``, ``faults_rb_stuck_low``, ``ctrl_ecc_copies``,
``faults_cmem_flip_single``, ``faults_cmem_flip_double``, ``flush_results``,
``order_insert_event`` (seeds 1, 7 and 13: 27, 35 and 28 inserts in a chain exit's
cycle), ``faults_axi_no_response_write``, the three reset kinds, ``flush_decode_phases``,
``faults_flush_decode_phase``, ``reissue``, ``ctrl_ecc`` and ``smoke`` pass
(``ctrl_ecc_copies`` with its flips of both progress copies and of the completion-field
copy applied); ``cache_wait`` fails (no 15h with REG_CACHE_WAIT at 4,096). With the DMA's
ready and ID wait reports merged too, ``smoke``, ``axi_timeout``,
``faults_axi_no_response_read`` and ``faults_axi_no_response_write`` pass and
``axi_stall`` fails in its first case, as without them: the descriptor fetch whose
ARREADY is held 7,500 host cycles is ended as an AXI time-out (REG_ERR_CAUSE 202h,
REG_DESC_ERR naming ring 1 index 0) and its descriptors dropped, so the commands never
complete and REG_AXI_STALL stays zero, where the contract keeps the wait and reports it.
On this tree alone ``ctrl_ecc_copies`` also finds no second-copy RAM to flip. The positive paths of
``axi_stall`` and ``cache_wait`` (the wait reported, the cache program formed) have not
been seen, so their timing (hold lengths, the late host data of ``cache_wait``) is not
checked against an implementation. Not run: any of these tests in datacenter, seeds other
than those named, ``make test``.

Seeds
-----

Every top-level test runs on ``TOP_SEED`` (1). The tests whose outcome rests on timing
(``TOP_RANDOM_TESTS`` in ``dv/top.mk``: ``random``, ``read_merge``, ``cache_late``,
``axi_timeout``, ``reissue``, ``suspend_latency``, ``credit_late_flush`` and
``credit_lost_flush``) also run on the named seeds 7, 13,
20, 25 and 33 (``TOP_RANDOM_SEEDS``), as ``<test>-s<seed>``: in ``make test`` in boot
(``TOP_SEEDS_CI_boot``), and in datacenter in ``make seeds``, outside CI
(``TOP_SEEDS_CI_datacenter`` is empty). Reason: the 30 datacenter runs of the first six
took about 7,000 s of the 18,512 s of datacenter simulation of the last CI run before the
change (``cache_late`` alone about 440 s a seed), more than a third of it, and CI has a
time aim of half an hour;
the same seeds still vary the host-path timing in boot in ``make test``, every one of
these tests still runs in datacenter in ``make test`` on ``TOP_SEED``, and ``make seeds``
keeps the datacenter seeds runnable and judged (``dv/summarize.py``, the same known-failure
list).
``random_full`` runs on the 20 named seeds of ``TOP_FULL_SEEDS`` in ``make random-20``
(both configurations) and on the first four of them (1, 2, 3, 5) in boot in ``make test``.
The codec bench runs on seed 7 (``CODEC_SEED``). The XOR unit bench runs every test on
``XOR_SEED`` (1), and ``stripes`` and ``rebuild`` also on 7 and 13 (``XOR_RANDOM_SEEDS``),
as ``<test>-s<seed>``. ``make formal-sim`` runs its benches on seed 1 (``FORMAL_SEED``).

Coverage and the CI command
---------------------------

The test builds carry Verilator line, branch and covergroup coverage (``TOP_COVERAGE``,
``CODEC_COVERAGE``, ``XOR_COVERAGE``; ``--coverage-line`` with the exclusions of
``dv/coverage/coverage.vlt``, ``--coverage-user`` for the covergroups), and every run of
``make test`` writes its database (``build/coverage/<run>.dat``). ``make coverage-boot``
and ``make coverage-datacenter`` merge the databases of one configuration's runs (codec,
XOR unit and top-level benches) and fail below 90 % of the RTL's lines or branches;
``make coverage`` merges both configurations and also fails on a cover-point bin below its
goal (``dv/coverage/cover_goals.txt``; the goals are set over both configurations, so the
per-configuration targets print their bins below goal without failing on them). The
coverage targets depend on the same run targets as ``make test``: after ``make test`` they
run nothing again, so in CI coverage costs the instrumentation of the builds and the
merges, not a second set of runs. A run that failed and wrote no database is named and
left out; a passing run without one fails the target. Exclusions, each with its reason:
the benches (``coverage.vlt``: every file under ``dv/``), branches that end in ``$stop`` or
``$fatal`` (left out by Verilator), and the bodies of functions called only to compute
parameters (``dv/coverage/cov_report.py``, listed in every report: they run at
elaboration, never in simulated hardware).

The CI command (``.ci/run``, ``make -k -j<cores> ci``) runs ``lint``, ``test``, ``elab``,
``formal``, ``formal-sim``, ``coverage-boot``, ``coverage-datacenter``, ``coverage`` and
``mutants`` in one make, so one job pool serves every build and run. The datacenter
top-level model is its first prerequisite and the longest datacenter runs are the first
runs of ``make test`` (``TEST_RUNS_LONG`` in the ``Makefile``), so that the short runs fill
the cores beside them instead of the long ones starting last. ``make mutants`` builds its
copies with the flags of the test builds (coverage included).

Measured on this tree, on the shared development machine (other syntheses, layouts
and builds beside it, load 10 to 24 on 8 cores), so wall times are those of a
loaded machine; CPU times are given where they were taken.

* The whole CI command (``CI_JOBS=6 .ci/run``, compiler cache warm) was stopped
  unfinished after about 4,100 s, with 48 of the 103 datacenter top-level runs done. The
  datacenter model was ready at about 1,300 s (verilate 622 s, compile 473 s: only the
  bench's class group was compiled again); its first run started about 700 s later, behind
  the elaboration, proof and SVA-bench jobs that make had queued while the model was
  built (make's job queue is first come, whatever the order of ``ci``'s prerequisites).
  ``flush_decode_phases`` took 1,827 s there, ``fig_read_2plane`` 1,029 s,
  ``fig_program_2plane`` 1,041 s, ``cache_program`` 880 s, ``cache_late`` 775 s. The jobs
  that had ended by the stop had used 11,444 CPU-s. ``mutants`` failed at its table check
  (m12), so no mutant ran.
* Two cores: ``taskset -c 0,1 make -k -j2 coverage-boot`` (the boot half: the codec, XOR
  and top-level boot builds with a warm cache and their 164 runs, and the merge) took
  2,405 s of wall time and 978 s of CPU time (the two cores were shared with the other
  jobs). A two-core machine of its own needs at least half the CPU time of a run: 489 s for
  the boot half, more than 5,700 s for the whole command (the 11,444 CPU-s above and the
  runs not done).
* C++ optimization of the model, boot top-level coverage build: ``-O2`` took 274 CPU-s to
  build against 226 CPU-s at ``-O1`` (``-O1`` with the compiler cache off, ``-O2`` the first
  ``-O2`` build of this tree through it), and four runs
  (``random``, ``reissue``, ``read_merge``, ``order_chain_collide``, seed 1, run at the same
  time) took 3 to 7 % more CPU time at ``-O2``; so ``TOP_OPT`` stays ``-O1``. The
  datacenter ``-O2`` build was stopped unfinished after 29 minutes on the loaded machine:
  not measured in datacenter.
* Coverage instrumentation, the same four boot runs at the same time: 42 to 47 % more CPU
  time than a build without coverage (``TOP_COVERAGE=``); the boot merge took 65 s.
* Test lengths. The four longest datacenter runs of the last CI run (20 to 40 minutes
  each: ``order_insert_event``, ``flush_results``, ``suspend_near_timeout``,
  ``flush_decode_phases``) were shortened where a round repeated a case, each still
  checking what it checked; simulated core cycles, boot, seed 1, coverage build, before and
  after (the datacenter runs scale with them; not all measured in datacenter):

  * ``order_insert_event``: 416,627 to 100,362 cycles. The sweep ends once three inserts
    have fallen in a chain exit's cycle (6 of 25 rounds in boot); every round run is
    checked in full (data, status, block order of every command), and the rounds left only
    repeat the same case at other alignments. It still kills m23.
  * ``suspend_near_timeout``: 360,230 to 95,920 cycles. 8 rounds instead of 32: the second
    read is timed from the latencies the first round measures (the suspend latency, the
    status read before the time-out), so 7 rounds at 8-cycle steps cover the 32-cycle
    window with margin (4 of them hit the cover point on seed 1, 2 on seed 7), where the
    earlier form swept 240 cycles blind.
  * ``flush_decode_phases``: 216,888 to 110,025 cycles; datacenter 184,883 cycles, 433 s
    of wall time (1,827 s in the last CI run). t_min and t_max only (20 rounds in boot, 20
    instead of 40 in datacenter; ``flush_results`` runs every t with the same
    checks and more); the reads after each flush, which show that both dies serve a read
    after the channel reset, read one sector instead of the whole page (the data of every
    sector is checked on the reads the flush cut).
  * ``flush_results``: about 216,800 to 164,904 cycles, the same one-sector reads after
    each flush; all its rounds kept. Datacenter: 40 rounds (20 with die 1's read cut),
    380,949 cycles, 873 s of wall time and 835 CPU-s at load 30 (about 1,700 s in the last
    CI run); passes.

  ``make ci`` was not run on this tree: its cost with ``coverage`` and ``mutants`` added is
  not measured. ``make mutants`` adds 22 boot top-level mutant builds (each recompiles the
  model files its line changes through the compiler cache; 230 to 280 s of wall time a
  mutant at ``-j3`` on the loaded machine, build and test), the codec and XOR mutants, and
  the proof; ``coverage`` adds one merge. The two-core run of the boot half was not
  measured again.

XOR unit bench
--------------

``dv/xor`` (package ``xor_tb_pkg``, one class per file, top ``tb_xor``; ``dv/xor/xor.mk``,
included from ``dv/top.mk``) checks ``idn_xor`` alone against its specification (the XOR
parity chapter, ``doc/units/xor.rst``): ``make xor-<config>-<run>``, part of ``make test``
in both configurations. The struct types and the configuration come from
``idn_dv_cfg_pkg``; the unit's sizes (open stripes ``S``, XOR words ``XW``, data words
``DW``) are computed from the specification's formulas, not taken from the unit's package.
``XOR_RTL_ROOT`` names the tree whose ``rtl/xor`` (with its packages, includes and common
cells) the bench is built against (the tree itself by default); a build that fails, or a
tree without ``rtl/xor/idn_xor.sv``, gives FAIL for every run of the configuration.

* Reference model (``xor_ref_model``): per stripe the data dies, bound frames, pages added
  and ended, broken flag, close (parity die, count) and accumulator (per sector, words
  0 .. XW - 1 masked past the metadata, and the address record); per rebuild context the
  output frame, mask, member count, members absorbed per sector, failed sectors, first
  failed member and buffer-ECC cause. It sees each command at its handshake edge and each
  tap and encode tap at its edge, and predicts the cause of every response, the words of
  every read-out and of every rebuilt sector, and the level outputs.
* Environment (``xor_env``): commands one at a time with random gaps; responses taken with
  random backpressure and matched to the expected ones (kind, stripe or context, tag,
  cause, slot, mask, die); an unexpected response, one that never comes, one in the cycle
  of its command, one whose payload changes while it waits, and XRSP_READY before its
  counted pages have ended are errors. Taps and encode taps from queues (one per cycle,
  random gaps); a buffer model with random ready and random in-order read latency that
  fails on a read of a word never written, more than 8 reads outstanding, a write outside
  the slots of a read-out or rebuild in progress, a word written twice, a word that differs
  from the model's, and a read-out response before all its words are written. Assertions
  in ``tb_xor``: a response and a buffer request held stable until taken, control outputs
  never unknown out of reset. At the end the pulses (``parity_done_o``,
  ``sector_rebuilt_o``, ``err_o``) must match the model's counts.
* ``stripes``: three rounds, each with a stripe on every stripe id at once (the first a
  full stripe of ``dies - 1`` data pages); random page counts, pages added in batches of
  frames, metadata from the slot or from the encode job per page (the encode job's meta
  ignored when the metadata is in the slot), random bytes past the metadata in the slot
  (never accumulated), now and then a word past the XOR words (ignored), sectors in random
  order, the taps of the pages interleaved with a page outside every stripe tapped
  alongside, pages ended in random order, the close before the first page or after the
  last; random backpressure and latency per round. Every parity read-out is checked word
  by word against the model and against the XOR of the pages the bench built.
* ``rebuild``: six rounds; a stripe built through the unit, then one page lost (a data page
  or the parity page) and a random sector mask rebuilt from the others: member sectors put
  in slots whose sector bits are the sector's (random bytes past the metadata and after
  the XOR words), absorbed in random order with several in flight, each slot reused after
  its XRSP_TAKEN. Variants by round: all members good; one member that will not deliver
  some sectors (XCMD_RB_FAIL); one member word with a double-bit buffer error (XE_BUF_ECC at
  XRSP_RB_END; the member's XRSP_TAKEN may carry XE_BUF_ECC, counted as a command ended with
  a cause). Each rebuilt sector is compared byte for byte with the lost page (data and
  metadata, zero past it); XRSP_RB_END gives the sectors not rebuilt and the first failed
  member.
* ``errors``: a die added twice (XE_DUP_DIE), taps of the refused frame and of a frame after
  its end (ignored), more pages than ``dies - 1`` (XE_COUNT at the add), more pages than the
  close's count (XE_COUNT at the add), more pages added than the close counts (XE_COUNT at
  the close, stripe freed), a parity die that is a data die (XE_DUP_DIE at the close), a
  page ended with keep 0 (broken, XE_BROKEN, the next stripe on the id reads out only its
  own data), a drop while a page is bound (XRSP_DROP only after the page ends, no XRSP_READY
  for the waiting close); after each case the levels match the model and the id works.
* ``reset``: resets while every id has taps in progress and while a parity read-out runs:
  ``init_done_o`` within ``(S + R) x page_sectors x XW`` cycles plus 16, no command taken
  before it, the levels low, no write after the reset, and the next stripes read out only
  their own data. Every test starts with the same reset check.

Fault campaign
--------------

``faults`` runs ``+FAULTS_PER_KIND`` rounds per kind (default 2 in boot, 1 in
datacenter); ``+FAULT_KIND=<kind>`` selects one kind, and the test name ``faults_<kind>``
runs that kind alone. ``make test`` runs every kind as its own simulation
(``faults_<kind>`` in ``TOP_TESTS_boot`` and ``TOP_TESTS_datacenter``), so that a kind
that hangs a channel cannot hide the kinds after it and ``make -j`` runs the kinds side by
side: two rounds per kind in boot, one in datacenter (a datacenter round takes about a
minute of simulation). The kinds are in three classes, one file each:
``idn_test_faults`` (the rounds, the tally and the kinds up to ``buf_flip_double``),
``idn_test_faults_load`` (host-side kinds under load) and ``idn_test_faults_bus`` (NAND-side
kinds). ``make faults`` runs 1,000 rounds per kind (``TOP_FAULTS_PER_KIND``) outside CI, one
process per kind, in boot or, with ``make faults CONFIG=datacenter``, in datacenter; the
logs are ``build/top_<config>/faults_<kind>.log``. An unknown kind fails.
Each round uses a fresh block, a die and a cycle drawn from the seed, and (for the die,
status, retry and AXI data kinds) a read on another die of the same channel, which may
complete CHAN_RESET, and one on another channel. Time-outs: read 8,000, program and erase
16,000 cycles. After the round a read of the faulted die must succeed, then the resource
check runs. Expected outcomes follow the faults and recovery chapter; kinds and the
expected outcome of the injected command:

========================= ===========================================================
kind                      injection and expected completion
========================= ===========================================================
die_stuck_busy            next array operation never ends (read, program or erase):
                          TIMEOUT
die_silent_status         no byte from the next status read on: TIMEOUT; a read the
                          block completes by R/B reads no status byte and may succeed
                          (data checked), but never after its die went silent
die_stop_data_out         stops after 1 .. page/2 bytes of the next data-out: TIMEOUT
program_fail_plane0/1     FAIL on one plane of a program pair: PROGRAM_FAIL for that
                          plane, SUCCESS for the other, plane_fail as in the contract
erase_fail                FAIL on one plane of an erase pair, plane alternating
retry_corrected           t+1 errors in one sector for the first k reads (k = 1..3):
                          SUCCESS with k retries
retry_exhausted           t+1 errors persistent, retry_max 1..3: UNCORRECTABLE or
                          CRC_ERROR with every retry used
axi_desc_slverr/decerr    error on the descriptor fetch: no completion, ERR_CAUSE bit 1
                          and REG_DESC_ERR naming ring and index
axi_data_read_*           error on a program's host data: AXI_ERROR
axi_data_write_*          error on a read's host buffer: AXI_ERROR
axi_cpl_write_*           even rounds one error on the completion slot: the completion
                          written again; odd rounds every write fails: ERR_CAUSE bit 2,
                          REG_CPL_ERR naming the slot, ring frozen (the block is reset)
slverr_during_retry       t+1 errors for k reads, SLVERR on the host buffer: AXI_ERROR
abort_queued              abort at a random cycle while queued behind a slow read:
                          ABORTED, or the NAND result with abort_late if the die took it
abort_in_array            abort at a random cycle of tR: SUCCESS with abort_late
abort_data_out            abort at a random column of the data-out: SUCCESS, abort_late
abort_codec_dma           abort up to 300 cycles after the last sector's data-out:
                          SUCCESS with abort_late
abort_program_late        abort at a random cycle after the confirm: the NAND result
abort_erase_late          with abort_late set, never ABORTED
reset_traffic             both resets at a random cycle under reads and programs, dies
                          reset by descriptor; the reads posted afterwards succeed
suspend_timeout           a read that suspends a program with the program's time-out
                          landing within 300 cycles of the suspend: program TIMEOUT or
                          CHAN_RESET, read SUCCESS, TIMEOUT or CHAN_RESET
abort_burst               reads queued at four slow dies (tR 4,000), 12 (boot) or 16
                          (datacenter) of them aborted back to back through REG_ABORT,
                          more than the die scheduler's abort queue of four: each
                          completes once, ABORTED or with its NAND result and abort_late
buf_flip_single           one bit of one data word of a read's sector flipped in the
                          bank RAM at the sector's release (before the copy to the
                          host): SUCCESS with the bytes exact, REG_STAT_BUF_ECC counts it
buf_flip_double           two bits of one word flipped the same way: ST_BUF_ECC and
                          ERR_BUF_ECC in REG_ERR_CAUSE (faults and recovery chapter,
                          "Double-bit buffer error")
core_reset_traffic        ``rst_ni`` alone (``hrst_ni`` alone), asserted for 1..40
host_reset_traffic        cycles under reads and programs as in reset_traffic: both
                          domains reset, the reads posted afterwards succeed; the AXI
                          and PHY models are reset by either reset (the system's
                          interconnect and PHY reset with the block)
doorbell_storm            reads on every ring posted without doorbells, then 20..59
                          doorbell writes in random ring order, each a tail between the
                          last one written and the ring's tail (repeats included): each
                          read once, no ERR_DOORBELL
sq_full                   twelve reads through ring 1 of four entries (three usable),
                          the firmware waiting on the full ring: each once
cq_full                   the firmware stops reaping while twelve reads complete into a
                          completion ring of eight entries, then reaps: each once, none
                          overwritten (the small rings only with ``+FAULT_KIND`` of the
                          kind, as in ``faults_<kind>``)
desc_corrupt_load         four corrupted descriptors (opcode 0 or 9, die or block past
                          the range, t above t_max, empty mask) among eight reads on
                          every ring: each the code the model predicts
abort_program_early       a program whose host data reads the AXI model holds, aborted
                          while held: ST_ABORTED, no array operation on its die
slverr_after_retry_start  SLVERR armed on a read's buffer once its die took the retry's
                          feature write: AXI_ERROR with ``retries`` >= 1
axi_no_response_read      the AXI model never answers a program's host data reads
                          (REG_TIMEOUT_AXI 2,000; released after the round's bound):
                          ST_AXI_TIMEOUT
rb_stuck_low              R/B of the die held low once its array read runs (R/B
                          polling): the status read before the time-out finds the die
                          ready, an R/B fault: the model's status (SUCCESS, data
                          checked), never TIMEOUT; the die's bit of REG_RB_FAULT (and
                          no other) and ERR_RB_FAULT set, then cleared by the test
                          (interface contract, "R/B cross-check")
rb_stuck_high             R/B of the die held high through a read or program (R/B
                          polling): the status read at the first ready sample finds the
                          die busy, an R/B fault: the model's status (SUCCESS, a read's
                          data checked), never UNCORRECTABLE; REG_RB_FAULT and
                          ERR_RB_FAULT as for rb_stuck_low
phy_credit_loss           the PHY returns no credit for 1..3 played entries of a read:
                          the channel's reads SUCCESS, TIMEOUT or CHAN_RESET, and
                          ERR_CHAN_RESET within three ``timeout_misc`` (the credit wait)
timeout_retry_feat        tFEAT of the die four times ``timeout_misc`` for the retry's
                          set features (restored at the die's FFh): TIMEOUT
timeout_two_dies          two dies of one channel stuck busy at once (read, program or
                          erase each): both TIMEOUT; the second die then serves a read
timeout_two_channels      the same with one die on each of two channels
flush_decode_phase        the read's data-out stops in the header, body, codeword end,
                          closing lane word or the next sector's header (round k: phase
                          k mod 5; sectors 0..page_sectors-2) beside a read of the
                          channel's other die: TIMEOUT, the other SUCCESS or
                          CHAN_RESET, every sector in host memory its data or the fill
axi_no_response_write     the AXI model never answers the writes of a read's data to
                          its host buffer (REG_TIMEOUT_AXI 2,000): ST_AXI_TIMEOUT; the
                          withheld responses are given at the end of the round and must
                          be taken (their write IDs come back)
cmem_flip_single          one bit of a command's word flipped right after its write
                          (``idn_dv_cmem_flip``), round k: the tag table's static word,
                          the first copy of its progress word, or the descriptor
                          buffer (k mod 3), a read or a program: the model's status and
                          data; REG_STAT_CTRL_ECC counts it (not required for the
                          progress word, which may be written again before it is read)
cmem_flip_double          two adjacent bits, round k: the first copy of the progress
                          word (the model's status and data, REG_STAT_CTRL_ECC counts:
                          the second copy is used), the descriptor's scatter-list word
                          (ST_CTRL_ECC, ERR_CTRL_ECC), or the descriptor's tag field
                          (dropped: no completion, REG_DESC_ERR names ring and index,
                          ERR_CTRL_ECC)
========================= ===========================================================

The reset kinds (``reset_traffic``, ``core_reset_traffic``, ``host_reset_traffic``) also
check that the error interrupt line does not rise from the reset's assertion to ten core
cycles after its release: a reset clears every error cause, and nothing sets one in those
cycles.

Not built as campaign kinds: bit errors in the second copies of the tag table's words
(``ctrl_ecc_copies`` flips them). Run on this tree in boot, seed 1, before the R/B
cross-check and the tag-table copies are in it: ``rb_stuck_low`` (status 06h, no
REG_RB_FAULT bit), ``rb_stuck_high`` (commands to the busy die, status 01h) and
``cmem_flip_double`` (its progress-word round completes ST_CTRL_ECC) fail;
``axi_no_response_write``, ``cmem_flip_single``, ``axi_no_response_read`` and the three
reset kinds pass.

Per kind it prints ``faults: <kind> injected <n> completed_once <n> lost <n> duplicated <n>
wrong_bytes <n> frames_leaked <n> hangs <n> wrong_status <n> errors <n>``: completed_once counts injected commands
that completed exactly once (or were reported as the contract allows); lost, commands of
the round with no completion within 120,000 cycles; duplicated, completions for nothing
pending; wrong_bytes, delivered or programmed bytes that differ from the model;
frames_leaked, frames missing from the free list after the round; hangs, rounds after
which the block had to be reset to serve the faulted die (the test then resets it and goes
on); wrong_status, completions whose status or plane_fail the model does not allow, and
results the kind checks itself (a flip that found no bank RAM, a missing ERR_BUF_ECC or
REG_STAT_BUF_ECC count, an abort checked against the die below); errors, every error line
the kind's rounds logged, whichever check wrote it (scoreboard, models, resource check,
the kind), so a line with errors 0 belongs to a kind whose rounds logged no error. Any
non-zero count among lost, duplicated, wrong_bytes, frames_leaked, hangs, wrong_status
and errors, or completed_once below injected, fails the test.

Aborts are checked against the die model's array log (every kind, every command of the
round): a command that completed ABORTED ran no array operation on its row (its block for
an erase) since it was posted; a command whose completion entry was first addressed more
than 200 host cycles after the abort's register write (the abort had reached the front end
before the entry was written) and that did not complete ABORTED or DIE_OFFLINE was taken
by its die and must carry abort_late. Before this check the campaign required abort_late
of every read aborted after its confirm whatever the time of its completion, and did not
count that error in the tally.

Notes on the checks:

* A read with more than t errors in a sector must complete UNCORRECTABLE or CRC_ERROR with
  that sector in the failed mask; a clean or corrected status for it is an error.
* Corrected counts (largest and total) are checked on every read that completes with its
  sector results (SUCCESS, ERASED, UNCORRECTABLE, CRC_ERROR) whenever the model knows
  every sector: the sum and maximum over the clean and corrected sectors, on whichever
  attempt they succeeded (the front end adds every CLEAN and CORRECTED result; the counts
  carry over retries). Retries are checked whenever the model knows every sector.
* Every delivered sector is compared in full under those four statuses; the host bytes of
  failed and erased sectors must still hold the firmware's fill pattern, since the front
  end copies neither (front end chapter, read flow).
* A program's page on the die must equal the model's page, every byte of
  ``CFG.page_bytes``: the packed layout of the interface contract ("Packed flash pages"),
  sector s's scrambled codeword (data, metadata, CRC, parity of the descriptor's t) at
  column ``s * sector_pitch(t)``, its pad up to the pitch 0xFF, and 0xFF past the last
  sector (80h starts each plane's page register at 0xFF). The scrambler's keystream is the
  page's (seed of the row with sector index 0) at the byte's column. A raw program stores
  the first ``sector_pitch(t)`` bytes of each host slot of ``slot_bytes`` at the same
  columns (the rest of the slot is not programmed); a raw read is compared over those
  bytes of each slot only (the rest is undefined).
* An abort completes ABORTED (abort_late 0) only for a command the die did not execute; a
  command the die executed (in its array operation, in data out, in the codec or the DMA)
  completes with its NAND result and abort_late 1 (faults and recovery chapter, "Abort by
  tag" and the status table). abort_late is never set with ABORTED nor for a command no
  abort was written for; the scoreboard checks that on every completion. In the suspend time-out case each command may complete with its own
  status or TIMEOUT; it must complete exactly once, and delivered data must be right.
* Under reset the commands in flight are dropped from the scoreboard; pages touched by the
  interrupted programs are not read afterwards.

Acceptance figures
------------------

Each is printed as ``figure: <name> <value> <unit> target <op> <value>`` (or ``(no
target)``). ``dv/figures.txt`` declares, per make target, the figures its log must print,
with the comparison and the target (the requirements' figure, or the configuration's limit
for the AXI peaks); ``dv/summarize.py`` (``make test``, ``test-top-<config>``,
``test-codec-<config>``) fails the run on a declared figure that is not printed, and on one
that misses its target unless ``dv/known_failures.txt`` lists it with its best value and
reason (a listed figure that meets its target, or falls below its listed best, fails the run
too). The datacenter figures are gated; in boot each name carries the suffix ``_boot`` (the
workload scaled to the configuration as each test says), is declared as printed, and is not
gated. All cycles are core cycles (2.5 ns); the AXI memory model runs on the host clock, so
"100-cycle AXI latency" is set as 125 host cycles (250 ns, 100 core cycles) from the
address (read) or last data beat (write) to the first R beat or to B, with every ready and
valid high (no backpressure).

The three throughput figures are counted by ``idn_fig_meter`` at the block's ports only,
never from the design's state: on the AXI master port (handshakes sampled as the memory
model samples them) and on the PHY transmit interface of each channel (the entries the
block pushes; the PHY model plays them in order from its eight-entry FIFO, so a window of
pushes is the window of played entries shifted by at most eight cycles). A command's
completion time is the write response (B) of the burst that carries its completion entry
(the tag is byte 0 of each 16-byte entry in the W beats to the completion ring). Data
bytes are the bytes the W beats of a burst into the host data buffers strobed, counted at
that burst's B (OKAY only), or, for reads from the data buffers, the bytes of each R beat
at or after the burst's address, counted when the block takes the beat. Each test fails
(an error, so the test fails whatever the figure) if a figure is above its path's ceiling:
the AXI data path (64 bytes per host cycle, 80 bytes per core cycle in datacenter), and the
DQ buses' data (four bytes per cycle per channel times the channels, times the sector's
host bytes over the page-data bytes the DQ buses moved per sector in that run, status
bytes left out).

Steady window of the read and program figures: each die is fed by a process of its own,
in page order (plane 0 then plane 1 of each page), which keeps num_tags / dies commands of
that die in the block (8 in datacenter, 4 in boot): the first of them go round the dies,
one pair of every die per host cycle (page-major, as firmware fills the block), the later
ones as the die's older commands complete, so no die waits for a command while the others
run; the test fails if a completion inside the window leaves its die with no command
posted and not completed. The doorbells of all feeders are rung by one process every 16
host cycles. The window opens
at the completion with which every die has completed its first command of the workload
and closes at the completion with which the first die completes its last; at least eight
pages per die.

read_2plane_cache_bytes_per_cycle (target >= 26), test ``fig_read_2plane``
  Every one of the 32 dies holds pages 0..K-1 (K = ``+FIG_PAGES``, at least and by default
  8) of blocks 0 and 1 (both planes), preloaded with the model's encoding of random data at
  t = 40, with 20 random bit errors per sector (persistent). tR 4,000 cycles. Two-plane
  16 KiB reads (16-sector masks), die d on ring d % 4, rings of 256 entries, fed as above
  (the die scheduler chains them into cache reads). Value: the data bytes of the write
  responses inside the steady window over its cycles. Printed beside it:
  ``read_2plane_post_to_completion_bytes_per_cycle``, all data bytes over the cycles from
  the first post to the last completion, and ``read_2plane_writes_peak``, the AXI model's
  peak of write bursts outstanding under this workload (no target). The test checks that every read succeeds and that
  the bytes written with OKAY equal the bytes read, and prints the window, the bytes and
  the 30h, 31h, 3Fh and 32h confirms seen on the PHY interfaces.

program_2plane_bytes_per_cycle (target >= 24), test ``fig_program_2plane``
  Sequential two-plane programs on every die: pages 0..K-1 (``+FIG_PAGES``, at least and
  by default 8) of blocks 2 and 3, full masks, t = 40, random data, fed as above; tPROG
  12,000 cycles; AXI latency as above. Value: the bytes of the AXI read beats into the data
  buffers (descriptor fetches excluded) inside the steady window over its cycles. Printed
  beside it: ``program_2plane_completed_bytes_per_cycle``, the data bytes of the programs
  whose completions fall inside the window over its cycles;
  ``program_2plane_post_to_completion_bytes_per_cycle``, all data bytes over first post to
  last completion; ``axi_reads_outstanding_peak`` (target ``axi_max_reads``). Ceilings: the
  AXI read path; for the completed bytes the DQ data-in ceiling; for the AXI bytes that
  ceiling plus the data buffer's capacity spread over the window (the buffer may fill
  ahead of the bus).

random_4k_dq_busy_percent (target >= 80), test ``fig_random_4k``
  Every die holds 8 preloaded pages of plane 0 (blocks 0 and 2, pages 0..3) at t = 40, no
  injected errors; tR 4,000 cycles; AXI latency as above. Random 4 KiB reads, one per die:
  each die executes one read at a time, a random page and a random aligned group of 4
  sectors (the whole 2 KiB page in boot), while the firmware keeps that die's next read
  already queued in the block (two reads of each die in the block; the next is posted when
  the older one completes), so the firmware's reaping and posting are outside the die's
  loop. The firmware turns cache read off (the opcode table's 31h and 3Fh entries written
  without their valid bit) and every read of a die is to one plane, so no read chains or
  pairs with the queued one; a 31h, 3Fh or 32h confirm on any channel fails the test.
  Window: 20,000 cycles from the completion with which every die has completed a read.
  Per channel: the DQ beats carrying data, command or address bytes (a command or address
  entry is one beat, a data entry its WE or RE beats) over four beats per cycle of the
  window. Value: the lowest channel. Printed beside it: ``random_4k_dq_data_busy_percent``,
  the lowest channel's page-data beats alone (beats after a 70h, 78h, EEh, EFh, D4h, D5h,
  90h or ECh command to the die are status and feature bytes, left out), and every
  channel's two percentages (``_ch<n>``, no target). Ceiling: 100 % per channel.

decode_latency_t72_cycles (target <= 400) and decode_latency_clean_cycles (target <= 24), test ``fig_decode_latency``
  Idle block; one-sector reads (sector 3) of preloaded pages at t = 72 (t = 8 in boot:
  ``decode_latency_t8_cycles_boot``, ``decode_latency_clean_cycles_boot``), one at a time,
  four with 72 errors in the sector and four without; AXI latency 2 host cycles, no
  backpressure. The four error placements: random; spread evenly from the first codeword
  bit to the last (the last in the last partial beat); the last 72 bits (parity and the
  last partial beat); the first 72 bits. End points (architecture chapter, "Latency end
  points"): from the rising edge at which the block takes the last byte of the sector's
  codeword from ``phy_rx_i`` (the PHY model records the edge when it puts that byte on the
  pins, after any receive-timing knob) to the rising edge of the codec response handshake
  in ``idn_top`` whose response carries the command's tag and the sector (observed inside
  the DUT by ``idn_dv_rel_probe``, bound into ``idn_top``). Value: the largest of the four.
  The test also prints, as information without a target, the time from the same last
  beat to the AXI AW handshake of the first write burst to the sector's host buffer
  (``decode_to_host_write_t72_cycles``, ``decode_to_host_write_clean_cycles``), which adds
  the front end's DMA start and the AXI clock-domain crossing.

axi_writes_outstanding_peak (target >= 16), test ``fig_axi_writes``
  Host-write saturation. Every die holds pages 0..3 of blocks 0 and 1 at t_min, no injected
  errors; tR 2,000 cycles. Each die reads one sector at a time (``+FIG_READS`` reads per
  die, at least 4, by default 32; the sector and page change from read to read), die d on
  ring d % 4, fed as above (num_tags / dies reads of the die in the block). Each read's
  sector (1,024 bytes; 512 in boot) is scattered over eight equal segments (128 bytes; 64
  in boot), each in a 4 KiB page of its own at a random granule offset, so every sector
  leaves as eight short write bursts (two beats each in datacenter, eight in boot) and one
  completion burst. The AXI memory
  answers reads 125 host cycles after AR, with no backpressure, and holds every write
  response a random 300 to 500 host cycles (``$urandom``, so the seed sets it) after the
  burst's last W beat, so the write IDs stay held and the DMA's new bursts wait for one.
  Counted by ``idn_fig_meter`` at the block's AXI port over every write ID, data and
  completion bursts alike: a write transaction is outstanding from its AW handshake to its
  B handshake (a B taken at the same edge as an AW leaves first). Value: the peak of that
  count over the run, target the configuration's ``axi_max_writes``. The DMA issues data
  bursts only while fewer than ``axi_max_writes - DMA_CPL_IDS`` (15 of 16) write IDs are
  held by data bursts; the sixteenth is reached only when a completion burst is issued while
  fifteen data bursts are outstanding, and the figure counts it. Printed beside it:
  ``axi_writes_outstanding_avg``, the time average of the same count over the steady window
  (from the completion with which every die has completed its first read to the one with
  which the first die completes its last). The test fails if a read does not succeed, if
  the data bytes written with OKAY are not the sectors read, or if the count exceeds
  ``axi_max_writes`` or is not zero at the end; the scoreboard checks every read's data.

Results
-------

The CI command on the tree of this release's merges (``.ci/run`` on a clean clone, ``make
-j8 ci``, coverage builds, compiler cache warm, other datacenter runs beside it for its
first 45 minutes): 4,345 s. lint (with ``lint-sw``), elab, 53 of 53 formal tasks and 13
of 13 SVA benches pass; ``make test`` ran 321 runs, 316 passed and five failed, each
listed in ``dv/known_failures.txt`` with its error lines (``axi_stall`` and
``suspend_near_timeout`` in both configurations, ``order_insert_event`` in datacenter; the
last was added to the list after the run, and the summary recomputed with it reports no
other failure). The fault campaign printed 94 ``faults:`` lines (47 kinds, two rounds in
boot and one in datacenter), every one with lost, duplicated, wrong_bytes,
frames_leaked, hangs and wrong_status 0. ``coverage-boot``: 97.5 % of lines, 96.5 % of
branches; ``coverage-datacenter``: 96.7 % and 95.9 %; 80 of 81 cover-point bins at goal in
each configuration alone (``suspend_near_timeout`` 0 hits in both). Longest datacenter
runs there: ``flush_decode_phases``, ``flush_results``, ``order_insert_event`` and
``suspend_near_timeout`` (20 to 30 minutes of wall time each at that load).

``random_full``, ``make test-top-boot`` and the cover points, on this tree (boot, builds
without coverage): ``make test-top-boot`` 83 of 86 runs pass, the failures listed in
``dv/known_failures.txt`` (``cache_program``, ``random_full-s1``, ``random_full-s2``).
``random_full`` on its 20 seeds in boot: 17 pass; seeds 1, 2 and 307 fail with the block
sending a program or erase to a die whose suspended program or erase it never resumed
("program while suspended", "erase while suspended" from the die model; on seed 2 of an
earlier build also the read-back of the shared block ERASED and its flash bytes wrong).
On an earlier build seed 2 failed the same way with the credit delay forced to zero
(seeds 701 and 907 then passed); which seeds fail moves with the model build (an earlier build of
the same test failed seeds 2, 21, 89, 601, 701 and 907). In datacenter ``random_full`` was
started on seeds 1 and 2 (a build of the test before its last changes, side by side on a
loaded machine) and was stopped after 35 minutes without ending: not measured, and not in
``make test``. In
single boot runs of the final build (seed 3 for ``random_full``, seed 1 otherwise) the
probe bins counted: ``t_change_solver_busy`` 3 and ``abort_in_data_out`` 27 in
``random_full`` (with 15h twice), ``axi_error_in_retry`` 6 in ``slverr_after_retry``, 78h
10 times in ``plane_status``; ``suspend_near_timeout`` 0 in ``suspend_timeout``,
``faults_suspend_timeout`` and ``random_full``: no run showed a read waiting to suspend
within 32 cycles of its die's time-out, so that bin was a hole (the tests time the suspend
against the time-out where it reaches the die, a fetch latency after the read arrives).
Since the rework of ``suspend_near_timeout`` (above) the bin is hit in boot (seed 1: 4
probe events; seed 7: 2), so its goal (1, ``dv/coverage/cover_goals.txt``, over both
configurations) is met by the boot run alone; in datacenter the reworked test was not run
on this tree. The goals themselves are unchanged.
Coverage on this tree (coverage builds, section "Coverage and the CI command"): boot,
``make coverage-boot`` under ``taskset -c 0,1`` (every boot run of ``make test``: 18 codec,
8 XOR unit and 138 top-level runs; ``cache_program`` and ``faults_rb_stuck_high`` failed
as listed and wrote no database): 97.4 % of 3,819 line points and 96.3 % of 2,178 branch
points, 80 of 81 cover-point bins at goal (``suspend_near_timeout`` 0 hits).
Datacenter, from the CI run below (stopped unfinished): the 64 databases written by then
(46 of the 103 top-level runs, all 18 codec runs, none of the 8 XOR unit runs) merge to
96.1 % of 3,577 line points and 94.7 % of 2,040 branch points, 77 of 81 bins at goal
(``abort_burst``, ``axi_error_in_retry``, ``buf_flip_single`` and ``suspend_near_timeout``
0 hits: the runs that hit the first three in boot had not run yet). Least covered there:
``idn_recovery`` (18 of 26 lines), ``idn_fe_tagtab`` (17 of 22), ``idn_fifo_sync_ram`` (21
of 27), ``idn_seq_die_status`` (67 of 83), ``idn_seq_die_flow`` (120 of 142); most of the
fault campaign's kinds had not run. ``make coverage`` (both configurations) was not run to
its end; ``suspend_near_timeout`` had no hit in either configuration, so it fails there.

``make test`` of the CI command (Verilator 5.052, builds without line coverage, top-level
tests seed 1 and the random test also on seeds 7, 13, 20, 25 and 33, codec bench seed 7,
the XOR unit bench on seeds 1, 7 and 13), on the tree before the steady-state figure
workloads and the figure gating: 154 of 156 runs passed; the failing runs are in
``dv/known_failures.txt`` (``cache_program`` in both configurations). ``make test`` was
not run again on this tree. Run on this tree (seed 1, builds without line coverage): the
figure tests ``fig_read_2plane``, ``fig_program_2plane``, ``fig_random_4k``,
``fig_decode_latency`` and ``fig_wrr`` and ``cache_program`` in both configurations, and
the codec bench's ``latency`` and ``throughput`` in both (datacenter:
``decode_latency_t72_cycles`` 320, ``decode_latency_clean_cycles`` 11,
``codec_t40_bytes_per_cycle`` 29.43, each meeting its target); the summary of those runs passes
with ``cache_program`` (both configurations), ``axi_writes_outstanding_peak`` and
``wrr_share_error_percent`` as known failures. Figures (datacenter, this tree):

================================================== ======== ======= ==============================
figure                                             measured target  note
================================================== ======== ======= ==============================
decode_latency_t72_cycles                          322      <= 400  PHY last beat to release,
                                                                    worst of four placements
decode_latency_clean_cycles                        14       <= 24   same end points
read_2plane_cache_bytes_per_cycle                  26.57    >= 26   steady window 25,611..291,443
read_2plane_post_to_completion_bytes_per_cycle     26.15    \-
random_4k_dq_busy_percent                          86.48    >= 80   lowest of eight channels
                                                                    (86.48 to 87.47)
random_4k_dq_data_busy_percent                     86.25    \-      lowest channel
program_2plane_bytes_per_cycle                     24.70    >= 24   steady window 82,265..318,827
program_2plane_completed_bytes_per_cycle           24.86    \-
program_2plane_post_to_completion_bytes_per_cycle  22.31    \-
axi_reads_outstanding_peak                         32       >= 32   program workload
axi_writes_outstanding_peak                        11       >= 16   read workload
wrr_share_error_percent                            25.00    <= 5
================================================== ======== ======= ==============================

The ``axi_writes_outstanding_peak`` row above is the read workload's, measured before the
figure had a workload of its own; it is no longer gated. The write-saturation workload
(``fig_axi_writes``), run on a later tree (builds without line coverage): datacenter seed 1
and seed 7 (the latter run directly, outside make), ``axi_writes_outstanding_peak`` 16
(target 16, met) with a window average of 15.56 in both (windows 15,556..183,865 and
16,460..183,731), 1,024 one-sector reads of which every one succeeded with its data checked;
boot seeds 1, 7 and 13, ``axi_writes_outstanding_peak_boot`` 4 (``axi_max_writes`` 4),
average 3.30, 3.29 and 3.30. The read workload on that tree printed ``read_2plane_writes_peak`` 9 (boot 3) with
``read_2plane_cache_bytes_per_cycle`` 26.56. Not run: other seeds in datacenter, the
workload with other write-response latencies.

In the read workload the DQ buses moved 1,209.4 page-data bytes per 1 KiB sector (about
the 1,216-byte stride sized for t = 72), a data ceiling of 27.09 bytes
per cycle; the PHY interfaces saw 96 30h, 192 31h, 32 3Fh and 32 32h confirms. In the
random 4 KiB workload every data beat of a sector moves the whole stride, so the data
beats include the stride's unused tail past the 1,112-byte codeword of t = 40; that
workload saw 176 30h confirms and no 31h, 3Fh or 32h. In the program workload the DQ
buses moved 1,110.0 data-in bytes per sector (packed at the codeword length of t = 40), a
data-in ceiling of 29.52 bytes per cycle, and the PHY interfaces saw 261 10h, 251 11h and
no 15h confirms (no cache program formed).

The program figure depends on the order in which the block first receives the programs.
With the same workload but each feeder posting its die's first four pairs at once, in die
order (die-major, the previous version of the test), the window opened only at cycle
522,591, when the last die completed its first program, and the figures were 9.49
(``program_2plane_bytes_per_cycle``), 9.16 (completed) and 8.16 (first post to last
completion), with 65 15h confirms; the read figure was 26.51 and 25.65 that way. Probably
the buffer's program frames going in acceptance order to the first dies' later programs
ahead of the other dies' first ones (not analysed further).

Boot (the same workloads scaled to the configuration, printed and not gated):
``read_2plane_cache_bytes_per_cycle_boot`` 1.74 (first post to last completion 1.64),
``program_2plane_bytes_per_cycle_boot`` 0.63 (completed 0.65, first post to last
completion 0.61), ``random_4k_dq_busy_percent_boot`` 17.11 (data beats 17.02),
``axi_writes_outstanding_peak_boot`` 2, ``axi_reads_outstanding_peak_boot`` 8,
``decode_latency_t8_cycles_boot`` 363, ``decode_latency_clean_cycles_boot`` 58,
``wrr_share_error_percent_boot`` 100.00; codec bench ``boot_decode_latency_t8_cycles``
316, ``boot_decode_latency_clean_cycles`` 11, ``boot_codec_t8_bytes_per_cycle`` 1.88.

In the earlier tree's ``make test``, the fault campaign (boot, two rounds per kind, each
kind in a simulation of its own) printed lost 0, duplicated 0, wrong_bytes 0, frames_leaked 0,
hangs 0 and wrong_status 0 for all 28 kinds.

``make faults`` (1,000 rounds per kind, boot, seed 1, outside CI). On this release's tree
before its last two changes (the descriptor fetch taken back, the PHY adapter's receive
stop in a sector's tail): ``die_stuck_busy``, ``die_silent_status``, ``suspend_timeout``,
``reset_traffic``, ``abort_program_late``, ``abort_erase_late``, ``abort_burst`` (12,000
aborts), ``slverr_during_retry`` and ``axi_cpl_write_slverr`` complete every command once
with nothing lost, duplicated, wrong or leaked and no hang; ``abort_queued`` too, but 19
reads aborted after their confirm completed with the NAND result without the
``abort_late`` flag (24 on the tree before this release's merges: not a regression);
``die_stop_data_out`` lost 51 reads in 1,000 rounds (66 rounds ended in a hang). The cause
is fixed by the receive-stop change: on this tree ``die_stop_data_out`` completes 1,000 of
1,000 once, with nothing lost, duplicated, wrong or leaked and no hang. On the tree before
this release's unit merges: ``program_fail_plane0``, ``program_fail_plane1``,
``erase_fail``, ``retry_corrected``, ``retry_exhausted``, ``abort_in_array``,
``abort_data_out`` and ``abort_codec_dma`` clean at 1,000 rounds. Not run at length: seven
AXI error kinds (SLVERR and DECERR on descriptor fetch, data read and data write, DECERR on
completion write), ``buf_flip_single`` and ``buf_flip_double`` (their runs did not finish
in the time), and the datacenter campaign.

Fault campaign on the tree of the campaign's tally, abort check and new kinds (44 kinds,
seed 1, Verilator builds without line coverage). ``make -j2 JOBS=2 TOP_COVERAGE=
test-top-boot`` on commits a8c7e5b and c60f33a (every boot test, two rounds per fault
kind; ``make test`` as a whole was not run): 95 of 98 runs passed each time; the
three failures are the known ones (``cache_program``, ``faults_axi_no_response_read``,
``faults_rb_stuck_high``). Every other kind printed lost, duplicated, wrong_bytes,
frames_leaked, hangs, wrong_status and errors 0. Datacenter, one round per kind (the
``faults_<kind>`` runs of ``make test``, run alone, not the whole datacenter suite):
44 runs, 42 passed and the two known failures (``faults_axi_no_response_read``:
wrong_status 1, errors 1; ``faults_rb_stuck_high``: wrong_status 1, errors 5); every
other kind printed lost, duplicated, wrong_bytes, frames_leaked, hangs, wrong_status and
errors 0. These datacenter runs used the model of commit 1f5cd6d, before two later
changes: the APB and interrupt interfaces reset by either reset (bench top), and
``doorbell_storm`` capped at 16 reads (it posted 128 then: 316 s). Simulation time per
run 19 to 168 s, ``axi_no_response_read`` 457 s (its command waits out the round's
bound), 3,349 s in all.

``make faults`` (1,000 rounds per kind, boot, seed 1) on this tree; kinds not listed were
not run at length on it (their runs would not have finished in the time: a boot kind takes
15 to 35 minutes at 1,000 rounds on a loaded machine):

* ``abort_queued``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: abort_queued injected 1000 completed_once 1000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``abort_program_early``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: abort_program_early injected 1000 completed_once 1000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``slverr_after_retry_start``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: slverr_after_retry_start injected 1000 completed_once 1000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``host_reset_traffic``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: host_reset_traffic injected 1000 completed_once 1000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``desc_corrupt_load``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: desc_corrupt_load injected 4000 completed_once 4000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``doorbell_storm``, boot, 1,000 rounds, tree A (commit 1f5cd6d):
  ``faults: doorbell_storm injected 8000 completed_once 8000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``cq_full``, boot, 1,000 rounds, commit a8c7e5b (the boot simulation of tree A but
  for the doorbell cap, which does not change boot):
  ``faults: cq_full injected 12000 completed_once 12000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``
* ``core_reset_traffic``, boot, 1,000 rounds, tree B (commit 22d5b5b):
  ``faults: core_reset_traffic injected 1000 completed_once 1000 lost 0 duplicated 0 wrong_bytes 0 frames_leaked 0 hangs 0 wrong_status 0 errors 0``

Tree A (1f5cd6d) is the campaign's tree before the bench top's APB and interrupt resets
(the commit that adds the new kinds); tree B (22d5b5b) has that change. On tree A
``core_reset_traffic`` stopped at round 737 on the APB checker's ``request_stable_until_ready``: the core reset
alone cut an APB transfer of the firmware while the APB checker, reset by ``hrst_ni``
only, kept checking it (a bench fault, fixed on tree B by resetting the APB and interrupt
interfaces with either reset); tree B's run above is after the fix. The doorbell cap
(a8c7e5b: 16 reads, 8 in boot either way) leaves the boot simulation as it was; the PHY
checker change (c60f33a) changes only what is checked while credits are withheld. Not run at length on this tree: the other 36 kinds, and the
datacenter campaign (one round per kind above). ``phy_credit_loss`` at 1,000 rounds on
commit a8c7e5b stopped at round 5 on the PHY checker's ``entries_within_credits``: the
checker counted the entries whose credits the PHY model withheld as still in flight after
the adapter's flush had taken the PHY as empty (a bench fault; the PHY model now reports
each withheld credit to the checker, ``credit_lost``); after the fix 20 rounds ran clean,
1,000 were not run.

History: earlier RTL failed ``erase``, ``status_fail``, ``suspend``, ``reset_traffic``,
``random``, ``retry`` and ``prog_read_errors``; the causes (below) are fixed in the RTL.

* ``idn_apb_cdc`` handed the whole APB request, ``penable`` included, to its handshake
  synchronizer, so every test stopped at the first APB access on the block's own
  assertion ``assert_src_data_stable_until_ready``.
* ``idn_fe_ctrl``: the first flow event of a command carried ``count = popcount(mask)`` for
  erase and reset, which produce no sector results, so they never completed.
* ``idn_seq_die_ctx``: ``t_feat`` was counted from the acceptance of ``POP_CE_OFF`` by the
  adapter, not on the bus, and the die was not polled ready after set features
  (``retry``: the read reached the bus 7 played cycles after the last parameter with
  ``T_FEAT`` = 12, while the die was busy).
* Buffer frames (boot, 4 frames): with programs holding every frame while reads of the
  same dies waited for one, ``free_frames_o`` stayed 0 (``random``); programs are now
  limited to ``num_frames - (num_channels + 1)`` frames before dispatch.
* ``idn_fe_tagtab`` / ``idn_fe_flow`` (datacenter ``prog_read_errors`` and
  ``reset_traffic``): control events took the last entries of the scheduler-command queue
  and a response held the tag table's arbiter while it could not be taken, so codec
  results and NAND dones stopped and the die's block CAM never cleared; control events
  now leave room for responses and a response queue asks only when its head can be taken.

Testbench faults found on the way and fixed: the completion-interrupt check of
``doorbell_err`` ran before the completion's write response; the scoreboard keyed commands
by ring and index only, but a ring slot is reused once fetched, while its command may still
be in flight (now ring, index and tag); ``random`` posted reads of one page on different
rings while the model assumed posting order (the block keeps the order of commands to a
block only in its own fetch order); an empty segment made the AXI model's write-permission
set loop over the whole address space.

Mutants (``make mutants``)
--------------------------

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults drawn once with ``shuf`` (its header
gives the commands and the random source) from every line of every RTL file but the two
generated constant tables that a fault rule of ``dv/mutants/mutate.py`` changes: first the
first line of each of the 13 unit folders of ``rtl/`` in shuf order, then the next lines
until 15 control and 15 datapath lines, each line classed by reading it (the class column).
Elaboration-time parameter checks are passed over. ``make mutants`` applies each fault to
a copy of the tree, builds the smallest bench that has the line (a common cell's formal
bench, the codec bench, the XOR unit bench or the top-level bench, all in boot) and runs
the named test; a build error or a wall-clock time-out is not a kill. A survivor is
either killed by a new test or proved equivalent by a tool (bench ``eqy``: eqy on the
mutated module; bench ``proof``: a SymbiYosys proof of ``dv/formal`` that the case the
line changes is unreachable in the unmutated design); at most two are waived, each with
its reason. The figures are ``mutants_killed`` and ``mutants_killed_or_proved``, the
second against the target of 28 (30 less the two waivers allowed). It is part of the CI
command.

Run on this tree (the tests above written for m12 and m23): first ``mutate.py check``
(every old text once in its file, 0 problems), then ``make -k -j2 JOBS=2 TOP_COVERAGE=
CODEC_COVERAGE= -o mutants-check mutants``, which built the three unmutated benches first
(top bench 41 s verilate and 32 s compile from the compiler cache, codec bench 85 s, XOR
bench 2 s) and then every mutant, on a machine shared with other builds (load 18 to 22 on
8 cores): 26 killed, 4 survived (m13 and m16 waived, m07 and m08 not), no error, in 1,555 s
of wall clock for the whole command. It was not timed at ``-j$(nproc)`` as CI runs it. The
old texts were also checked (``mutate.py check``, 0 problems) on a merge of this tree with
the work on the sequencer's R/B cross-check, the tag table's copies, the flush results and
the DMA's stall reports as they stood then; those changes touch the files of m02
(``idn_codec_pair.sv``), m05 (``idn_dma_wr.sv``), m08 (``idn_phy_guard.sv``), m11
(``idn_recovery.sv``), m12 (``idn_top.sv``), m14 and m30 (``idn_fe_flow.sv``) and m29
(``idn_dma_rd.sv``), whose lines are to be checked again once they are in this tree.

m12's first line (shuf line 468: a program op accepted by a channel sequencer, counted for
the program frame credits in ``idn_top.sv``) is gone with its logic (program frame credits
are returned at the frame's release inside ``idn_buf_credit.sv``). By the draw's rule its
replacement is the next line of its folder in the recorded shuf order: the draw's tree
(the commit that drew the table) gives the same 2,260 candidates and the same shuf order
again (its lines 1 to 5, 12, 16, 19, 27, 52, 347, 468 and 717 are the table's), and the
next ``rtl/top`` line after 468 is line 1,091, the reset value of the error-interrupt
register in ``idn_top.sv`` (``irq_err_q <= 1'b0``, control). The mutant leaves that
register high through a reset, so the host synchronizer passes a pulse on the error
interrupt once the host domain leaves reset before the core domain's first edge: the reset
kinds of the fault campaign now check that the error interrupt line does not rise from a
reset's assertion to ten cycles after its release, and ``faults_core_reset_traffic`` kills
it with that check ("the error interrupt rose 1 times during the reset or in the ten
cycles after its release", both rounds).

m23's test is now ``order_insert_event``, which makes the case the mutant needs (an insert
behind a pending command in the cycle of another block's chain exit; 27 such inserts on
seed 1). The mutant's first visible effect is the block-order unit's own assertions
(``assert_linked_read_follows_linked_read`` first); with assertion failures not stopping
the simulation (``+verilator+error+limit`` raised), commands are never linked and the
test's wait for idle fails after round 2 ("1 commands still pending"), then the bench
watchdog: the mutant's real effect is a command held for good, which the test's checks
report.

=== ============================== ======== ========================= =========================
id  file                           class    result, test              note
=== ============================== ======== ========================= =========================
m01 xor/idn_xor_ctrl.sv            control  killed, xor errors
m02 codec/idn_codec_pair.sv        control  killed, codec galois
m03 regs/idn_regs_irq.sv           control  killed, doorbell_err
m04 frontend/idn_fe_ctrl.sv        control  killed, bad_desc
m05 dma/idn_dma_wr.sv              datapath killed, smoke
m06 common/idn_rr_arb.sv           control  killed, formal-sim
m07 sched/idn_sched_dieq.sv        control  proved equivalent,        branch unreachable
                                            formal idn_sched_dieq     (k-induction)
m08 phy/idn_phy_guard.sv           control  killed,                   no entry from a time-out
                                            credit_at_timeout         to its flush's end
m09 chanseq/idn_seq_die_slots.sv   control  killed, smoke
m10 bufmgr/idn_buf_port.sv         control  killed, smoke
m11 recovery/idn_recovery.sv       control  killed, abort
m12 top/idn_top.sv                 control  killed,                   redrawn: error-interrupt
                                            faults_core_reset_traffic reset value
m13 pkg/idn_cfg_pkg.sv             control  survived, galois          waived: equivalent for
                                                                      both configurations
m14 frontend/idn_fe_flow.sv        control  killed, smoke
m15 codec/idn_codec_lane_ctrl.sv   control  killed, codec galois
m16 codec/idn_bch_encsyn.sv        control  survived, galois          waived: reset value
                                                                      never read
m17 codec/idn_codec_lane_ctrl.sv   datapath killed, codec galois
m18 dma/idn_dma_walk.sv            datapath killed, smoke
m19 codec/idn_bch_encsyn.sv        datapath killed, codec galois
m20 frontend/idn_fe_order.sv       datapath killed, order_same_block
m21 frontend/idn_fe_order.sv       datapath killed, order_same_block
m22 codec/idn_corr.sv              datapath killed, erase
m23 frontend/idn_fe_order.sv       datapath killed,
                                            order_insert_event
m24 xor/idn_xor_engine.sv          datapath killed, xor rebuild
m25 xor/idn_xor_tap.sv             datapath killed, xor stripes
m26 dma/idn_dma_walk.sv            datapath killed,
                                            mut_ring_page_cross
m27 codec/idn_codec_rx_chan.sv     datapath killed, codec galois
m28 dma/idn_dma_walk.sv            datapath killed, smoke
m29 dma/idn_dma_rd.sv              datapath killed, prog_read_errors
m30 frontend/idn_fe_flow.sv        datapath killed, retry
=== ============================== ======== ========================= =========================

On this tree (coverage builds, the flags of CI): ``make mutants-check`` (30 mutants, 0
problems), then one whole ``make -j3 JOBS=3 mutants`` after the unmutated benches were
built, on a machine shared with other builds (load 10 to 17 on 8 cores): 27 killed, m07
proved equivalent, m13 and m16 survived (waived), no error; ``figure: mutants_killed 27
mutants`` and ``figure: mutants_killed_or_proved 28 mutants target >= 28``, passing, in
3,006 s of wall clock for the whole command (a top-level boot mutant 280 to 633 s, a codec
mutant 91 to 180 s). It was not timed at ``-j$(nproc)`` as CI runs it, nor on an idle
machine.
The waived survivors m13 and m16 keep their reasons in the table. The
others:

* m07 (the saturation of a program's pass count in the die queue set to zero instead of
  all ones): proved equivalent. ``dv/formal/idn_sched_dieq.sby`` (bench ``proof`` of the
  table, run by ``make mutants`` on the unmutated tree and by ``make formal``) proves by
  k-induction (smtbmc yices, depth 3, boot configuration: eight entries, 16 tags) that no
  pick adds passes past 255 to a queued program or erase, so the saturating branch, the
  only line the mutant changes, is never taken. The property is made inductive by helper
  invariants proved with it: the entry count is within the depth, queued tags and payload
  slots are distinct and the slots in use; a program or erase with a count above zero has
  no older queued read (reads leave oldest first); a valid read proposal names the oldest
  queued read at its one-hot position and every program or erase older than it has a count
  below 255; a pair proposal's second read is the only other read before its position, and
  every program or erase older than the first read has a count below 254. The environment
  keeps the unit's contract (a pick only of a valid proposal, never with an abort; a slot
  released only while in use by no queued entry; no push of a queued tag); pushes, aborts,
  dones and the register fields (``read_pass_max_i`` included) are free. Proved in 63 s of
  process time (cover task: a pair picked past a program and a count of two reached, 8 s).
  The same properties run as concurrent SVA in ``tb_idn_sched_dieq`` (``make formal-sim``,
  100,000 cycles of random legal stimulus, seed 1: 6,105 picks, 28 pairs picked past a
  program or erase, 13,935 entry-cycles at the pass limit). That bench changes
  ``read_pass_max_i`` only while the queue is empty: the unit's own assertion
  ``assert_no_read_passes_an_aged_program_or_erase`` compares a pick with the register's
  value at the pick, so lowering the register between a proposal and its pick fires it (an
  assertion finding, not a saturation: the pass counts stay within 8 bits, as proved).
* m08 (``stop_o = stop_q && flushing_o`` in the PHY guard): only the guard raises
  ``PEV_TIMEOUT``, and a channel flush starts only from it, so ``stop_q`` is high through
  every flush and the mutant differs only between the guard's expiry and the flush reaching
  the adapter's units (``flushing_o``, a cycle after ``flush_i``): the real adapter is
  stopped there (no entry, no op taken, receive side killed with ``kill_close_i``), the
  mutant is not. ``flush_decode_phases`` saw that through a decode sector closed in the
  slot stride's tail (ended with its decode job at a time-out stop, with a discard at a
  flush); on the packed page its checks pass with the mutant in boot (seed 1, with
  assertion failures not stopping the simulation, ``+verilator+error+limit+100000``:
  ``TEST PASSED``), and it fails only on the PHY guard's and adapter's own assertions of
  the stop in the flush's first cycle (``assert_flush_starts_stopped``,
  ``assert_flush_first_cycle_stopped``, 20 each), which read the mutated output itself.
  m08's test is now ``credit_at_timeout``: the PHY's stall ends in the cycle after the
  ``PEV_TIMEOUT``, so credits come back while the data-in waits for them and the mutant's
  adapter sends the next entry before the flush reaches it. With assertion failures not
  stopping the simulation (boot, seed 1) the bench's own checks fail the run: the flush
  probe's ``no_entry_from_timeout_to_flush_end`` (2 failures) and the test's count, "1
  entries sent to the PHY between the PEV_TIMEOUT and the flush's end" in both rounds
  (``TEST FAILED``, 2 errors; the guard's and adapter's assertions of the stop fire too,
  and run as the table's ``make mutant-m08`` runs, the guard's ``assert_flush_starts_stopped``
  stops it first). The unmutated design passes it on seeds 1, 7, 13, 20, 25 and 33.
* m29 (the DMA read engine's next burst destination ``dst_start - burst_beats``): its
  table text follows the formatted line. On this tree ``smoke`` passes with it (boot, seed
  1), so its test is ``prog_read_errors``, whose scoreboard finds a program's page on flash
  unlike the reference model's (598 bytes of page 1 differ, the first at sector 1 offset
  320, seed 1, with assertion failures not stopping the simulation; run as the table runs
  it, the buffer manager's ``assert_req_word_in_range`` stops it first).
* m23 is killed by ``order_insert_event`` (above). ``order_chain_collide``, written for it
  first, never produced its case: counted on seed 1 in boot, 168 inserts and 264 chain
  events in about 154,000 cycles, none in one cycle, since a burst's acceptances are at
  least nine cycles apart and a command that waits for nothing links five cycles after its
  acceptance.

Deliberate test bugs
--------------------

Each is a one-line fault applied by hand to a throwaway copy of the RTL (the patched copy
described above), never to ``rtl/``, to show that the environment catches it. These are
not the project's mutation runs.

=== ==================== ============================================= ================ ======================================
n   unit                 fault                                         test (boot)      caught by
=== ==================== ============================================= ================ ======================================
1   idn_dma_wr (W data)  bit 0 of a W beat flipped when its byte 0 is  prog_read_errors scoreboard: delivered byte 5Bh,
                         5Ah                                                            expected 5Ah (11 errors); ``smoke``
                                                                                        did not meet the trigger
2   idn_fe_cpl           completion entry of tag 3 never written       prog_read_errors firmware: 4 commands never complete,
                                                                                        then the watchdog
3   idn_dma_wr (AW addr) 64-beat write bursts start at page offset     smoke            bound SVA
                         FC0h (address OR FC0h)                                         ``aw_burst_never_crosses_4k`` at
                                                                                        11,643 ns
4   idn_buf_freelist     a returned frame 1 is not pushed back into    smoke            end-of-test resource check: 3 of 4
                         the free FIFO                                                  frames free (1 leaked); every other
                                                                                        check of smoke passed
=== ==================== ============================================= ================ ======================================

An earlier form of fault 3 (the write address moved by 3,584 bytes) did not cross a page
in ``smoke`` and was caught instead by the AXI model's check that the block writes only
into posted read buffers and the completion ring. A fault in the DMA's own 4 KiB split
alone is masked here: scatter segments never cross 4 KiB, so the segment limit already
keeps every burst inside its page.
