Synthesis, timing and layout
============================

Idaho-NFC is synthesized, timed and laid out with the stock OpenROAD flow scripts on ASAP7.
The project supplies only flow settings and constraints (``syn/``); the flow's own scripts do
the work. ``syn/syn.mk`` holds the make targets (the top ``Makefile`` includes it); every
output goes to ``build/syn/`` and is never committed. ``FLOW_HOME`` must name the flow
directory of the OpenROAD flow scripts.

Files
-----

``syn/idn.sdc``
  The one constraint file of every run, in picoseconds. ``clk_i`` is the core clock
  ``core_clk`` (2,500 ps, 400 MHz). On a configuration top ``hclk_i`` is the host clock
  ``host_clk`` (2,000 ps, 500 MHz); the two are asynchronous clock groups, because every
  crossing goes through a two-flop synchronizer or an asynchronous FIFO of
  ``rtl/common`` (Gray-coded pointers). Every input and output has a delay of 30 % of its
  clock's period: AXI4, APB4, interrupts and ``hrst_ni`` against ``host_clk``, the PHY
  interface and ``rst_ni`` against ``core_clk``. One exception: ``phy_rb_n_i`` is a false
  path, because the R/B pins are driven by the dies with no relation to the core clock and
  enter through two-flop synchronizers. On a unit wrapper (no ``hclk_i``) every input and
  output is against ``core_clk``.

``syn/flow_common.mk``
  Settings shared by every design: slang front end (``SYNTH_HDL_FRONTEND = slang``, with
  ``--max-constexpr-steps 1000000000`` for the constants computed at elaboration),
  ``SYNTH_ARGS = -noabc`` (the flow maps with its own ABC pass), hierarchical synthesis,
  the define ``IDN_ASAP7_MACROS`` (with the flow's ``SYNTHESIS`` the RAM wrappers tile arrays
  over 4,096 bits with platform macros, see the common cells chapter), every macro the
  wrappers can choose in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``CORNER = WC`` for
  synthesis and repair, ``CORNERS = WC BC`` for timing, ``MACRO_PLACE_HALO = 2 2``, no
  full-adder map, and ``REMOVE_ABC_BUFFERS = 1``: before placement the reset nets are not
  buffered, so the floorplan's timing repair would only chase their recovery paths (on the
  boot top it reports -22,720 ps at the ``SETN`` pin of a flop); placement buffers them.
  The configs set ``ABC_CLOCK_PERIOD_IN_PS`` (the mapping target) to 2,000 ps on the tops,
  the faster clock, and 2,500 ps on the units.

``syn/config_boot.mk``, ``syn/config_datacenter.mk``
  The whole configuration tops ``idn_top_boot`` and ``idn_top_datacenter``, from the file
  lists ``rtl/idn_boot.f`` and ``rtl/idn_datacenter.f``; 40 % core utilization, placement
  density 0.60.

``syn/config_unit.mk`` and ``syn/units/``
  One config for every unit run alone: ``IDN_UNIT`` names a wrapper ``idn_unit_<unit>``
  (``bch_encsyn``, ``kes_ibm``, ``chien``) and ``IDN_CFG`` the configuration (``datacenter``
  or ``boot``). The wrappers give the unit flat ports with the codec structs of
  ``idn_unit_pkg`` (the configuration struct chosen by the define ``IDN_UNIT_CFG``) and are
  wiring only.

``syn/gate/idn_gate_reset_tb.sv``
  The gate-level reset check of the boot netlist (``make gate-boot-reset``), for Icarus:
  the synthesized ``idn_top_boot`` with the platform's cell models (``verilog/stdcell``
  ``*RVT*.v`` and ``empty.v``) and the macro models of ``rtl/common/tech/asap7``. Every flop
  and macro starts unknown; both resets are low from time 0 with both clocks running and
  every input at a known idle value, and are released together after 20 core cycles. From
  the 8th to the 400th core cycle after the release every control output (AXI valid and
  ready, APB ready and error, both interrupts, PHY transmit valid, chip enables, CLE, ALE,
  WE, RE, DQ output enable, DQS gate) must be 0 or 1 at every core clock edge; data outputs
  (addresses, write data, read data, DQ) may stay unknown, because datapath registers have
  no reset. It prints each unknown output and ``GATE RESET PASSED`` or
  ``GATE RESET FAILED``.

``syn/flow_results.py``
  Reads the flow's reports under ``build/syn`` (synthesis statistics, the post-synthesis
  timing log, the router log and the final report) and prints the README's results-table
  lines, each with the make target that measured it; a design whose reports are missing or
  cannot be parsed gives a "not run" line and a non-zero exit (``make syn-results``).

``syn/sta_synth.tcl``
  Post-synthesis timing, run through the flow's ``run`` target on the synthesized database
  ``1_synth.odb``: worst setup and hold path per clock at WC and at BC, the worst
  register-to-register path at WC, cells and area. Nothing is placed, so there are no wire
  parasitics and the high-fanout nets are not yet buffered; only data pins are timed
  (recovery and removal wait for the placed design).

Targets
-------

``make synth-units``
  ``idn_bch_encsyn`` (one codec lane's encoder and syndrome unit), ``idn_kes_ibm`` (one
  solver) and ``idn_chien`` (one Chien engine), each alone in the datacenter configuration,
  synthesis and post-synthesis timing. Prints cells, area and the worst slack per clock and
  corner with its start and end point; fails on a negative slack.

``make synth``
  The datacenter configuration unit by unit from one config and one SDC: today the units of
  ``synth-units``. ``make synth-top`` synthesizes the whole datacenter top; it is not run
  here (see below).

``make synth-boot``
  The whole boot top (``syn/config_boot.mk``): synthesis and post-synthesis timing as
  for ``synth-top``. Its netlist (``1_2_yosys.v``) is the one ``make gate-boot-reset``
  simulates, and its statistics give the boot cell count unit by unit (below).

``make gate-boot-reset``
  The synthesized boot netlist from X through reset in Icarus (``syn/gate``); fails
  without the netlist or without ``GATE RESET PASSED``.

``make syn-results``
  The README's results-table lines from the reports of the targets above
  (``syn/flow_results.py``).

``make pnr``
  The boot configuration through the whole flow (floorplan, placement, clock tree, routing,
  final report), unit by unit, each unit once, because the boot top is past 40,000 cells:
  ``PNR_UNITS`` lists the units. It fails on a router violation or a negative setup or hold
  slack in the final report (worst of WC and BC). ``make pnr-top`` runs the whole boot top.
  Both run outside CI.

Results
-------

Measured on this machine (8 cores, 24 GiB, shared with other jobs) with ``NUM_CORES`` at
most 4, one run per target on one copy of the RTL tree; rerun the targets after RTL
changes. Slack in picoseconds (core period 2,500 ps, host period 2,000 ps); paths from an
input or to an output include the port delays of ``syn/idn.sdc``.

Post-synthesis, datacenter units, ``make synth-units`` (cells and area from the flow's
synthesis report; "r2r" is the worst register-to-register path):

=================== ========= ========= =========== =========================================
unit                cells     area um^2 WC slack    worst WC path (start -> end)
=================== ========= ========= =========== =========================================
idn_bch_encsyn      156,690   23,951    +880.9      ``syn_ready_i`` -> ``in_ready_o``
                                        +1,572.6    r2r ``phase_q[1]`` -> ``state_q[895]``
idn_kes_ibm         125,456   15,657    +1,413.0    ``out_ready_i`` -> ``out_o[760]``
                                        +1,481.8    r2r ``state_q[2]`` -> ``delta_q[12]``
idn_chien           159,370   24,933    +1,199.7    ``out_ready_i`` -> ``u_root_fifo.count_o[0]``
                                        +1,549.2    r2r ``act_d_q[538]`` -> ``e1_root_q[39]``
=================== ========= ========= =========== =========================================

All three meet 400 MHz at WC before placement, with at least 880 ps to spare; the worst
register-to-register paths take 908 ps (encoder: sector phase into the LFSR state through
the step matrix), 999 ps (solver: iteration state into the discrepancy) and 932 ps (Chien:
search state into the root register). The worst paths of the encoder are the
combinational ``syn_ready_i`` to ``in_ready_o`` path through the unit (119 ps inside a
1,000 ps budget after both port delays). Hold before the clock tree (ideal clocks), WC and
BC: ``idn_bch_encsyn`` +80.4 and +37.2, ``idn_kes_ibm`` +80.4 and +37.2, ``idn_chien`` +92.5
and +43.4. No path misses 400 MHz here. These figures carry no wire delay, and the wide XOR
matrices spread over a large area once placed. One placed run shows how much: the
datacenter ``idn_chien`` through the flow's ``place`` stages (config and SDC of
``make synth-units``; not a make target of its own) has, with placement parasitics, a
worst WC setup slack of +311.1 after timing-driven global placement (``act_d_q[98]`` ->
``e1_root_q[61]``, search state through a position's basis transformer into the root
register: 932 ps before placement, about 2,170 ps placed), and +523.3 after the flow's
repair and detailed placement (``act_d_q[936]`` -> ``e1_root_q[58]``; 29,067 um^2, 47 %
utilization; hold +48.5 at BC; no clock tree). Placed, the margin is about a fifth of the
period against more than half before placement: the path to watch in a full layout of
the datacenter engine. Synthesis took
24, 12 and 29 minutes (encoder, solver, Chien engine) on the loaded machine, peak 3.3 GB.

Post-synthesis, boot top, ``make synth-boot`` (this release's RTL with the buffer ECC and
the dual-clock FIFO storage; one run on a copy of the tree, ``NUM_CORES`` 2, about 30 minutes on
the loaded machine): 293,374 cells, 48,744 um^2 (45 macros: 18 ``fakeram7_256x32`` in the
two buffer banks, 27 ``fakeregfile_32x46`` in the front end's staging and static tag RAMs and
the DMA read reorder buffer). Slack in ps, ideal clocks, no wire parasitics:

=============== ========= ========= ========= ========= ==========================================
clock           WC setup  WC hold   BC setup  BC hold   worst path (WC setup; BC hold)
=============== ========= ========= ========= ========= ==========================================
``core_clk``    +664.0    +35.4     +1,523.6  -18.2     ``u_frontend.u_tagtab.upd_valid_o`` ->
                                                        ``u_tagtab.u_prog_ram`` read register
                                                        (1,687 ps); hold: ``u_dma.u_rd.u_r_reg``
                                                        -> a ``fakeregfile_32x46`` data pin of
                                                        ``u_dma.u_rd.u_rob``
``host_clk``    +596.3    +47.2     +648.4    +10.8     ``s_apb_penable`` -> ``s_apb_pslverr``
                                                        (combinational through the APB slave)
crossings       +1,273.8  -         +1,341.5  -         ``u_apb_cdc.u_rsp_sync`` payload ->
                                                        ``s_apb_pslverr``
=============== ========= ========= ========= ========= ==========================================

The one negative figure is the BC hold of a register into a register-file macro's data pin
before the clock tree (the macro's hold requirement against an ideal clock; the same path
had +1.7 on the previous release's run): the target fails on it, as it must, and it is the
kind of path the flow's hold repair after the clock tree fixes (``make pnr-top`` on the
previous release fixed 1,621 such endpoints). Register to register at WC: ``core_clk`` +664.0
(the path above), ``host_clk`` +1,482.3 (``u_axi_cdc.u_w_fifo`` read pointer into the
FIFO's read register).

Boot cells unit by unit (the same run's ``synth_stat.txt``, each unit with everything below
it; flops are the unit's flip-flops):

=============================== ========= ========== =======================================
unit (instances)                cells     area um^2  largest parts (cells)
=============================== ========= ========== =======================================
``idn_codec``                   77,866    11,094     ``u_corr`` 29,980 (its check-record RAM
                                                     in flops 10,725, ``u_rmw`` 8,019),
                                                     ``u_kes_pool`` 15,366 (one solver
                                                     12,186), lane 11,109, Chien 8,635
PHY adapters (2)                47,813    6,715      per channel: receive stream queue 6,497
                                                     (1,219 flops), receive write queue 5,871
                                                     (1,090 flops), transmit data FIFO 4,891
                                                     (908 flops)
``idn_frontend``                61,748    10,539     ``u_tagtab`` 8,740, ``u_flow`` 8,176
                                                     (host-to-buffer queue 5,078), ``u_cpl``
                                                     6,989, ``u_fetch`` 6,547, write and read
                                                     register slices 5,128 and 4,047
``idn_die_sched``               29,569    3,712      die queues (4) 6,036 to 6,194 each
channel sequencers (2)          23,692    2,836      11,846 per channel
``idn_dma``                     22,867    3,453      write 12,042 (job table 8,143), read 10,825
``idn_regfile``                 12,648    1,659      register file 11,685, interrupts 963
``idn_axi_cdc``                 10,332    1,609      five asynchronous FIFOs, 2,225 flops
``idn_bufmgr``                  3,647     6,691      two banks 2,522 (macros 6,192 um^2)
top level (resets, APB bridge)  3,192     437
total                           293,374   48,744
=============================== ========= ========== =======================================

Over-built for boot, for the units' owners (what the run shows, and the configuration field
that should size it):

* The correction unit's check-record RAM (``idn_corr.u_chk_ram``, 10,725 cells, 2,112 flops):
  ``1 << CODEC_CTX_BITS`` records, a package constant that is the same in both
  configurations; the number of sectors in flight in boot is bounded by ``buf_sectors``
  (16), which should size it.
* The PHY adapter's three queues (17,259 cells and 3,217 flops per channel): each is sized
  by a fixed 24-cycle latency budget in ``idn_phy_rx``, ``idn_phy_rx_wr`` and
  ``idn_phy_tx`` (``STRM_LAT_BUDGET``, ``RX_LAT_BUDGET``, ``DIN_LAT_BUDGET``) at one group per
  cycle; the round trip they cover is the PHY's, so it belongs in the configuration (a PHY
  latency field next to ``dq_beats``), not in three constants.
* The completion writer's copy table (``idn_fe_cpl``, ``MAX_OUT`` 8, 1,390 flops) is a
  constant; ``axi_max_writes`` should size it as it does the DMA write job table.
* The per-die queues of the scheduler (6,000 cells each for 392 flops, four dies) are mostly
  per-die select logic; the requirements fix the queue depth at eight, so the saving is in
  sharing the selects per channel, not in a field.
* The register file (11,685 cells) and the key equation solver (12,186) are the same size
  in both configurations by design (every register exists in both; one solver at t = 8).

Gate level, ``make gate-boot-reset`` on the netlist of that run (Icarus 13, the platform's
RVT cell models, the project's macro models; about 4 minutes): the resets are released at
49,375 ps and every one of the 17 control outputs is known at each of the 393 checked core
edges: ``GATE RESET PASSED``. A throwaway copy of the bench that also checked the AXI write
data (a datapath output without reset) reported it unknown, so the check does see unknown
values in this netlist.

The previous release's run of the boot top had 232,212 cells (37,539 um^2); the growth is
this release's units (syndromes on the receive stream, the correction unit's undo store,
the die scheduler's and the front end's changes) and, from this change set, the buffer
ECC (8 check bits per 64-bit word: 18 macros instead of 10) and an output stage per
asynchronous FIFO.

Layout, boot codec units, ``make pnr`` (whole flow to the final report; slack of the final
report, worst of WC and BC, clock tree built, routed parasitics):

=================== ======= ========= ======== ========== ========= ===========================
unit                synth   final     util.    router     setup     worst setup path
                    cells   instances          violations (corner)  (start -> end)
=================== ======= ========= ======== ========== ========= ===========================
idn_bch_encsyn      5,128   14,029    42 %     0          +733.8    ``syn_ready_i`` ->
                                                          (WC)      ``in_ready_o``
idn_kes_ibm         11,780  28,431    40 %     0          +1,193.4  ``len_q[1]`` ->
                                                          (WC)      ``out_o[125]``
idn_chien           7,056   19,006    41 %     0          +1,329.2  ``out_ready_i`` ->
                                                          (WC)      ``x_mask_q[2]``
=================== ======= ========= ======== ========== ========= ===========================

Final instances include the flow's tap, tie and fill cells. Register to register at WC and
hold at BC: ``idn_bch_encsyn`` +1,421.7 and +37.2, ``idn_kes_ibm`` +1,193.4 (its worst path
is register to register) and +43.8, ``idn_chien`` +1,587.7 and +44.5. Recovery and removal
from ``rst_ni`` are met (``idn_bch_encsyn`` +1,786.3 and +631.6, ``idn_kes_ibm`` +1,801.4
and +612.9, ``idn_chien`` +1,704.9 and +636.6). Every net routed, no router violation, no
negative setup or hold slack at WC or BC: the three units pass ``make pnr``. End to end: 17,
41 and 26 minutes.

Whole boot top, ``make pnr-top`` (232,212 cells, 227,664 instances after synthesis
cleanup, a 308.6 um square die): after detailed placement (37,020 um^2, 39 %
utilization; placement parasitics) the worst WC setup slack is +636.6 (``s_apb_psel`` ->
``s_apb_pslverr``, ``host_clk``), ``core_clk`` +829.3 (``u_dma.u_rd.u_rob.rsp_valid_o`` into
a register-file macro of ``u_frontend.u_fetch``), recovery from the core reset synchronizer
+1,313.5; no negative slack. After the clock tree (32,769 core register sinks, 64 macro
clock pins, 695 host sinks; 2,208 clock buffers) 1,621 endpoints had hold violations, worst
-149.3 ps into register-file macro data pins; the flow's repair inserted 6,228 hold
buffers, leaving worst hold +0.01 at BC. Setup after the clock tree: ``host_clk`` +100.0
(``u_axi_cdc.u_aw_fifo.rptr_bin_q[0]`` -> ``m_axi_awaddr[18]``: the clock insertion delay
now adds to register-to-output paths), ``core_clk`` +624.4
(``gen_channel[0].u_phy_adapter.u_tx.phy_tx_o[45]`` -> ``phy_ce_n_o[1]``). Timing-driven
global placement took 24 minutes, the clock tree with hold repair 9 minutes. See "Not run"
for how far the run got.

Not run, and why
----------------

* ``make synth-top`` (whole datacenter top): the datacenter top is not yet synthesized or
  timed. The previous release's run stopped at the flow's memory check on the AXI
  write-channel FIFO of ``idn_axi_cdc`` (4,616 bits in flops): the FIFO entries now sit in
  ``idn_ram_2clk``, which maps the W and R FIFOs (8 x 577 and 8 x 521 bits) to register
  files. In this release one run stopped in the synthesis front end after 7 minutes (the
  SECDED decoder's per-bit loop at 512 bits exceeded the front end's loop unroll limit of
  4,000; the decoder now uses a generated compare per bit), and the run after the fix, on the
  merged tree of this release, stopped after 49 minutes at the memory check on the DMA
  write engine's W FIFO (``idn_fifo_sync`` in ``idn_dma_wr``, 8 entries of 577 bits, 4,616
  bits inferred; the synchronous FIFO cell has no RAM-backed form yet). The largest inferred
  memory after it is below 4,096 bits; the run did not reach timing. From the unit figures the codec
  alone is about 1.77 million cells; each instance is mapped on its own (the front end
  elaborates every instance as its own module).
* ``make synth`` and ``make pnr`` cover the three codec units only. The other units (front
  end, DMA, buffer manager, scheduler, sequencer, PHY adapter, correction, registers,
  bridges) have no wrapper in ``syn/units`` yet, so the unit-by-unit runs do not yet cover
  the whole design; the boot top is far past the 40,000-cell limit for a whole run, so
  ``make pnr-top`` is informative only.
* ``make pnr-top`` ran in the background through floorplan, placement and the clock tree
  (figures above) and was stopped after 14 minutes in global routing (pin access, 70,000
  groups done); detailed routing and the final report were not reached. Routing 227,664
  instances would need far more than this machine's memory at the flow's rate of about
  18 GB per 60,000 cells.
* Placed timing of the datacenter encoder and solver: not run.
* The flow's area mapping script (``ABC_AREA = 1``) was tried on the datacenter encoder and
  Chien engine and stopped at 8.4 GB and 6.9 GB of memory in ABC; the default speed script
  (used for every figure above) stays under 0.5 GB in ABC.
* The synthesized boot netlist is not run through a top-level test: the top-level bench
  binds resource probes into ``idn_bufmgr`` and ``idn_fe_tagtab`` and reads their internal
  signals, which a netlist does not keep; only the reset check of ``make gate-boot-reset``
  runs on the netlist.
* At floorplan the boot top reports four unconstrained endpoints: the first flops of the
  R/B synchronizers (``u_phy_adapter.u_rb_sync``), behind the ``phy_rb_n_i`` false path.
  Intended.
