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
  ``host_clk`` (2,000 ps, 500 MHz). Clock uncertainty: 5 % of the period for setup (jitter
  and the skew that placement and the clock tree add) and 20 ps for hold. Every input and
  output has a delay of 30 % of its clock's period: AXI4, APB4, interrupts and ``hrst_ni``
  against ``host_clk``, the PHY interface and ``rst_ni`` against ``core_clk``. Timing
  exceptions, each with its reason in the file:

  * Paths between the two clocks, by kind, each a data-path-only maximum delay
    (``set_max_delay -ignore_clock_latency``, OpenSTA's form of a data-path-only delay) of
    one period of the capturing clock: into the first flops of every two-flop synchronizer
    (``idn_sync``: the Gray pointers of ``idn_fifo_async``, the request and acknowledge of
    ``idn_hs_sync``, the interrupt levels), from the entries of the asynchronous FIFOs of
    ``idn_axi_cdc`` (flop arrays; register-file macros start no such path), and from the
    handshake payload registers of ``idn_apb_cdc``. The sources are taken among the
    registers of the launching clock only, so no path inside one domain is covered, and
    any other path between the clocks keeps its default check, so a crossing outside the
    common cells shows as a failing path. The synchronizers are named as destinations
    because synthesis merges a FIFO pointer's top Gray bit with the equal binary bit (the
    register then carries the binary name).
  * No hold check between the clocks (no hold relation between asynchronous clocks; the
    synchronizer resolves a capture that violates it).
  * ``phy_rb_n_i`` is a false path: the R/B pins are driven by the dies with no relation to
    the core clock and enter through two-flop synchronizers.

  On a one-clock unit wrapper (no ``hclk_i``) every input and output is against
  ``core_clk``, and a PHY adapter's ``rb_n_i`` is a false path as on the top. On a two-clock
  unit wrapper (``hclk_i`` and no ``phy_tx_valid_o``: ``idn_unit_dma``, ``idn_unit_regfile``)
  the crossing exceptions above apply unchanged; the bridge's host-side ports (named
  ``m_axi_*`` and ``s_apb_*`` as on the top) and ``hrst_ni`` are against ``host_clk``, every
  other input and output (``rst_ni`` included) against ``core_clk``.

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
  One config for every unit run alone: ``IDN_UNIT`` names a wrapper ``idn_unit_<unit>`` and
  ``IDN_CFG`` the configuration (``datacenter`` or ``boot``). The wrappers bind the unit's
  type parameters with the structs of ``idn_unit_pkg`` (``IDN_TYPEDEF_ALL`` of the
  configuration chosen by the define ``IDN_UNIT_CFG``), give it the parameters that
  ``idn_top`` gives it, and turn each unpacked array port into a packed vector (entry i at
  index i); they are wiring only. One wrapper per unique unit of the top:

  * ``frontend`` (``idn_frontend``), ``die_sched`` (``idn_die_sched``), ``bufmgr``
    (``idn_bufmgr`` with the top's 15 word ports and 9 frame ports in datacenter),
    ``chan_seq`` (one ``idn_chan_seq``, ``CHANNEL`` 0: the channels differ only in that
    constant), ``phy_adapter`` (one ``idn_phy_adapter``);
  * ``dma`` (``idn_dma`` and ``idn_axi_cdc`` connected as in the top) and ``regfile``
    (``idn_apb_cdc`` and ``idn_regfile``): two clocks, ``ABC_CLOCK_PERIOD_IN_PS`` 2,000;
  * ``codec``: ``idn_codec``'s own logic (lane controller, receive stream units, encode
    writer, solver and Chien pools, response unit) with ``idn_bch_encsyn``, ``idn_kes_ibm``,
    ``idn_chien`` and ``idn_corr`` as black boxes (``SYNTH_BLACKBOXES``), each of which has
    its own wrapper (``bch_encsyn``, ``kes_ibm``, ``chien``, ``corr``) and is synthesized
    and timed alone. Paths through a black box are not timed in the codec's run: its pins
    have no timing model there, so the codec's figures cover its own registers and ports,
    and the black boxes' own runs cover theirs against the port delays of ``idn.sdc``;
  * ``xor`` (``idn_xor``, with ``rtl/xor/idn_xor.f``; not yet in the top).

``syn/unit_table.py``
  Reads the reports of ``make synth`` unit by unit (``synth_stat.txt`` and the timing log of
  ``syn/sta_synth.tcl``) and prints per unit its cells and area, the worst WC setup slack per
  clock, the worst WC register-to-register slack and the worst BC hold slack per clock,
  each with its start and end point, then the datacenter top's cells and area summed over
  the instances of ``SYN_DC_UNITS`` (``make syn-dc-table``). It exits 1 on a missing report
  or a negative slack.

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

``syn/gate/idn_gate_binds.sv``
  The top-level bench on the synthesized boot netlist (``make gate-boot-test``, Verilator):
  the bench's packages, interfaces and environment with the netlist in place of the RTL,
  the platform's RVT cell models and ``empty.v``, and the macro models of
  ``rtl/common/tech/asap7``, under the define ``IDN_DV_GATE``. With it the bench's binds
  into RTL internals (``dv/top/idn_dv_binds.sv``: the resource probes, the release probe,
  the buffer bit-flip injector) are left out; this file binds the resource probe to the
  netlist's buffer manager and tag table instead, which hierarchical synthesis keeps as
  modules with their RTL ports (``free_frames_o``, ``busy_o``), so the end-of-test check
  that every frame and tag is returned still runs. Tests that need the release probe or
  the flip injector (the decode latency figure, the buffer flip faults) do not run at gate
  level. Verilator ignores the cells' ``specify`` blocks (no timing; a functional check).

``syn/flow_results.py``
  Reads the flow's reports under ``build/syn`` (synthesis statistics, the post-synthesis
  timing log, the router log and the final report) and prints the README's results-table
  lines, each with the make target that measured it; a design whose reports are missing or
  cannot be parsed gives a "not run" line and a non-zero exit (``make syn-results``).

``syn/sta_synth.tcl``, ``syn/sta_netlist.tcl``, ``syn/sta_reports.tcl``
  Post-synthesis timing. ``sta_synth.tcl`` runs through the flow's ``run`` target on the
  synthesized database ``1_synth.odb``; ``sta_netlist.tcl`` runs OpenSTA on the flow's
  netlist ``1_2_yosys.v`` with the flow's WC and BC libraries and ``idn.sdc``, for the
  codec's own logic, whose black boxes the flow's database cannot hold (on the register
  file both give the same figures). Both print the reports of ``sta_reports.tcl``: worst
  setup and hold path per clock at WC and at BC, the worst register-to-register path at
  WC, worst slacks, and the 20 worst WC endpoints; ``sta_synth.tcl`` adds cells and area.
  Nothing is placed, so there are no wire parasitics and the high-fanout nets are not yet
  buffered; only data pins are timed (recovery and removal wait for the placed design).

``syn/codec_blackbox.tcl``
  The flow's ``SYNTH_CANONICALIZE_TCL`` for the codec's own logic: after elaboration each
  instance of ``idn_bch_encsyn``, ``idn_kes_ibm``, ``idn_chien`` and ``idn_corr`` becomes a
  black box with its ports (``read_slang`` cannot black-box modules with type parameters)
  with a zero size for the flow's choice of the hierarchy to keep.

Targets
-------

``make synth``
  The datacenter configuration unit by unit from one config and one SDC: every unit of
  ``SYN_DC_UNITS`` once (``make synth-unit-<unit>``: synthesis, then post-synthesis timing;
  each prints cells, area and the worst slack per clock and corner with its start and end
  point, and fails on a negative slack), then ``make syn-dc-table``. ``SYN_DC_UNITS`` gives
  each unit's instances in the datacenter top: front end, die scheduler, DMA with its AXI
  bridge, buffer manager, register file with its APB bridge and the codec's own logic once;
  channel sequencer and PHY adapter 8; encoder and syndrome unit 4 (one per lane), solver 4,
  Chien engine 4, correction unit 1; XOR unit 0 (not yet in the top). The sum leaves out
  the top level's own cells (reset synchronizers, interrupt registers and synchronizers,
  about 3,100 cells in boot). ``make -k synth`` runs every unit even when one fails.
  ``make synth-top`` synthesizes the whole datacenter top; it is not run here (see below).

``make synth-units``
  The four codec units of ``make synth`` alone (``bch_encsyn``, ``kes_ibm``, ``chien``,
  ``corr``), then ``make syn-codec-gates``.

``make synth-boot``
  The whole boot top (``syn/config_boot.mk``): synthesis and post-synthesis timing as
  for ``synth-top``. Its netlist (``1_2_yosys.v``) is the one ``make gate-boot-reset``
  simulates, and its statistics give the boot cell count unit by unit (below).

``make gate-boot-reset``
  The synthesized boot netlist from X through reset in Icarus (``syn/gate``); fails
  without the netlist or without ``GATE RESET PASSED``.

``make gate-boot-test``
  The synthesized boot netlist under the top-level bench in Verilator, one test
  (``GATE_TEST``, ``smoke``, on ``TOP_SEED`` from random initial state); fails without the
  netlist or without ``TEST PASSED``.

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

On the tree of this README (the release with the late aborts, command-memory check bits,
AXI response time-out, read re-issue, per-die frame credits and late-bound cache
operations), two units were synthesized again, each by its own ``make
synth-unit-<unit>`` (datacenter, ``NUM_CORES`` 4): the front end, 199,295 cells,
35,641.5 um2, WC setup -222.8 ps from ``prog_credit_i[4]`` (the buffer manager's per-die
program credit) into ``u_prog/list_head_q`` (the program park's die pick), WC
register-to-register +72.2 ps (a tag-table macro into ``u_schedq/wr_cmd_q``), BC hold
-18.1 ps into a scheduler-command macro pin; the PHY adapter, WC setup -27.8 ps on the
port path ``regs_i[1362]`` to ``pop_ready_o``, register-to-register +780.7 ps, BC hold
+10.8 ps. Both fail; neither is fixed in the RTL. The DMA with the response time-out
(before its time-out pulse was registered): WC setup +448.4 ps core, +752.8 ps host,
register-to-register +1,000.9 ps, BC hold -21.9 ps into a macro pin. The other units
were not rerun on this tree.

Post-synthesis, datacenter configuration unit by unit, ``make synth`` (each unit by its
own ``make synth-unit-<unit>``; measured on an earlier tree before that tree's
RTL merges, so rerun after them; ``NUM_CORES`` 2; ideal clocks, no wire parasitics, no
buffering of high-fanout nets; the figures are those ``make syn-dc-table`` prints). Per
unit: the worst setup slack at WC over its clock groups, the worst register-to-register
("r2r") setup slack at WC and the worst hold slack at BC, each with its path; instance
paths are below the unit's own instance, a macro is named by its column in the tiling:

================ ======= ======= ================ ================================================
unit (inst.)     cells   um^2    slack ps         worst path (start -> end)
================ ======= ======= ================ ================================================
frontend (1)     106,383 21,881  +215.8 WC        ``regs_i[1796]`` ->
                                                  ``u_fetch/u_fetch_drr/deficit_q[36]``
                                 +570.0 r2r       ``u_tagtab/upd_evt_o[40]`` ->
                                                  ``u_schedq/head_q[109]``
                                 -18.3 BC hold    ``u_ctrl/accept_static_o[0]`` ->
                                                  ``u_tagtab/u_static_ram....gen_col[0] (macro)``
die_sched (1)    266,279 36,455  +516.2 WC        ``seq_done_valid_i[3]`` -> ``seq_done_ready_o[4]``
                                 +908.1 r2r       ``abort_q`` -> ``gen_die[3].u_dieq/ent_aged[284]``
                                 +15.2 BC hold    ``gen_chan[0].u_chan/state_q[3]`` ->
                                                  ``gen_chan[0].u_chan/state_q[2]``
phy_adapter (8)  61,294  8,372   -1.6 WC          ``flush_i`` -> ``pop_ready_o``
                                 +740.2 r2r       ``u_tx/rx_op_o[99]`` -> ``u_guard/obytes_q[10]``
                                 +10.8 BC hold    ``u_rb_sync.stage_q[4]`` -> ``u_rb_sync.q_o[0]``
chan_seq (8)     37,672  4,629   +322.0 WC        ``gen_die[1].u_ctx/u_slots/main_op_o[101]`` ->
                                                  ``free_frame_o[0]``
                                 +566.2 r2r       ``gen_die[0].u_ctx/u_flow/cur_pre_o`` ->
                                                  ``gen_die[0].u_ctx/u_susp.resume_wait_q[11]``
                                 +16.4 BC hold    ``gen_die[3].u_ctx/u_poll/wait_q[15]`` ->
                                                  ``gen_die[3].u_ctx/u_poll/wait_q[15]``
dma (1)          47,310  10,556  +535.0 WC        ``rd_req_i[461]`` -> ``rd_req_ready_o``
                                 +1,077.0 r2r     ``u_dma.u_rd/u_r_reg/out_data_o[515]`` ->
                                                  ``u_dma.u_rd/ctx_dst_q[0][3]``
                                 -21.9 BC hold    ``u_dma.u_rd/u_r_reg/out_data_o[3]`` ->
                                                  ``u_dma.u_rd/u_rob/u_ram....gen_col[0] (macro)``
codec (1)        180,496 26,695  +330.1 WC        ``dec_job_i[904]`` -> ``enc_job_ready_o``
                                 +1,421.6 r2r     ``gen_lane[2].u_lane_ctrl/buf_req_valid_o`` ->
                                                  ``gen_lane[2].u_lane_ctrl/u_enc_wr/acc_q[119]``
                                 +15.1 BC hold    ``u_cs_arb.u_arb.mask_q[0]`` ->
                                                  ``u_cs_arb.u_arb.mask_q[0]``
bufmgr (1)       169,511 213,156 +224.1 WC        ``gen_bank[1].u_bank/...gen_col[7] (macro)`` ->
                                                  ``rsp_o[1026]``
                                 +1,009.4 r2r     ``gen_port[11].u_port/fence_q[16]`` ->
                                                  ``gen_port[12].u_port/fence_q[24]``
                                 -21.3 BC hold    ``gen_bank[0].u_bank/acc_req_q[5]`` ->
                                                  ``gen_bank[0].u_bank/...gen_col[0] (macro)``
regfile (1)      13,363  1,781   +605.1 WC        ``s_apb_req_i[38]`` -> ``s_apb_rsp_o[0]``
                                 +1,599.6 r2r     ``u_apb_cdc.s_state_q`` -> ``u_apb_cdc.s_state_q``
                                 +10.8 BC hold    ``u_apb_cdc.u_req_sync.u_req_sync.stage_q[1]`` ->
                                                  ``u_apb_cdc.u_req_sync.u_req_sync.q_o``
bch_encsyn (4)   102,930 16,154  +193.5 WC        ``in_data_i[1]`` -> ``state_q[878]``
                                 +334.8 r2r       ``state_q[582]`` -> ``state_q[878]``
                                 +16.9 BC hold    ``u_rx_arb.mask_q[1]`` -> ``u_rx_arb.mask_q[1]``
kes_ibm (4)      125,456 15,657  +1,288.0 WC      ``out_ready_i`` -> ``out_o[760]``
                                 +1,356.8 r2r     ``state_q[2]`` -> ``delta_q[12]``
                                 +17.2 BC hold    ``state_q[0]`` -> ``state_q[0]``
chien (4)        156,847 24,585  +1,052.2 WC      ``u_root_fifo.rd_ptr_q[0]`` -> ``root_cnt_q[6]``
                                 +1,052.2 r2r     ``u_root_fifo.rd_ptr_q[0]`` -> ``root_cnt_q[6]``
                                 +18.2 BC hold    ``group_sent_q`` -> ``group_sent_q``
corr (1)         87,398  14,973  +503.9 WC        ``fin_clear_ctx[0]`` -> ``cs_ready_o``
                                 +832.1 r2r       ``fin_clear_ctx[0]`` ->
                                                  ``u_chk_ram.u_ram/rd_data_o[19]``
                                 -9.5 BC hold     ``dec_pos_q[15]`` ->
                                                  ``u_undo_ram....gen_col[1] (macro)``
xor (0)          66,734  33,409  -1,763.8 WC      ``u_engine/state_q[5]`` -> ``u_acc/s1_addr_q[5]``
                                 -1,763.8 r2r     ``u_engine/state_q[5]`` -> ``u_acc/s1_addr_q[5]``
                                 -3.9 BC hold     ``u_meta/s2_value_q[95]`` ->
                                                  ``u_meta/u_ram....gen_col[1] (macro)``
================ ======= ======= ================ ================================================

The two-clock units by clock group (WC setup; BC hold): ``dma`` ``core_clk`` +535.0,
``host_clk`` +752.8 (``m_axi_rsp_i`` into the read port of the W FIFO's register-file
macro), crossings +1,764.8 (an AR FIFO entry into its read register), hold ``host_clk``
+10.8; ``regfile`` ``core_clk`` +1,074.4 (``buf_ecc_corr_i[3]`` into an interrupt status
register), ``host_clk`` +605.1 (``s_apb_req_i`` through the APB slave to ``s_apb_rsp_o``,
combinational), crossings +1,273.8 (a handshake payload register to ``s_apb_rsp_o``), hold
``host_clk`` +10.8. Every path between the clocks falls in the crossing group: none is left
to the default check.

Summed over the instances of the datacenter top (the counts in parentheses; the XOR unit is
not in the top): 3,203,400 cells and 655,084 um^2, macros included (their area is most of
the buffer manager's), the top level's own cells left out. Wall time and peak memory of each
unit's target (synthesis and timing, ``/usr/bin/time -v``, on the machine shared with other
builds): frontend 4:57 (0.7 GB), die_sched 14:20 (1.5 GB), phy_adapter 1:56 (0.6 GB),
chan_seq 2:03 (0.5 GB), dma 2:05 (0.5 GB), codec 9:23 (1.0 GB), bufmgr 8:43 (1.1 GB),
regfile 1:05 (0.4 GB), bch_encsyn 10:43 (2.2 GB), kes_ibm 8:36 (0.8 GB), chien 17:20 (1.3
GB), corr 3:03 (0.7 GB), xor 2:25 (0.6 GB).

Every unit meets setup at WC but the PHY adapter and the XOR unit; hold at BC fails only
into macro data pins. Negative figures of this run, by unit:

* ``idn_phy_adapter``, setup -1.6 ps at WC, ``flush_i`` -> ``pop_ready_o``: a combinational path
  from an input port to an output port, 21 cells (7 of them buffers) inside the 875 ps that the two
  750 ps port delays and the 125 ps uncertainty leave. The flush level enters the guard, ``stop_o =
  stop_q || flushing_o`` with ``flushing_o = flush_i || (state_q != FL_RUN)``
  (``rtl/phy/idn_phy_guard.sv`` lines 225-226); as the receive side's ``kill_i`` it gates
  ``g_valid`` and ``close_end`` (``rtl/phy/idn_phy_rx.sv`` lines 368, 438, 514) into the write
  stage's end-of-sector event ``evt_valid_o = word_valid_i && word_last_i``
  (``rtl/phy/idn_phy_rx_wr.sv`` line 268); the adapter's event arbitration ``tx_evt_ack =
  !rx_evt_valid && !tmo_evt_valid`` (``rtl/phy/idn_phy_adapter.sv`` line 292) passes it to the
  transmit side, whose ``op_done`` in ``ST_EVT`` is ``evt_ack_i``, ``op_free`` and ``op_ready_o =
  flush_i || op_free`` (``rtl/phy/idn_phy_tx.sv`` lines 193, 194, 216). It is not fixed here (the
  RTL is not changed by this change set). Fix in the RTL, either of: register the flush level in the
  guard (``flushing_o`` and ``stop_o`` from a flop; ``flush_i`` is a level held until
  ``flush_done_o``, so one cycle later costs only that cycle), or take ``ST_EVT``'s completion out
  of ``op_ready_o`` (the op frees in the cycle after its event is taken, one cycle per operation, as
  ``pevt_o`` is registered already). In the top the path starts at the sequencer's register
  ``flush_q`` (``flush_o = flush_q``, ``rtl/chanseq/idn_chan_seq.sv`` line 221) and ends in its
  stream register's ``out_ready_i`` (line 292), so there it does not carry the 750 ps input
  delay (not timed: no run of the whole top); the unit rule (30 % of the period on every port)
  fails it.
* ``idn_xor`` (not yet in the top), setup -1,763.8 ps at WC, register to register,
  ``u_engine.state_q[5]`` -> ``u_acc.s1_addr_q[5]``: 10 cells after the register, of which one
  ``AO21x1`` drives the accumulator's read address bit into all 88 ``fakeregfile_128x64`` macros of
  its RAM and ``s1_addr_q`` (fanout 89, 440.5 fF) and takes 2,836.7 ps. ABC maps without the macros'
  pin capacitance, so the net is unbuffered. The logic before it: the engine's ``acc_addr_o = base_q
  + ACC_BITS'(acc_q)`` or ``base_q + ACC_BITS'(issue_q)`` by state (``rtl/xor/idn_xor_engine.sv``
  lines 435-446, an add in the address path) and the port select ``s0_addr``
  (``rtl/xor/idn_xor_rmw.sv`` lines 77-89) feed the RAM's read address ``rd_addr_i(s0_addr)`` (line
  190) and ``s1_addr_q`` (line 132) in the same cycle. A throwaway ``repair_design`` on the
  synthesized database (sizing only, no placement) brought the path to +9.0 ps with the same 440.5
  fF net on an ``AO21x2`` (1,440.7 ps): the layout's buffer tree would take most of that delay, but
  the path keeps an add, a select and an 88-macro net in one cycle. Fix in the RTL: keep the
  accumulator address in a register of the engine (advanced with ``acc_q`` and ``issue_q``, so no
  add precedes the RAM) and register ``s0_addr`` per group of macro columns, or split the
  accumulator RAM into banks with their own address registers.
* BC hold into register-file and RAM macro data pins before the clock tree: ``idn_frontend`` -18.3
  (``u_ctrl.accept_static_o[0]`` -> a ``fakeregfile_128x64`` of the tag table's static RAM),
  ``idn_bufmgr`` -21.3 (``acc_req_q[5]`` of bank 0 -> a ``fakeram7_2048x39``), ``idn_dma`` -21.9
  (the read engine's R register -> a ``fakeregfile_32x46`` of the reorder buffer), ``idn_corr``
  -9.5 (``dec_pos_q[15]`` -> an undo-store ``fakeregfile_128x64``), ``idn_xor`` -3.9. The macros'
  hold requirement exceeds a flop's clock-to-output delay at the fast corner with ideal clocks;
  the flow's hold repair after the clock tree fixes this kind of path (the boot top's layout of
  the previous release fixed 1,621 such endpoints). No RTL change is called for; the targets fail
  on them, as they must, until the units are laid out.

Post-synthesis, datacenter codec units, an earlier run of ``make synth-units`` (the tree
before the encoder's parity-phase change below; ``NUM_CORES`` 2, one unit at a time on the
loaded machine; cells and area from the flow's synthesis report; "r2r" is the worst
register-to-register path; slack in ps at WC, hold at BC; the solver and the correction
unit gave the same figures again in the run above):

=================== ========= ========= =========== ===========================================
unit                cells     area um^2 WC slack    worst WC path (start -> end); BC hold
=================== ========= ========= =========== ===========================================
idn_bch_encsyn      114,700   17,478    -453.0      ``in_data_i[4]`` -> ``par_data_o[36]``
                                        +163.9      r2r ``state_q[20]`` -> ``par_data_o[36]``
                                        +16.9       hold (BC)
idn_kes_ibm         125,456   15,657    +1,288.0    ``out_ready_i`` -> ``out_o[760]``
                                        +1,356.8    r2r ``state_q[2]`` -> ``delta_q[12]``
                                        +17.2       hold (BC)
idn_chien           156,847   24,585    +1,052.2    r2r ``u_root_fifo`` read pointer ->
                                                    ``root_cnt_q[6]``
                                        +18.2       hold (BC)
idn_corr            87,398    14,973    +503.9      ``fin_clear_ctx[0]`` -> ``cs_ready_o``
                                        +832.1      r2r ``fin_clear_ctx[0]`` -> check RAM read
                                                    register
                                        -9.5        hold (BC): ``dec_pos_q[15]`` -> an undo
                                                    store register-file macro data pin
=================== ========= ========= =========== ===========================================

Synthesis took 12.5, 5.4, 21.0 and 2.0 minutes (peak 2.3, 0.5, 1.4 and 0.3 GB). After
the encoder change below, ``make syn-codec-gates`` prints ``codec_nand2_gates_per_gbps``
43,799 (44,763 before; target 30,000 or fewer, missed; doc/units/codec.rst). The Chien
engine's time is one ABC call of 902 s on its flattened grouped basis transformers (441,872
two-input XORs before sharing, mapped to 139,525 XOR2 and XNOR2 cells): the run finishes;
an earlier run of the target was stopped in that call. ``make synth-units`` fails on two
figures (the first one fixed since):

* ``idn_bch_encsyn`` -453.0 ps at WC: all of the 62 failing endpoints are the parity
  register, reached from ``in_data_i`` (750 ps input delay) through the input select, the
  four encode blocks, the parity-phase select and ``ENC_PAR0``. The path is structural
  only (the parity register loads from the step only in the parity phase, when the step's
  input is the parity word), and register to register the same chain meets with +163.9.
  Fixed in the RTL: the encoder now takes every parity word from the state register
  (doc/units/bch_encsyn.rst, "Lane pipeline"), so the parity register has no path from
  ``in_data_i`` and the 1,008-bit parity-phase state select is gone. ``make
  synth-unit-bch_encsyn`` on the changed tree: 102,930 cells, 16,154 um^2 (-7.6 %), WC
  setup +193.5 (``in_data_i[1]`` -> ``state_q[878]``, message word through the four
  blocks), register to register +334.8 (``state_q[582]`` -> ``state_q[878]``, the parity
  step's ``ENC_PAR0`` and the four blocks), BC setup +725.7, hold +59.0 at WC and +16.9 at
  BC: the unit passes (16 minutes, on the loaded machine).
* ``idn_corr`` -9.5 ps hold at BC into a register-file macro's data pin before the clock
  tree (ideal clocks): the macro's hold requirement is longer than a flop's clock-to-output
  delay at the fast corner. The flow repairs hold after the clock tree (the boot top's
  layout fixed 1,621 such endpoints); the unit is not laid out in datacenter.

These figures carry no wire delay. The previous release's one placed run of the datacenter
Chien engine (the flow's ``place`` stages on the config and SDC of ``make synth-units``, not
a make target of its own) kept +523.3 ps at WC after repair and detailed placement, against
more than half the period before placement: the path to watch in a full layout.

Post-synthesis, boot top, ``make synth-boot`` (this tree: codec contexts sized by the
buffer, before the encoder's parity-phase change; one run, ``NUM_CORES`` 2, 27 minutes on the
loaded machine): 305,700 cells, 50,300 um^2 (45 macros: 18 ``fakeram7_256x32`` in the two
buffer banks, 27 ``fakeregfile_32x46`` in the front end's staging and static tag RAMs and
the DMA read reorder buffer). Slack in ps, ideal clocks, no wire parasitics, with the
constraints of ``syn/idn.sdc`` as committed (the run's own timing step used an earlier form
of the crossing exceptions whose handshake payload pattern matched no register, so
``s_apb_pslverr`` was timed against the clock relation and failed at -326.2; the netlist
was timed again with the committed file by the target's timing step, the flow's ``run``
target with ``syn/sta_synth.tcl``):

=============== ========= ========= ========= ========= ==========================================
clock           WC setup  WC hold   BC setup  BC hold   worst path (WC setup; BC hold)
=============== ========= ========= ========= ========= ==========================================
``core_clk``    +573.8    +28.5     +1,516.4  -21.6     ``u_phy_adapter.u_tx`` operation register
                                                        -> ``u_guard.obytes_q[14]`` (register to
                                                        register); hold:
                                                        ``u_frontend.u_ctrl.accept_static_o[0]``
                                                        -> a ``fakeregfile_32x46`` data pin of
                                                        ``u_tagtab.u_static_ram``
``host_clk``    +597.0    +47.2     +648.9    +10.8     ``s_apb_penable`` -> ``s_apb_pslverr``
                                                        (combinational through the APB slave)
crossings       +1,273.8  -         +1,341.5  -         ``u_apb_cdc.u_rsp_sync`` payload ->
                                                        ``s_apb_pslverr``
=============== ========= ========= ========= ========= ==========================================

The one negative figure is the BC hold of a register into a register-file macro's data pin
before the clock tree (the macro's hold requirement against an ideal clock; the previous
run had -18.2 on a like path into the DMA's reorder buffer): the target fails on it, as it
must, and it is the kind of path the flow's hold repair after the clock tree fixes
(``make pnr-top`` on the previous release fixed 1,621 such endpoints); no RTL change is
called for. Register to register at WC: ``core_clk`` +573.8 (the path above), ``host_clk``
+1,482.3 (``u_axi_cdc.u_w_fifo`` read pointer into the FIFO's read register), crossings
+1,743.6 (an AXI W FIFO entry into its read register). Every path between the clocks is
in the exceptions' group: none is left to the default check.

Boot cells unit by unit (the same run's ``synth_stat.txt``, each unit with everything below
it; flops are flip-flops):

=============================== ========= ========== =======================================
unit (instances)                cells     area um^2  largest parts (cells)
=============================== ========= ========== =======================================
``idn_codec``                   73,074    10,371     ``u_corr`` 24,966 (check-record RAM
                                                     5,666, 1,088 flops; ``u_rmw`` 8,286),
                                                     ``u_kes_pool`` 14,877 (one solver
                                                     11,697), lane controller 12,518 (lane
                                                     6,596), Chien pool 8,662 (one engine
                                                     6,956), receive stream units 2 x 2,620
``idn_frontend``                63,754    10,746     ``u_tagtab`` 9,101 (program RAM in
                                                     flops 5,852), ``u_flow`` 8,231
                                                     (host-to-buffer queue 5,137, 1,182
                                                     flops), ``u_fetch`` 8,043, ``u_cpl``
                                                     6,823 (1,390 flops), write and read
                                                     register slices 5,187 and 4,109
PHY adapters (2)                50,894    7,010      per channel: receive 16,660 (stream
                                                     queue 6,497, 1,219 flops; write queue
                                                     5,871, 1,090 flops), transmit 8,070
                                                     (data-in FIFO 4,891, 908 flops), guard
                                                     716
``idn_die_sched``               30,828    3,861      die queues (4) 6,626 to 6,757 each (432
                                                     flops each)
channel sequencers (2)          29,601    3,641      14,800 per channel: die contexts (2)
                                                     about 5,720 each, operation encoder
                                                     1,443
``idn_dma``                     23,576    3,554      write 12,773 (1,691 flops), read 10,803
                                                     (reorder buffer 2,722, address walk
                                                     3,890 in each engine)
``idn_regfile``                 12,692    1,671      register file 11,747 (1,846 flops),
                                                     interrupts 945
``idn_axi_cdc``                 10,332    1,610      five asynchronous FIFOs
``idn_bufmgr``                  7,851     7,399      two banks 1,826 with SECDED decoders
                                                     (macros 6,192 um^2)
top level (resets, APB bridge)  3,098     436
total                           305,700   50,300
=============================== ========= ========== =======================================

Against the previous run of this release (293,374 cells): the codec is 4,792 cells smaller
(the check-record RAM holds 16 records instead of 32: 5,666 cells against 10,725), the
channel sequencers 5,909 larger, the PHY adapters 3,081, the front end 2,006 and the die
scheduler 1,259 (those units' changes since, not measured apart).

Over-built for boot (what the run shows, and what should size it):

* The codec's contexts (fixed at ``2^CODEC_CTX_BITS`` = 32 before) are now
  ``min(32, buf_sectors)``, 16 in boot: every sector in the codec holds a buffer slot. The
  check-record, job-record and encode-record RAMs follow.
* The PHY adapter's three queues (17,259 cells and 3,217 flops per channel, a third of the
  adapter): each is sized by a fixed 24-cycle latency budget in ``idn_phy_rx``,
  ``idn_phy_rx_wr`` and ``idn_phy_tx`` (``STRM_LAT_BUDGET``, ``RX_LAT_BUDGET``,
  ``DIN_LAT_BUDGET``) at one group per cycle; the round trip they cover is the PHY's, so it
  belongs in the configuration (a PHY latency field next to ``dq_beats``).
* The completion writer (``idn_fe_cpl``, 6,823 cells, 1,390 flops): its copy table has a
  constant ``MAX_OUT`` of 8 entries; ``axi_max_writes`` should size it as it does the DMA
  write job table.
* The front end's host-to-buffer queue (``u_flow.u_b2h_q``, 5,137 cells, 1,182 flops) and
  the tag table's program RAM in flops (5,852 cells) are the next largest single
  structures; their depths are not derived from a configuration field in this run's
  report (not analysed further).
* The per-die queues of the scheduler (6,600 cells each for 432 flops, four dies) are
  mostly per-die select logic; the requirements fix the queue depth at eight, so the
  saving is in sharing the selects per channel, not in a field.
* The register file (11,747 cells) and the key equation solver (11,697) are the same size
  in both configurations by design (every register exists in both; one solver at t = 8).

Gate level, ``make gate-boot-reset`` on the netlist of that run (Icarus 13, the platform's
RVT cell models, the project's macro models; about 7 minutes on the loaded machine): every
one of the 17 control outputs is known at each of the 393 checked core edges after the
reset release: ``GATE RESET PASSED``. A throwaway copy of the bench that also checked the AXI write
data (a datapath output without reset) reported it unknown, so the check does see unknown
values in such a netlist (run on the previous netlist of this release).

The previous release's run of the boot top had 232,212 cells (37,539 um^2); the growth is
this release's units (syndromes on the receive stream, the correction unit's undo store,
the die scheduler's and the front end's changes) and, from this change set, the buffer
ECC (8 check bits per 64-bit word: 18 macros instead of 10) and an output stage per
asynchronous FIFO.

Layout on this tree (before this round's RTL merges), boot units, ``make pnr-unit-<unit>``
(the recipes of ``make pnr``, smallest units first; slack of the final report, clock tree
built, routed parasitics):

* ``idn_bch_encsyn``: 5,176 cells after synthesis, 14,283 final instances (tap, tie and
  fill cells included), 42 % utilization; every net routed, 0 router violations; worst WC
  setup +506.4 (``syn_ready_i`` -> ``rx_ready_o[0]``), register to register +1,268.2,
  recovery from ``rst_ni`` +1,628.9, removal +627.4, worst BC hold +17.0
  (``u_rx_arb.mask_q[1]``): the unit passes ``make pnr-unit-bch_encsyn`` (28 minutes, 2.6
  GB peak).
* ``idn_chien``: 6,951 cells after synthesis, 18,703 final instances, 41 % utilization;
  every net routed, 0 router violations; worst WC setup +1,127.5, register to register
  (``u_root_fifo.rd_ptr_q[0]`` -> ``root_cnt_q[6]``), recovery +1,568.0, removal +624.8,
  worst BC hold +19.4 (``group_sent_q``): the unit passes ``make pnr-unit-chien`` (29
  minutes, 3.7 GB peak).

Layout of the previous release's RTL, boot codec units, ``make pnr`` (whole flow to the
final report; slack of the final report, worst of WC and BC, clock tree built, routed
parasitics):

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

Rerun after the block-order, abort, completion-write, pairing and per-die recovery
merges (the tree before the last codec and sequencing fixes; ``make synth-unit-frontend``,
``make synth-unit-phy_adapter``): the front end with ``idn_fe_order`` is 167,912 cells,
30,451 um^2, worst setup +215.8 ps at WC (``regs_i`` -> ``u_fetch.u_fetch_drr.deficit_q``),
register-to-register +510.2 ps, worst hold -18.3 ps at BC into the tag table's static RAM
macro before the clock tree; the PHY adapter is 61,715 cells, 8,482 um^2, worst setup
-27.8 ps at WC on the combinational port path ``regs_i`` -> ``pop_ready_o`` (a register
field through the transmit side's operation ready, with the port delays of
``syn/idn.sdc``), register-to-register +817.1 ps, worst hold +10.8 ps at BC. The PHY
adapter's failing path is not fixed in the RTL. The other units were not rerun.

Not run, and why
----------------

* ``make synth-top`` (whole datacenter top): the datacenter top is not yet synthesized or
  timed. The previous release's runs stopped at the flow's memory check, first on the AXI
  write-channel FIFO of ``idn_axi_cdc``, then on the DMA write engine's W FIFO (8 entries
  of 577 bits in flops); that FIFO now sits in ``idn_fifo_sync_ram``. The run on a copy of
  the tree with that change (``NUM_CORES`` 2) passed the memory check after 24 minutes
  (every inferred memory at or below 4,096 bits) and was stopped on purpose after 35
  minutes, in the optimization passes of the fine synthesis, at a peak of 15.7 GB with the
  machine out of memory; it did not reach timing. Each codec instance is its own module
  (the front end elaborates every instance apart), so the four Chien engines, four lanes
  and four solvers (about 1.6 million cells from the unit figures) are all in memory as
  fine-grained gates at once. ``make synth`` now times the datacenter unit by unit
  instead (above); bringing the units' netlists into one top netlist (the flow's
  ``SYNTH_NETLIST_FILES``) is not built, so no path between two units is timed.
* ``make synth`` as one make call: each unit was run by its own ``make synth-unit-<unit>``
  (the same recipes), one after another on the loaded machine, and the table read by ``make
  syn-dc-table``; the units fail their targets where the table shows a negative figure. The
  machine's slots for large runs were held by other builds while these runs were made (the
  front end waited 55 minutes for one and got none); every unit peaked at 2.2 GB or less
  (above), so the units ran beside those builds, each under a memory limit of 4 GB.
* Paths between units: none is timed. Each unit is timed against the port delays of
  ``syn/idn.sdc`` (30 % of the period on every port, so with the 5 % setup uncertainty 35 % of
  the period is left for a path through a unit from port to port); the top's own registers and
  glue (reset synchronizers, interrupt registers and synchronizers) are in no unit and are
  left out of the sum.
* The codec's black boxes have no timing model in the codec's run: paths from the codec's own
  logic into a lane's encoder and syndrome unit, a solver, a Chien engine or the correction
  unit end there untimed, and those units' own runs time their ports against the port delays
  instead.
* ``make pnr`` for the other boot units of ``PNR_UNITS`` (the recipes are in place, every unit
  has its wrapper): not run on this tree; the buffer manager (9,959 cells with its 18 macros
  after synthesis of this tree, 7,954 um^2 at 41 % utilization after placement) was started
  last and reached detailed routing: worst setup slack +26.5 ps after the clock tree and +3.5
  ps after global routing (tight), 3,558 router violations after the first detailed-routing
  pass at 7.0 GB; it was stopped in the second pass, so its routing and final timing are not
  known. The other units' boot cells after synthesis (``make synth-boot`` above): solver
  11,697, register file 12,692 (with its APB bridge), channel sequencer 14,800, correction
  24,966, PHY adapter 25,447, DMA 23,576 with the AXI bridge 10,332, die scheduler 30,828,
  front end 63,754; the two layouts above took about 28 minutes and 2.6 to 3.7 GB each for
  5,000 to 7,000 cells, the previous release's solver layout 41 minutes for 11,780 cells, and
  no unit past 12,000 cells has been laid out here. The codec's own logic (lane controller
  12,518 and the pools) cannot be laid out alone: its black boxes have no LEF view; it needs
  the units' abstracts (the flow's ``generate_abstract`` of each laid-out unit) first. The
  gate-level checks of the boot netlist (``make gate-boot-reset``, ``make gate-boot-test``)
  were not run on this tree.
* ``make pnr-top`` ran in the background through floorplan, placement and the clock tree
  (figures above) and was stopped after 14 minutes in global routing (pin access, 70,000
  groups done); detailed routing and the final report were not reached. Routing 227,664
  instances would need far more than this machine's memory at the flow's rate of about
  18 GB per 60,000 cells.
* Placed timing of the datacenter encoder and solver: not run.
* The flow's area mapping script (``ABC_AREA = 1``) was tried on the datacenter encoder and
  Chien engine and stopped at 8.4 GB and 6.9 GB of memory in ABC; the default speed script
  (used for every figure above) stays under 0.5 GB in ABC.
* ``make gate-boot-test`` (the boot netlist of the run above under the top-level bench,
  ``smoke``): not finished. Its one run spent over 50 minutes in Verilator's elaboration
  of the netlist (305,700 cell instances, 3.2 GB, about 40 CPU minutes on the loaded
  machine) without reaching the C++ compile, and was stopped unfinished; whether the netlist passes a top-level test is not known. The binds and the
  bench under ``IDN_DV_GATE`` were not compiled against the netlist either. The tests
  that need the release probe or the buffer bit-flip injector cannot run at gate level.
* At floorplan the boot top reports four unconstrained endpoints: the first flops of the
  R/B synchronizers (``u_phy_adapter.u_rb_sync``), behind the ``phy_rb_n_i`` false path.
  Intended.
