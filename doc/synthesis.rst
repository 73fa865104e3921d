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

Post-synthesis, boot top (synthesis stage of ``make pnr-top``, then ``syn/sta_synth.tcl``):
232,212 cells, 37,539 um^2 of cells including 10 ``fakeram7_128x64`` and 27
``fakeregfile_32x46`` macros. WC setup: ``core_clk`` +1,041.8, a register-to-register path
from ``u_dma.u_rd.u_rob.u_job_fifo.rd_ptr_q[1]`` to ``u_frontend.u_fetch.pos_idx_q[103]``
(1,440 ps of logic across two units); ``host_clk`` +697.0 (``s_apb_penable`` ->
``s_apb_pslverr``, a combinational input-to-output path of the APB slave), +1,585.3
register to register. BC hold: ``core_clk`` +1.7 (``u_dma.u_rd.u_r_reg`` into a
register-file macro), ``host_clk`` +30.8. The largest boot units: ``idn_corr`` 13,397 cells,
``idn_kes_ibm`` 11,675, the correction check RAM (flops) 10,725, ``idn_regfile`` 10,232,
``idn_axi_cdc`` 9,905.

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

* ``make synth-top`` (whole datacenter top): not run. Its codec alone holds four lanes,
  four solvers and four Chien engines: from the unit figures about 1.77 million cells, and
  each instance is mapped on its own (the front end elaborates every instance as its own
  module), about 4 x 65 = 260 minutes of single-threaded mapping at the unit times above,
  before the rest of the design. With a peak of 3.3 GB for one encoder lane alone, the whole
  top was not risked on a 24 GiB machine shared with other jobs. ``make synth`` therefore runs the
  datacenter design unit by unit.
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
* The gate-level test of the synthesized boot netlist in Icarus (reset from X) is not run.
* At floorplan the boot top reports four unconstrained endpoints: the first flops of the
  R/B synchronizers (``u_phy_adapter.u_rb_sync``), behind the ``phy_rb_n_i`` false path.
  Intended.
