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
  The one constraint file of every run, in picoseconds and femtofarads. ``clk_i`` is the
  core clock ``core_clk`` (2,500 ps, 400 MHz). On a configuration top ``hclk_i`` is the host
  clock ``host_clk`` (2,000 ps, 500 MHz). Clock uncertainty: 5 % of the period for setup
  (jitter and the skew that placement and the clock tree add) and 20 ps for hold.

  Ports: every input and output has a maximum delay of 30 % of its clock's period and a
  minimum delay of 0: AXI4, APB4, interrupts and ``hrst_ni`` against ``host_clk``, the PHY
  interface and ``rst_ni`` against ``core_clk``. The minimum is the external hold: an input
  may change at the clock edge (the driving register's clock-to-output and the wires before
  the port are not counted as margin), and the register that captures an output outside
  needs the data held until the clock edge. No figure of the AXI interconnect, the PHY or
  the reset distribution is given, so none is assumed; on a unit wrapper the same minimum
  stands for the neighbouring unit's register. Every input but the clocks is driven by
  ``BUFx2_ASAP7_75t_R`` and every output drives 3.898 fF: the driving cell and the load the
  ASAP7 platform gives the flow's ABC mapping (``ABC_DRIVER_CELL``, ``ABC_LOAD_IN_FF``), so
  mapping and timing see the same ports. With the minimum of 0 and ideal clocks, an input
  that reaches a flop or macro data pin through few cells fails hold by up to that pin's
  hold time plus the 20 ps uncertainty (up to -34.7 ps into flops and -62.8 ps into macro
  pins in the runs below) until the flow's hold repair after the clock tree adds the
  delay, as for the hold from registers into macro data pins. With a propagated clock the
  minimum of 0 also leaves the whole clock insertion delay to the capturing unit's
  register (the launching register outside is taken as clocked without latency): in the
  buffer manager's layout (177 to 336 ps of insertion delay) the hold repair stops at the
  flow's buffer limit ("Layout with the constraints as they now are").

  Timing exceptions, each with its reason in the file:

  * Paths between the two clocks, by kind, each a data-path-only maximum delay
    (``set_max_delay -ignore_clock_latency``, OpenSTA's form of a data-path-only delay):

    - Into the first flops of every two-flop synchronizer (``idn_sync``), 2,000 ps, the
      smaller of the two periods, in both directions. The Gray-coded values that cross (the
      write and read pointers of every ``idn_fifo_async``: the AW, W and AR FIFOs of
      ``idn_axi_cdc`` from core to host, the B and R FIFOs from host to core; and
      ``idn_axi_cdc``'s AR, AW and last-W handshake counts, host to core) may step on every
      edge of their source clock, one bit per step. A capture reads a value the count held
      only while the changes of successive steps arrive in the order they were launched,
      that is while every bit's path is shorter than one source period; with a longer bound
      one capture could see a code the count never held (``010`` between ``001`` and
      ``011``), and ``idn_dma_tmo`` acts on a single sample of a handshake count. The
      capture period bounds it too, so a step is seen within the pointer round trip that
      the FIFO depths are sized for. The single-bit levels into synchronizers (request and
      acknowledge of ``idn_hs_sync``, four-phase; toggle level and acknowledge of
      ``idn_pulse_sync``, pulses at least three destination cycles apart; the interrupt
      levels, independent bits) have no order to keep: the bound only leaves the
      synchronizer its resolution time, and they share it.
      The synchronizers are named as destinations because synthesis merges a FIFO
      pointer's top Gray bit with the equal binary bit (the register then carries the
      binary name).
    - From the entries of the asynchronous FIFOs of ``idn_axi_cdc`` (flop arrays;
      register-file macros start no such path), one period of the capturing clock: an entry
      is read only after its write pointer has passed the read side's two synchronizer
      flops, at least one read period after the write.
    - From the handshake payload registers of ``idn_apb_cdc`` and of ``idn_axi_cdc``'s
      time-out transfer, one period of the capturing clock: held stable from the request
      until the acknowledge returns, and captured two destination cycles after the request
      at the earliest.

    The sources are taken among the registers of the launching clock only, so no path
    inside one domain is covered, and any other path between the clocks keeps its default
    check, so a crossing outside the common cells shows as a failing path.
  * No hold check between the clocks (no hold relation between asynchronous clocks; the
    synchronizer resolves a capture that violates it).
  * ``phy_rb_n_i`` on the top, and ``rb_n_i`` on the PHY adapter's wrapper
    (``idn_unit_phy_adapter``) only, are false paths: the R/B pins are driven by the dies
    with no relation to the core clock and feed nothing but the adapter's two-flop
    synchronizer (``u_rb_sync``). The channel sequencer's ``rb_n_i`` is the adapter's
    synchronized output and is timed like every other input.

  On a one-clock unit wrapper (no ``hclk_i``) every input and output is against
  ``core_clk``. On a two-clock unit wrapper (``hclk_i`` and no ``phy_tx_valid_o``:
  ``idn_unit_dma``, ``idn_unit_regfile``) the crossing exceptions above apply unchanged;
  the bridge's host-side ports (named ``m_axi_*`` and ``s_apb_*`` as on the top) and
  ``hrst_ni`` are against ``host_clk``, every other input and output (``rst_ni`` included)
  against ``core_clk``.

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

  Memory limit: the flow's memory check stops synthesis on any inferred array over
  ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits by default), and it counts constant tables too:
  Yosys infers a constant table indexed by a signal as a ROM (no write port, no state),
  which maps to logic like any constant function and needs no macro. A design that holds
  such a table sets ``IDN_ROM_MAX_BITS`` to its largest one and the flow's limit follows
  it; every other design keeps 4,096. The only such tables are the channel sequencer's
  (``idn_seq_op_enc``: the column and scrambler-state tables indexed by t and sector, 2,048
  x 16, 2,048 x 12 and 128 x 5 bits in datacenter, 512 rows in boot), so the limit is
  32,768 bits for ``chan_seq`` and the datacenter top and 8,192 for ``chan_seq`` in boot
  and the boot top. RAMs stay under 4,096 bits in every design: after each synthesis
  ``syn/syn.mk`` checks the flow's list of inferred memories with ``syn/ram_check.py``.

``syn/config_boot.mk``, ``syn/config_datacenter.mk``
  The whole configuration tops ``idn_top_boot`` and ``idn_top_datacenter``, from the file
  lists ``rtl/idn_boot.f`` and ``rtl/idn_datacenter.f``; 40 % core utilization, placement
  density 0.60.

``syn/config_unit.mk`` and ``syn/units/``
  One config for every unit run alone: ``IDN_UNIT`` names a wrapper ``idn_unit_<unit>`` and
  ``IDN_CFG`` the configuration (``datacenter`` or ``boot``);
  ``IDN_UNIT_ROM_BITS_<unit>_<cfg>`` gives a unit's largest constant table where it is over
  4,096 bits (see ``flow_common.mk``). The wrappers bind the unit's type parameters with
  the structs of ``idn_unit_pkg`` (``IDN_TYPEDEF_ALL`` of the configuration chosen by the
  define ``IDN_UNIT_CFG``), give it the parameters that ``idn_top`` gives it, and turn each
  unpacked array port into a packed vector (entry i at index i); they are wiring only. One
  wrapper per unique unit of the top:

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
  ``syn/sta_synth.tcl``) and prints per unit its cells and area, the worst setup slack per
  clock at WC and at BC, the worst WC register-to-register slack and the worst pre-CTS hold
  slack per clock at WC and BC, each with its start and end point, then the datacenter
  top's cells and area summed over the instances of ``SYN_DC_UNITS`` (``make
  syn-dc-table``). It exits 1 on a negative setup slack, a missing report, a corner without
  a setup or a hold path, or a slack line it cannot parse; pre-CTS hold is printed and does
  not gate (see "Gating" under "Targets").

``syn/ram_check.py``
  Reads the flow's list of the memories Yosys inferred in one design (``mem.json``, written
  just before the flow's own memory check) and prints each with its rows, width and kind
  (ROM: no write port; RAM). It fails when a RAM holds more than ``SYN_RAM_MAX_BITS`` (4,096)
  bits, such an array belonging behind a RAM wrapper with its platform macros, or when the
  list is missing. Every synthesis target runs it after the flow's synthesis step, so a RAM
  over 4,096 bits stops the target in a design whose constant tables raise the flow's
  limit too.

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

``syn/gate/idn_gate_binds.sv``, ``syn/gate/idn_gate_flat.tcl``
  The top-level bench on the synthesized boot netlist (``make gate-boot-test``, Verilator):
  the bench's packages, interfaces and environment with the netlist in place of the RTL and
  the macro models of ``rtl/common/tech/asap7``, under the define ``IDN_DV_GATE``. With it
  the bench's binds into RTL internals (``dv/top/idn_dv_binds.sv``: the resource probes, the
  release probe, the buffer bit-flip injector) are left out; ``idn_gate_binds.sv`` binds the
  resource probe to the netlist's buffer manager and tag table instead, which hierarchical
  synthesis keeps as modules with their RTL ports (``free_frames_o``, ``busy_o``), so the
  end-of-test check that every frame and tag is returned still runs. Tests that need the
  release probe or the flip injector (the decode latency figure, the buffer flip faults) do
  not run at gate level.

  Before Verilator reads it, ``idn_gate_flat.tcl`` (Yosys) replaces each standard-cell
  instance of the netlist by the cell's logic function from the platform's liberty files
  (typical-corner RVT libraries; the function is the same at every corner), inside the
  module that instantiates it: the netlist's modules and ports stay as synthesized, the
  macros stay instances of their models. Verilator does not get through the cell instances
  themselves: its module-inlining pass grows much faster than the instance count (0.8 s of
  a 23 s run on the 15,635-cell register file, 295 s of a 680 s run on the 87,398-cell
  correction unit, both with the platform's cell models), and the earlier attempt on the
  boot netlist spent over 50 minutes without reaching the C++ compile. The platform's
  Verilog cell models remain the ones of ``make gate-boot-reset`` (Icarus). Neither run
  has timing (no ``specify`` delays, no SDF): both are functional checks.

``syn/flow_results.py``
  Reads the flow's reports under ``build/syn`` and prints the README's results-table lines,
  each with the make target that measured it (``make syn-results``): the whole tops'
  synthesis statistics and post-synthesis timing, one line per datacenter unit of ``make
  synth`` (cells, worst WC and BC setup slack before placement, and the worst BC pre-CTS hold
  slack, which has no target), and per laid-out boot
  unit of ``make pnr`` the router violations of the last detailed-routing iteration and the
  worst routed setup and hold slack per corner and clock (``syn/sta_final.tcl``). A design
  whose reports are missing or cannot be parsed gives a "not run" line (a layout: the last
  flow stage whose log exists, where it stopped) and a non-zero exit.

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

``syn/sta_final.tcl``
  Routed timing of a laid-out unit (``make pnr-unit-<unit>``, after the flow's final
  report), through the flow's ``run`` target: the final database with propagated clocks and
  the parasitics the final report extracted (``6_final.spef``), the reports of
  ``sta_reports.tcl`` per clock at WC and BC, with recovery and removal from the buffered
  reset nets timed as well (path group ``asynchronous``). The flow's own final report gives
  only the one worst path over both corners.

``syn/codec_blackbox.tcl``
  The flow's ``SYNTH_CANONICALIZE_TCL`` for the codec's own logic: after elaboration each
  instance of ``idn_bch_encsyn``, ``idn_kes_ibm``, ``idn_chien`` and ``idn_corr`` becomes a
  black box with its ports (``read_slang`` cannot black-box modules with type parameters)
  with a zero size for the flow's choice of the hierarchy to keep.

Targets
-------

``make synth``
  The datacenter configuration unit by unit from one config and one SDC: every unit of
  ``SYN_DC_UNITS`` once (``make synth-unit-<unit>``: synthesis, the memory check of
  ``syn/ram_check.py``, then post-synthesis timing; each prints cells, area and the worst
  slack per clock and corner with its start and end point, and fails on a negative setup
  slack at WC or BC; see "Gating"), then ``make syn-dc-table``. ``SYN_DC_UNITS`` gives
  each unit's instances in the datacenter top: front end, die scheduler, DMA with its AXI
  bridge, buffer manager, register file with its APB bridge and the codec's own logic once;
  channel sequencer and PHY adapter 8; encoder and syndrome unit 4 (one per lane), solver 4,
  Chien engine 4, correction unit 1; XOR unit 0 (not yet in the top). The sum leaves out
  the top level's own cells (reset synchronizers, interrupt registers and synchronizers,
  about 3,100 cells in boot). ``make -k synth`` runs every unit even when one fails.
  ``make synth-top`` synthesizes the whole datacenter top; it is not run here (see below).

``make synth-units``
  The codec of ``make synth`` alone: its own logic (``codec``) and its four datapath units
  (``bch_encsyn``, ``kes_ibm``, ``chien``, ``corr``), then ``make syn-codec-gates``.

``make syn-codec-gates``
  The figure ``codec_nand2_gates_per_gbps``: the area of the whole ``idn_codec`` of the
  datacenter top (each unit's area from its ``synth_stat.txt`` times its instances there:
  the codec's own logic once, with the lane controllers, receive stream units, encode
  writer, the solver and Chien pools with their skid registers and the response unit; four
  encoder and syndrome units, four solvers, four Chien engines, one correction unit) in
  NAND2xp33 equivalents (0.05832 um^2), over the corrected data rate at the core clock
  (``codec_t40_bytes_per_cycle`` of ``make codec-datacenter-throughput`` times 8 bits times
  0.4 GHz). It also prints the four datapath units alone, the count the figure had before
  the codec's own logic was added. It fails when a report or the throughput figure is
  missing.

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
  ``PNR_UNITS`` lists the units. Each unit fails on a router violation or a negative setup
  or hold slack in the final report (worst of WC and BC); after the final report each unit
  is timed again per corner and clock (``syn/sta_final.tcl``, ``idn_sta_final.log``). Then
  the release check, ``make pnr-release``.

``make pnr-release``
  The release check of ``make pnr``, on the layouts under ``build/syn/pnr``. The parts of
  the boot top are the units of ``SYN_DC_UNITS`` with instances there and ``top``, the top
  level's own cells. A part in ``PNR_UNITS`` must have its layout's reports and pass the
  unit check; any other part is printed as ``NOT LAID OUT`` with its reason
  (``PNR_WHY_<part>``). The check passes only when every part is laid out and passes, so
  it cannot pass on this flow: two parts are not laid out.

  * ``codec``: the codec's own logic (lane controllers, receive-stream units, encode
    writer, solver and Chien pools, response unit; about 25,000 cells in boot, from the
    boot top's 74,221-cell ``idn_codec`` less its datapath units). In its unit flow the
    datapath units are black boxes, which have no LEF view, so the layout cannot link it;
    laying it out needs the abstracts (the flow's ``generate_abstract``) of the laid-out
    datapath units, which are not built.
  * ``top``: the top level's own cells (reset synchronizers, interrupt registers and
    synchronizers, the register and buffer-port glue; 3,178 cells in the boot top's
    synthesis). They sit in ``idn_top`` itself, in no module of their own, so no unit
    wrapper can hold them apart from the units.

  ``make pnr-top`` runs the whole boot top, every part at once, and its check stands
  alone. Both run outside CI.

Gating
  The synthesis targets (``make synth-unit-<unit>``, ``synth-top``, ``synth-boot``,
  ``syn-dc-table``) fail on a negative setup slack at WC or at BC, register to register
  included, and print the hold figures as "pre-CTS hold" without failing on them. Hold
  before the clock tree is not a sign-off figure: the clocks are ideal, and with the ports'
  minimum delay of 0 an input that reaches a flop or macro data pin through few cells fails
  hold by up to the pin's hold time plus the 20 ps uncertainty (every unit does, by up to
  -34.7 ps into flops and -62.8 ps into macro data pins in the runs below), as do registers
  into macro data pins whose hold time is longer than a flop's clock-to-output delay. The
  flow's hold repair after the clock tree adds that delay, and the layout targets
  (``pnr-unit-<unit>``, ``pnr-top``, ``pnr-check``, ``pnr-release``) fail on any negative
  setup or hold slack after routing. Nothing is dropped: a synthesis target still fails
  when a report is missing, when a corner has no setup or no hold path, or on a slack line
  it cannot parse.

Results
-------

Measured on this machine (8 cores, 24 GiB, shared with other jobs; the load average stayed
between 19 and 24 during these runs, so the wall times below are two to three times those
of an idle machine) with ``NUM_CORES`` 2, at most two flow runs at once, the large ones
each holding one of the machine's slots for large builds. Slack in picoseconds (core period
2,500 ps, host period 2,000 ps); paths from an input or to an output include the port
delays of ``syn/idn.sdc``. "Levels" counts the cells of the data path after its start
point.

With the constraints as they now are
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every figure of this chapter outside this section and the next ("Layout with the constraints
as they now are") was measured with the earlier form of ``syn/idn.sdc``: port minimum delay
equal to the maximum (30 % of the period), no driving cell or load on the ports, paths into
a synchronizer bounded by the capturing period (2,500 ps from host to core), and ``rb_n_i``
a false path on every one-clock wrapper that has it (the channel sequencer's too). The four
units below were run again with the constraints described under "Files", on this tree's RTL
(the tree of this chapter's "This tree" section with the merges since), datacenter
configuration, each by its own make target with ``SYN_CORES`` 3, one flow run at a time
holding one of the machine's slots for large builds (load average 8 to 20 on the 8 cores).
Ideal clocks, no wire parasitics; hold at WC and BC.

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps              worst path (start -> end)
=============== ======= ======= ===================== ==========================================
dma             63,205  12,595  +407.6 WC core        ``wr_req_i[606]`` -> ``wr_req_ready_o``
                                +617.4 WC host        ``m_axi_rsp_i[532]`` ->
                                                      ``u_axi_cdc/u_w_fifo.rptr_bin_q[1]``
                                +1,721.9 WC crossing  an AR FIFO entry -> its read register
                                +1,831.8 into a       the AR FIFO's read pointer (host) ->
                                synchronizer          ``u_ar_fifo.u_rptr_sync`` (core)
                                -44.9 BC hold core    ``bufr_rsp_i[396]`` -> a
                                                      ``fakeregfile_32x46`` of the W FIFO
                                -62.8 BC hold host    ``m_axi_rsp_i[1]`` -> a
                                                      ``fakeregfile_32x46`` of the R FIFO
chan_seq        42,362  5,124   +101.2 WC             ``regs_i[1506]`` ->
                                                      ``gen_die[1].u_ctx/u_flow/u_jobs.bp_o[1]``
                                                      (36 cells)
                                +385.2 WC r2r         ``gen_die[2].u_ctx/u_phase/state_q[1]`` ->
                                                      ``u_pop_reg.out_data_o[57]``
                                +204.3 WC from        ``rb_n_i[1]`` -> the same ``bp_o[1]``
                                ``rb_n_i``
                                -34.7 WC hold         ``prog_pend_i[0]`` ->
                                                      ``gen_die[0].u_ctx/u_flow/u_chain.prog_pend_q``
regfile         16,766  2,236   +922.6 WC core        ``abort_late_i`` ->
                                                      ``u_regfile/u_stats/stat_abort_late_o[10]``
                                +579.1 WC host        ``s_apb_req_i[38]`` -> ``s_apb_rsp_o[0]``
                                +1,258.9 WC crossing  a handshake payload -> ``s_apb_rsp_o[0]``
                                +1,830.6 into a       ``u_apb_cdc.u_req_sync.u_ack_sync``
                                synchronizer
                                -32.5 WC hold core    ``die_offline_i[10]`` ->
                                                      ``u_regfile/u_irq/die_offline_q[10]``
                                -1.3 BC hold host     ``s_apb_req_i[0]`` -> the request payload
phy_adapter     63,838  8,710   +297.3 WC             ``u_tx/rx_op_o[107]`` -> ``pop_ready_o`` (30
                                                      cells, register to port)
                                +766.3 WC r2r         into ``u_guard/obytes_q``
                                +1,001.3 BC
                                -34.7 WC hold         ``regs_i[1578]`` -> ``u_tx/u_timing/tim_q[0]``
=============== ======= ======= ===================== ==========================================

Targets: ``make synth-unit-dma``, ``make synth-unit-regfile``, ``make
synth-unit-phy_adapter`` and ``make synth-unit-chan_seq`` (the sequencer first with the
memory limit raised on the command line, ``SYNTH_MEMORY_MAX_BITS=32768``; then by the
target as it now is, with the same figures, see below). "crossing" is the worst path of
the crossing exceptions (OpenSTA's group ``path delay``), "into a synchronizer" the worst
of those bounded by 2,000 ps (read from the same netlist in OpenSTA with the same libraries
and SDC), "r2r" register to register.

The PHY adapter row is the RTL in which the flush reaches the adapter's units one cycle
after ``flush_i`` (below); on the RTL before it the unit failed WC setup by -38.0 ps
(63,005 cells, 8,595 um^2, +727.0 ps register to register). All four have negative hold
before the clock
tree (pre-CTS hold, below), which the synthesis targets print without failing on it (see
"Gating" under "Targets").

The same netlists timed with the earlier constraints (OpenSTA on the flow's
``1_2_yosys.v`` with ``syn/sta_netlist.tcl``, the libraries of the flow and the earlier
``idn.sdc``; synthesis does not read the SDC, so the netlist is the one above, and the
new constraints give the figures of the table there too): DMA +444.8 ps core and +638.8 ps
host, BC hold -21.9 ps (the reorder buffer's macro); register file +943.6 core and +605.1
host, hold met; channel sequencer +128.2 (``regs_i[2074]`` into the same ``bp_o[1]``),
hold met; PHY adapter -10.8 on the same ``flush_i`` -> ``pop_ready_o`` path, hold met.
The port drive and load cost the port-bounded paths 21 to 37 ps (DMA 37.2 core and 21.4
host, register file 21.0 and 26.0, sequencer 27.0, PHY adapter 27.2); register to
register nothing changes. The PHY adapter failed on the RTL before the flush was taken a
cycle later with either constraints.

* Into the synchronizers, with the 2,000 ps bound, every path meets by more than
  1,800 ps (the DMA's Gray pointers and handshake counts, host to core and core to host,
  and the register file's handshake levels): the bound costs no timing.
* The channel sequencer's ``rb_n_i`` is now timed: +204.3 ps WC from ``rb_n_i[1]``
  through the poll and flow logic into the job register's ``bp_o[1]`` (36 cells), and at
  BC hold -0.1 ps into ``gen_die[0].u_ctx/u_poll/rb_low_q`` (one cell after the port).
* The channel sequencer's constant tables (``idn_seq_op_enc``, the column and
  scrambler-state tables indexed by t and sector, 2,048 x 16, 2,048 x 12 and 128 x 5 bits)
  are inferred as ROMs, which the flow's memory check counts as memories; with the default
  limit of 4,096 bits it stopped ``make synth-unit-chan_seq``, and so ``make synth``. The
  unit's limit is now its largest table (``IDN_ROM_MAX_BITS``, see ``syn/flow_common.mk``
  under "Files"), and ``make synth-unit-chan_seq`` runs to the end: 42,362 cells,
  5,124 um^2, WC setup +101.2 ps (``regs_i[1506]`` -> ``gen_die[1].u_ctx/u_flow/u_jobs.bp_o[1]``),
  BC setup +667.1 (``op_i[60]`` -> ``op_ready_o``), register to register +385.2, pre-CTS
  hold -34.7 at WC and -28.6 at BC (``prog_pend_i[0]`` ->
  ``gen_die[0].u_ctx/u_flow/u_chain.prog_pend_q``); the target passes (3 minutes 55 s, of
  which Yosys 2 minutes 31 s at 0.2 GB). Its memory check (``syn/ram_check.py``) lists the
  three ROMs and no RAM. The figures are those of the run with the limit raised on the
  command line. The boot tables (512 rows, 8,192 bits at 16 bits wide) have the boot limit
  of 8,192; ``make synth-boot`` and ``make pnr-unit-chan_seq`` were not run with it.
* ``idn_phy_adapter`` failed setup by -38.0 ps at WC on the RTL before the flush was
  taken a cycle later, the path the earlier runs showed at -27.8 and -1.6 ps: ``flush_i`` enters the guard's ``flushing_o = flush_i || (state_q !=
  FL_RUN)`` (``rtl/phy/idn_phy_guard.sv`` line 311), kills the receive side's event, which
  ends in the transmit side's ``op_done = evt_ack_i`` in ``ST_EVT`` through the adapter's
  ``tx_evt_ack`` (``rtl/phy/idn_phy_adapter.sv`` line 309) and reaches ``op_ready_o =
  flush_i || op_free`` (``rtl/phy/idn_phy_tx.sv`` lines 201-202): a port-to-port path of
  23 cells inside the 875 ps the two 750 ps port delays and the 125 ps uncertainty leave;
  its last cell now drives the 3.898 fF port load. Register to register the unit meets
  with +727.0. The RTL now takes the flush from the guard's state register
  (``flushing_o = (state_q != FL_RUN)``, one cycle after ``flush_i``; the adapter is
  already stopped by its time-out in that cycle, doc/units/phy_adapter.rst, "Flush"):
  ``make synth-unit-phy_adapter`` then gives 63,838 cells, 8,709.6 um^2, WC setup
  +297.3 ps (``u_tx/rx_op_o[107]`` through the PHY-cycle timing rules and ``op_done`` to
  ``pop_ready_o``, 30 cells), register to register +766.3, BC setup +1,001.3, pre-CTS hold
  -34.7 WC and -28.6 BC (``regs_i[1578]`` -> ``u_tx/u_timing/tim_q[0]``); an OpenSTA
  search of that netlist finds no path from an input port to an output port.
* Hold before the clock tree fails on paths from input ports, now that their minimum
  delay is 0: into flop data pins by up to -34.7 ps (WC; the flop's hold time and the
  20 ps uncertainty against a port reached through one or two cells; at BC the DMA 864
  endpoints, the sequencer 231, the register file 175, the PHY adapter 348) and into
  register-file macro data pins by up to -62.8 ps (the DMA's FIFO macros, 1,034 endpoints
  at BC). As in the earlier runs it also fails from registers into macro data pins (the
  DMA's reorder buffer, -21.6 ps at BC, 514 endpoints); no other hold path fails. Hold at
  macro pins, and now at ports, is left to the flow's hold repair after the clock tree,
  which adds the delay (``make pnr``); these units were not laid out here.

Wall time and peak memory (``/usr/bin/time -v``): dma 4:28 (0.6 GB), regfile 3:32
(0.4 GB), phy_adapter 3:58 (0.6 GB), chan_seq 4:43 (0.5 GB; the run that stopped at the
memory check took 0:57).

Then the datacenter channel sequencer and encoder and syndrome unit were run with the memory
limit per design and the setup gating of "Targets" as they now are, each by its own ``make
synth-unit-<unit>`` with ``SYN_CORES`` 3 under a 40-minute limit, one flow run at a time
holding one of the machine's slots for large builds (load average 7 to 20 on the 8 cores).
Ideal clocks, no wire parasitics; "pre-CTS hold" is hold before the clock tree, printed and
not gated on; "levels" counts the cells of the data path after its start point.

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps              worst path (start -> end, levels)
=============== ======= ======= ===================== ==========================================
chan_seq        42,362  5,124   +101.2 WC setup       ``regs_i[1506]`` ->
                                                      ``gen_die[1].u_ctx/u_flow/u_jobs.bp_o[1]``
                                +667.1 BC setup       ``op_i[60]`` -> ``op_ready_o``
                                +385.2 WC r2r         ``gen_die[2].u_ctx/u_phase/state_q[1]`` ->
                                                      ``u_pop_reg.out_data_o[57]``
                                -34.7 WC pre-CTS hold ``prog_pend_i[0]`` ->
                                                      ``gen_die[0].u_ctx/u_flow/u_chain.prog_pend_q``
                                -28.6 BC pre-CTS hold the same path
bch_encsyn      103,499 16,163  +540.9 WC setup       ``syn_ready_i`` -> ``rx_ready_o[1]``, 9
                                +714.8 BC setup       the same path
                                +900.4 WC r2r         ``gen_enc_blk[1].st_q[116]`` ->
                                                      ``gen_enc_blk[3].st_q[117]``, 28
                                +5.4 WC pre-CTS hold  ``rx_first_i[1]`` -> ``rx_first_q``
                                -9.5 BC pre-CTS hold  the same path
=============== ======= ======= ===================== ==========================================

Targets: ``make synth-unit-chan_seq`` and ``make synth-unit-bch_encsyn``. The channel
sequencer and the encoder and syndrome unit pass their targets: setup met at both corners,
register to register met, every report present and parsed; their negative pre-CTS hold is
from input ports into flops (the sequencer's ``prog_pend_i[0]`` straight into a flop's D
pin, arriving at 0.8 ps against 9.4 ps of hold time and the 20 ps uncertainty; the encoder's
``rx_first_i[1]`` through one cell). The memory check lists the sequencer's three ROMs and
no RAM, and the encoder's three small arrays (1 x 2,002, 1 x 192 and 2 x 7 bits, all RAMs
under 4,096 bits). Wall time and peak memory: chan_seq 3:55 (from the log times; Yosys 2:31
at 0.2 GB), bch_encsyn 18:28 (``/usr/bin/time -v``, 2.3 GB; Yosys 16:50). The encoder's
register-to-register slack (+900.4 at 28 levels) is that of its RTL on this tree, after the
pipelining of its parity step (+334.8 on the tree before it, below).

Then the solver, the Chien engine and the front end were run with the constraints as they
now are, the solver first, each by its own make target with ``SYN_CORES`` 3 under a
60-minute limit, one flow run at a time holding one of the machine's slots for large builds
(load average 11 to 15 on the 8 cores). All three ran to the end. Ideal clocks, no wire
parasitics; "levels" counts the cells of the data path after its start point:

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps              worst path (start -> end, levels)
=============== ======= ======= ===================== ==========================================
kes_ibm         125,456 15,657  +1,279.7 WC setup     ``out_ready_i`` -> ``out_o[760]``, 8
                                +1,460.2 BC setup     the same path
                                +1,356.8 WC r2r       ``state_q[2]`` -> ``delta_q[12]``, 19
                                -4.5 WC pre-CTS hold  ``load_syn_i[2002]`` -> ``syn_win_q[0]``
                                -13.0 BC pre-CTS hold ``load_syn_i[2017]`` -> ``t_q[0]``
chien           156,847 24,585  +1,052.2 WC setup     ``u_root_fifo.rd_ptr_q[0]`` ->
                                                      ``root_cnt_q[6]``, 24 (register to
                                                      register)
                                +1,459.9 BC setup     ``load_i`` -> ``stage_d_q[1002]``, 7
                                +17.5 WC pre-CTS hold ``out_ready_i`` -> ``out_valid_o``
                                -3.7 BC pre-CTS hold  the same path
frontend        260,210 46,075  +128.8 WC setup       ``regs_i[1297]`` ->
                                                      ``u_fetch/u_take_drr/allow_q[29]``
                                +138.2 WC r2r         ``u_tagtab/upd_evt_o[47]`` ->
                                                      ``u_flow/u_actq/u_cpl_q.mem_q[0][107]``
                                +669.5 BC setup       ``dma_cpl_rsp_i[5]`` -> ``status_o[4]``,
                                                      10
                                -53.1 WC pre-CTS hold ``dma_rd_rsp_i[12]`` -> a
                                                      ``fakeregfile_64x64`` of
                                                      ``u_fetch/u_stage_ram``
                                -61.7 BC pre-CTS hold the same path
=============== ======= ======= ===================== ==========================================

Targets: ``make synth-unit-kes_ibm``, ``make synth-unit-chien`` and ``make
synth-unit-frontend``. The solver and the Chien engine pass their targets: setup met at
both corners, every report present and parsed. Their cells and area are the same as with
the earlier constraints (synthesis does not read the SDC); the solver's WC setup path is
the same port path as then (+1,288.0 with the earlier constraints; the port drive and load
cost it 8.3 ps), the Chien engine's the same register-to-register path (+1,052.2 then too).
Their negative pre-CTS hold is from input ports through one or two cells into flops. The
front end passes its target: WC setup +128.8 ps, total negative slack 0, BC setup +669.5.
The late-abort filter (``idn_fe_late``) takes the flow's completion event through a
register before its per-tag queued bits (doc/units/frontend.rst, "Late aborts"): the path
from the tag table's static word (register-file macro, column select, the SECDED decoder
``u_static_dec``, ``upd_ecc_o``), through the flow's completion decision (``decide``,
``push_cpl``, ``upd_release_o``) ends at that register with +284.3 ps, and every
``queued_q`` bit has +605.0 ps (an OpenSTA report of the target's netlist at WC, outside
the target); the worst path through ``u_static_dec`` ends in the flow's completion queue
with +144.4. Its pre-CTS hold is from the DMA read
response port straight into the write data pin of the fetch stage's register-file macro (no
cell between; the macro's hold time is 50 ps), the kind that the flow's hold repair after
the clock tree fixes. The memory check finds no inferred RAM over 4,096 bits in any of the
three. The front end's area is ``synth_stat.txt``'s (46,075 um^2, 45 macros).

Wall time of each target (from the log times) and Yosys' own time and peak memory: kes_ibm
about 7 minutes (Yosys 6:19, 0.46 GB; ABC 327 s), chien about 18 minutes (Yosys 16:47,
1.37 GB; ABC 874 s on the engine's network of 154,189 nodes), frontend about 16 minutes
(Yosys 14:04, 0.87 GB; ABC 669 s). In the front end's run ABC spent 327 s on the
block-order unit ``idn_fe_order``, 60 s on ``idn_fe_rstord`` and under 50 s on every other
module. ``idn_fe_order`` reaches ABC as a network of 62,510 nodes (11,693 inputs, 11,130
outputs), up to 262 levels deep: its AND-OR selects are written as loops that OR one term
per tag into the result, and they reach ABC as linear chains of OR gates, 255 long for the
picked command's die (``pick_die``, over the 256 tags) and about 128 long for each bit of
the tag found and the tag picked (``hit_tag``, ``pick_tag``); 5,133 of the outputs (next
states of its registers) lie 100 to 200 levels deep. ABC's time per node was about
the same as on the Chien engine (5.2 ms against 5.7 ms): the unit is large, not a
pathological case for the mapper. The earlier front-end run that stayed 81 minutes in
ABC's mapping of ``idn_fe_order`` (on the merged tree, below) did not recur.

Then the die scheduler and the channel sequencer, both changed on this tree (the scheduler
pairs two-plane programs and erases only while their opcodes and Read Status Enhanced
(78h) are valid, and both use Change Read Column Enhanced (06h) only while its
opcode-table entry is valid), the buffer manager, the correction unit, the codec's own
logic and the XOR unit were run with the constraints as they now are, in that order, on
this tree's RTL, each by its own make target with ``SYN_CORES`` 3, one flow run at a time
holding one of the machine's slots for large builds (load average 8 to 14 on the 8 cores).
Ideal clocks, no wire parasitics; "levels" counts the cells of the data path after its
start point:

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps              worst path (start -> end, levels)
=============== ======= ======= ===================== ==========================================
die_sched       273,854 37,300  +113.3 WC setup       ``cmd_i[63]`` -> ``cmd_ready_o``, 4
                                +533.8 BC setup       the same path
                                +769.1 WC r2r         ``form_ok_q[3]`` ->
                                                      ``gen_die[10].u_dieq/rd_wait_q[13]``, 12
                                -34.7 WC pre-CTS hold ``prog_pend_i[0]`` -> ``fe_pend_q[0]``, 0
                                -28.6 BC pre-CTS hold the same path
chan_seq        40,579  4,929   +203.1 WC setup       ``regs_i[2074]`` ->
                                                      ``gen_die[0].u_ctx/u_flow/u_jobs.bp_o[0]``,
                                                      32
                                +651.8 BC setup       ``op_i[60]`` -> ``op_ready_o``, 11
                                +459.4 WC r2r         ``gen_die[2].u_ctx/u_phase/state_q[0]`` ->
                                                      ``u_pop_reg.out_data_o[62]``, 45
                                -34.7 WC pre-CTS hold ``prog_pend_i[0]`` ->
                                                      ``gen_die[0].u_ctx/u_flow/u_chain.prog_pend_q``,
                                                      0
                                -28.6 BC pre-CTS hold the same path
bufmgr          171,563 213,547 +440.6 WC setup       a ``fakeram7_2048x39`` of
                                                      ``gen_bank[3].u_bank`` -> ``rsp_o[3115]``,
                                                      21
                                +672.9 BC setup       ``free_valid_i[0]`` -> ``free_ready_o[7]``,
                                                      9
                                +1,009.4 WC r2r       ``gen_port[11].u_port/fence_q[16]`` ->
                                                      ``gen_port[12].u_port/fence_q[24]``, 24
                                0.0 WC pre-CTS hold   ``alloc_two_i[7]`` -> ``u_credit/cur_two_q``,
                                                      1
                                -21.3 BC pre-CTS hold ``gen_bank[0].u_bank/acc_req_q[5]`` -> a
                                                      ``fakeram7_2048x39`` of that bank, 0
corr            87,993  15,012  +436.8 WC setup       ``fin_clear_ctx[1]`` -> ``cs_ready_o``, 25
                                +693.5 BC setup       ``cs_i[90]`` -> ``cs_ready_o``, 9
                                +720.1 WC r2r         ``fin_clear_ctx[1]`` ->
                                                      ``u_chk_ram.u_ram/rd_data_o[19]``, 34
                                -6.4 WC pre-CTS hold  ``rsp_ready_i`` ->
                                                      ``u_rmw/u_rsp_arb.u_arb.mask_q[0]``, 1
                                -14.8 BC pre-CTS hold the same path
codec           190,024 27,975  +71.3 WC setup        ``rx_flush_i[1]`` -> ``dec_job_ready_o[5]``,
                                                      19
                                +491.6 BC setup       the same path
                                +806.4 WC r2r         ``u_ctx/free_q[4]`` ->
                                                      ``u_dec/u_syn_reg/out_data_o[1400]``, 34
                                -26.3 WC pre-CTS hold ``rx_flush_i[0]`` -> ``rx_flush_ack_o[7]``, 0
                                -24.4 BC pre-CTS hold the same path
xor             59,908  33,183  +855.8 WC setup       ``cmd_i[50]`` -> ``u_ctrl/st_pages_q[3]``, 16
                                +1,254.1 BC setup     ``cmd_i[50]`` ->
                                                      ``u_ctrl/u_job_fifo.mem_q[0][46]``, 16
                                +1,479.3 WC r2r       ``u_meta/init_q`` ->
                                                      ``u_ctrl/u_job_fifo.mem_q[0][5]``, 16
                                -3.5 WC pre-CTS hold  ``cmd_i[2]`` -> ``u_ctrl/u_rbctx/count_q[1]``,
                                                      1
                                -21.4 BC pre-CTS hold ``u_meta/s2_value_q[95]`` -> a
                                                      ``fakeregfile_64x64`` of ``u_meta``, 0
=============== ======= ======= ===================== ==========================================

Targets: ``make synth-unit-die_sched``, ``make synth-unit-chan_seq``, ``make
synth-unit-bufmgr``, ``make synth-unit-corr``, ``make synth-unit-codec`` and ``make
synth-unit-xor``. All six pass their targets: setup met at WC and BC, register to register
included, every report present and parsed; their negative pre-CTS hold is printed and does
not gate (see "Gating" under "Targets"). The memory check finds no inferred RAM over 4,096
bits in any of them (the sequencer's three constant tables are listed as ROMs, as above).
Cells and area are those of ``synth_stat.txt``; "earlier constraints" below means the
figures under "This tree".

* Die scheduler: its worst WC path is the port path of the earlier runs (``cmd_i[54]`` ->
  ``cmd_ready_o``, +484.9 with the earlier constraints on the RTL before the opcode
  checks), now through 4 cells, of which the input itself takes 440.7 ps: ``cmd_i[63]``
  drives 258 pins from the port's ``BUFx2_ASAP7_75t_R``, a net that is not buffered before
  placement. Register to register it meets with +769.1: the two-plane read enable
  ``form_ok_q[3]`` (``rd_two``) goes through one ``INVx1`` at a fanout of 195 (673.7 ps)
  into every die queue, again a net that placement buffers. The unit is 8,156 cells
  larger than the 265,698 of the RTL before the opcode checks.
* Channel sequencer: the rows above with 42,362 cells and +101.2 ps WC are of its RTL
  before the opcode check of Change Read Column Enhanced; on this tree the worst WC path is
  the same kind, a register field into the job register's backpressure flag (``bp_o[0]``,
  32 cells), with +203.1, and the unit is 1,783 cells smaller. From ``rb_n_i`` (read
  from the same netlist in OpenSTA with the flow's libraries and ``idn.sdc``,
  ``report_checks -from rb_n_i*``): +325.7 WC, ``rb_n_i[0]`` into the same ``bp_o[0]``
  (29 cells), and BC pre-CTS hold -1.7 into ``gen_die[0].u_ctx/u_susp.sent_q``.
* Buffer manager: its worst WC path is the earlier kind, a bank macro's read data through
  the response select to a response port bit; its WC pre-CTS hold is printed as 0.0 and
  reported as violated by OpenSTA (below zero by less than the 0.05 ps printed): the port
  ``alloc_two_i[7]`` through one ``AO211x2`` arrives with the flop's hold time and the
  20 ps uncertainty exactly. Its BC hold is the register-to-macro kind of the earlier runs
  (-21.3, as then).
* Correction unit: the worst WC path is the one of the earlier runs (``fin_clear_ctx`` ->
  ``cs_ready_o``, +503.9 with the earlier constraints); its pre-CTS hold is from the
  response ready port through one cell into its arbiter's mask flop.
* Codec's own logic (timed on the flow's netlist, ``syn/sta_netlist.tcl``; paths into and
  out of its black boxes are not timed): the worst WC path is a port path of 19 cells, a
  lane's receive flush ``rx_flush_i[1]`` through the raw-stream arbiter ``u_raw_arb`` to
  a decode job's ready, +71.3 inside the 875 ps that the two port delays and the
  uncertainty leave (+132.5 with the earlier constraints, from ``dec_job_valid_i[0]``, 18
  levels). Its pre-CTS hold is the flush port straight into a
  flush acknowledge flop.
* XOR unit (not in the top): the same cells and area as the earlier run; the worst WC path
  is a port path, ``cmd_i[50]`` into the control's page count (+880.2 with the earlier
  constraints, into the immediate response queue); the BC hold into the address-record
  macro's data pin is the -21.4 of then.

After these six, the register file, the PHY adapter, the DMA and the encoder and syndrome
unit were run on this tree the same way (``make synth-unit-regfile``, ``make
synth-unit-phy_adapter``, ``make synth-unit-dma``, ``make synth-unit-bch_encsyn``): each
passes and gives the cells, area and every slack of its row in the first two tables of
this section (the DMA's WC pre-CTS hold, not in its row, is -14.5 core and -54.9 host, on
the paths of its BC rows).

``make syn-dc-table``, run in this build with the solver's, the Chien engine's and the
front end's reports of their runs above copied in (the same RTL: no file of the three
changed since), finds every unit's reports, sums the datacenter top over the instances of
``SYN_DC_UNITS`` to 3,442,159 cells and 689,469 um^2 (the top level's own cells left out)
and passes: no negative setup slack at WC or BC in any unit.

Wall time of each target (from the log times) and Yosys' own time and peak memory:
die_sched 15:00 (Yosys 13:27, 1.56 GB; ABC 536 s), chan_seq 2:19 (1:44, 0.23 GB), bufmgr
7:15 (5:24, 0.56 GB), corr 2:19 (1:46, 0.25 GB), codec 8:03 (5:03, 0.71 GB, and 2:08 at
0.83 GB before it in the flow's canonicalize step), xor 1:51 (1:17, 0.23 GB), regfile 0:54,
phy_adapter 1:40, dma 2:22, bch_encsyn 9:51 (8:57, 2.30 GB).

Then the four units whose RTL changed with the read's NAND completion saying whether its
array read reached the die (``nand_done_t.read_sent``, one more bit in the completions the
die scheduler queues and the front end takes; three flags per die context in the channel
sequencer) and the PHY adapter's time-out event saying whether read bytes were owed
(``PEV_DATA_BYTES_OWED``) were run again with the constraints as they now are, each by its
own make target (``make synth-unit-frontend``, ``-die_sched``, ``-chan_seq``,
``-phy_adapter``, ``SYN_CORES`` 2, one flow run per slot for large builds). Each passes;
these rows replace the four units' rows above:

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps              worst path (start -> end)
=============== ======= ======= ===================== ==========================================
frontend        259,268 46,069  +128.8 WC setup       ``regs_i[1297]`` ->
                                                      ``u_fetch/u_take_drr/allow_q[29]``
                                +259.7 WC r2r         ``u_tagtab/upd_evt_o[48]`` ->
                                                      ``u_flow/u_actq/u_cpl_q.mem_q[0][72]``
                                +669.5 BC setup       ``dma_cpl_rsp_i[5]`` -> ``status_o[4]``
                                -53.1 WC pre-CTS hold ``dma_rd_rsp_i[12]`` -> a
                                                      ``fakeregfile_64x64`` of
                                                      ``u_fetch/u_stage_ram``
                                -61.7 BC pre-CTS hold the same path
die_sched       273,811 37,283  +124.0 WC setup       ``cmd_i[66]`` -> ``cmd_ready_o``
                                +532.7 BC setup       the same path
                                +769.1 WC r2r         ``form_ok_q[3]`` ->
                                                      ``gen_die[10].u_dieq/rd_wait_q[13]``
                                -34.7 WC pre-CTS hold ``prog_pend_i[0]`` -> ``fe_pend_q[0]``
                                -28.6 BC pre-CTS hold the same path
chan_seq        41,152  5,026   +244.2 WC setup       ``regs_i[1506]`` ->
                                                      ``gen_die[2].u_ctx/u_flow/u_chain.wait_q[11]``
                                                      (34 cells, through the busy-wait unit)
                                +651.9 BC setup       ``op_i[60]`` -> ``op_ready_o``
                                +347.4 WC r2r         ``gen_die[1].u_ctx/u_phase/state_q[1]`` ->
                                                      ``u_pop_reg.out_data_o[66]``
                                +323.9 WC from        ``rb_n_i[2]`` -> the same ``wait_q[11]``
                                ``rb_n_i``
                                -34.7 WC pre-CTS hold ``prog_pend_i[0]`` ->
                                                      ``gen_die[0].u_ctx/u_flow/u_chain.prog_pend_q``
                                -28.6 BC pre-CTS hold the same path
phy_adapter     63,815  8,707   +297.3 WC setup       ``u_tx/rx_op_o[107]`` -> ``pop_ready_o``
                                +726.0 WC r2r         ``u_tx/rx_op_o[107]`` ->
                                                      ``u_guard/obytes_q[10]``
                                +1,001.3 BC setup     the WC setup path
                                -34.7 WC pre-CTS hold ``regs_i[1578]`` -> ``u_tx/u_timing/tim_q[0]``
                                -28.6 BC pre-CTS hold the same path
=============== ======= ======= ===================== ==========================================

The ``rb_n_i`` row is an OpenSTA report of the target's netlist with the flow's libraries
and ``idn.sdc`` (``report_checks -from rb_n_i*`` at WC and BC, outside the target); its BC
hold before the clock tree is printed as 0.0 and reported violated (below zero by less than
the 0.05 ps printed) into ``gen_die[1].u_ctx/u_poll/rb_low_q``. ``make syn-dc-table`` was
not run on this tree: its build folder holds these four units' reports only. With these
four rows in place of their predecessors, the sum over the instances of ``SYN_DC_UNITS``
is 3,445,574 cells (3,415 more than the 3,442,159 that ``make syn-dc-table`` gave above)
and about 690,200 um^2, by addition of the rows, not by the target.

Layout with the constraints as they now are
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The boot units of ``make pnr`` in its order (smallest first), each by its own ``make
pnr-unit-<unit>`` with ``SYN_CORES`` 3, one layout at a time holding one of the machine's
slots for large builds (load average 8 to 16 on the 8 cores), on this tree's RTL with the
constraints described under "Files". Slack after routing from ``syn/sta_final.tcl``
(``idn_sta_final.log``: the final database with propagated clocks and the routed parasitics,
per clock at WC and BC; the same figures as ``make syn-results`` prints); recovery and
removal are the setup and hold checks from ``rst_ni`` at the flops' reset pins (path group
``asynchronous``); "r2r" is register to register at WC. Router violations are those of the
last detailed-routing iteration (``5_2_route.log``), cells and area those of synthesis
(``synth_stat.txt``), final instances and utilization those of the final report (tap, tie,
fill and the flow's buffers included).

=============== ======= ======= ===================== ==========================================
unit            cells   um^2    slack ps (routed)     worst path (start -> end)
=============== ======= ======= ===================== ==========================================
bch_encsyn      5,298   850.3   +247.7 WC setup       ``syn_ready_i`` -> ``rx_ready_o[1]``
                                +593.0 BC setup       the same path
                                +1,449.0 WC r2r       ``rx_step_q`` -> ``rx_word_q[0][4]``
                                +69.9 WC hold         ``u_rx_arb.mask_q[0]`` -> itself
                                +18.4 BC hold         ``rx_data_i[3]`` -> ``rx_word_q[0][3]``
                                +1,389.2 / +1,521.3   ``rst_ni`` -> ``u_rx_arb.mask_q[0]``
                                WC / BC recovery
                                +115.6 / +35.4        ``rst_ni`` -> ``u_sector_fifo.rd_ptr_q``
                                WC / BC removal
chien           6,951   1,076.2 +1,076.4 WC setup     ``out_ready_i`` -> ``root_cnt_q[0]``
                                +1,384.6 BC setup     ``load_i`` -> ``stage_deg_q[2]``
                                +1,098.1 WC r2r       ``u_root_fifo.rd_ptr_q[0]`` ->
                                                      ``root_cnt_q[7]``
                                +67.8 WC hold         ``group_sent_q`` -> itself
                                +17.3 BC hold         ``load_loc_i[8]`` -> ``stage_s0_q[8]``
                                +1,446.3 / +1,551.3   ``rst_ni`` -> ``act_group_q[13]``
                                WC / BC recovery
                                +105.1 / +28.0        ``rst_ni`` -> ``root_valid_q``
                                WC / BC removal
kes_ibm         11,780  1,488.7 +847.3 WC setup       ``load_i`` -> ``syn_win_q[12]``
                                +1,286.0 BC setup     the same path
                                +994.4 WC r2r         ``state_q[2]`` -> ``delta_q[5]``
                                +81.5 WC hold         ``out_o[34]`` -> itself
                                +26.4 BC hold         ``load_syn_i[165]`` -> ``syn_win_q[48]``
                                +1,400.5 / +1,528.5   ``rst_ni`` -> ``state_q[0]``
                                WC / BC recovery
                                +145.5 / +44.9        ``rst_ni`` -> ``state_q[3]``
                                WC / BC removal
bufmgr          10,347  7,726.7 no routed figure      stopped in the clock-tree step (below)
regfile         16,395  2,177.3 no routed figure      stopped in detailed routing (below)
=============== ======= ======= ===================== ==========================================

* ``make pnr-unit-bch_encsyn`` passes: every net routed, 0 router violations (1,003 after
  the first iteration, then 59, 24, 0), no negative slack at WC or BC. 14,767 final
  instances, 920 um^2 of cells, 44 % utilization. The hold repair after the clock tree found
  225 endpoints failing (worst -138.7 ps, removal at ``u_sector_fifo.count_o[0]``; the
  others named in its log are ``rx_word_q``, ``rx_t_q``, the sector FIFO's entries,
  ``u_rx_arb.mask_q`` and an encoder state bit) and inserted 510 hold buffers; the repair
  after global routing found none. The worst routed BC hold of the unit is from an input
  port (+18.4), so hold from the input ports is repaired. 18 minutes end to end (the flow's
  977 s), 2.8 GB peak (detailed routing).
* ``make pnr-unit-chien`` passes: every net routed, 0 router violations (1,258 after the
  first iteration, then 147, 104, 2, 0), no negative slack. 19,742 final instances, 1,177
  um^2, 44 %. The repair after the clock tree: 198 endpoints (worst -130.1 ps, removal at
  ``u_root_fifo.rd_ptr_q[0]``; the others named are the input stage registers
  ``stage_*_q``), 961 hold buffers; none after global routing. The worst routed BC hold is
  again from an input port (+17.3). 24 minutes (the flow's 1,316 s), 3.6 GB peak.
* ``make pnr-unit-kes_ibm`` passes: every net routed, 0 router violations (3,210 after the
  first iteration, then 575, 485, 75, 1, 1, 0), no negative slack. 30,060 final instances,
  1,649 um^2, 45 %. The repair after the clock tree: 455 endpoints (worst -188.5 ps, removal
  at ``state_q[3]``; the others named in its log are ``syn_win_q``, ``ctx_q`` and ``t_q``,
  loaded from ``load_syn_i``), 2,187 hold buffers (+10.7 % of the cell area); none after
  global routing. The worst routed BC hold is from an input port (+26.4). 35 minutes (the
  flow's 1,985 s), 4.5 GB peak.
* ``make pnr-unit-bufmgr`` fails in the clock-tree step (``4_1_cts.log``): after the clock
  tree 1,624 endpoints failed hold (worst -317.8 ps, removal from ``rst_ni`` at bank 0's
  ``acc_valid_q``; total -297,760 ps), and the repair stopped with ``[ERROR RSZ-0060] Max
  buffer count reached`` after 2,652 hold buffers (the default limit of ``repair_timing``,
  ``-max_buffer_percent``, which the flow does not set), with hold still at -248.5 ps into
  ``u_credit.cur_two_q`` (total -181,338 ps): 2,652 buffers gained 69.3 ps on the worst
  path. No layout, no routed figure; 5 minutes, 0.7 GB. Setup after the clock tree was met
  by sizing (15 endpoints into ``rsp_o`` at up to -38.4 ps, +0.1 after).

  The same clock tree built again on the unit's placed database (``3_place.odb``, placement
  parasitics; an analysis run through the flow's ``run`` target, not a make target of the
  project) shows the failing paths. The clock reaches the register sinks 176.8 to 336.2 ps
  after the clock port (its clock-latency report; 159.4 ps of skew; the 18 macro clock pins
  have a tree of their own, 241 um of wire per sink on average), and with the ports' minimum
  delay of 0 an input arrives at the clock port's edge, so each input that reaches a flop
  through one or two cells needs about the whole insertion delay in added cells:
  ``req_i[330]`` -> ``gen_port[4]``'s ``req_q[0][26]`` (through an ``AO21x1``, arriving at
  61.6 ps) -300.2 WC and -217.7 BC, ``alloc_two_i[2]`` -> ``u_credit.cur_two_q`` -275.7 WC
  and -202.6 BC, ``rst_ni`` -> ``acc_valid_q`` -317.5 WC (removal). The request registers of
  the six ports (``req_q[0]``, loaded from ``req_i`` through one cell) are 50 of the 54
  endpoints that the repair's log names. The worst register-to-register hold path ends at a
  ``fakeram7_256x32`` data pin (from ``acc_req_q[6]`` of bank 0, -58.6 BC). The unit's flow
  settings (``syn/config_unit.mk``: utilization 40 %, placement density 0.60, the flow's
  clock-tree defaults) are those of the units that pass; the failure is the constraint's:
  the input minimum of 0 against a propagated clock counts none of the insertion delay that
  the launching register outside would have, on a unit whose port request registers are
  loaded from its inputs through one cell. It stays failing.
* ``make pnr-unit-regfile`` was stopped by hand at 13:09 UTC, 25 minutes in, in detailed
  routing (5,037 violations after the first iteration, 3,689 half-way through the second,
  6.7 GB): no routed figure. Before that the repair after the clock tree (both clocks) found
  1,985 endpoints failing hold (worst -228.4 ps, removal at ``regs_o[1854]``; 193 of the
  213 endpoints its log names are ``u_irq.die_offline_q``, loaded from ``die_offline_i``)
  and cleared them with 1,487 hold buffers (+4.3 % of the cell area, 49 % utilization after
  it); the repair after global routing found no setup or hold violation.

This tree
~~~~~~~~~

Measured on this tree's RTL (the die scheduler and XOR unit as changed below; every other
unit as merged) with ``SYN_CORES`` 3 (the flow's ``NUM_CORES``), one flow run at a time,
each holding one of the machine's slots for large builds; the load average stayed between
27 and 37 on the 8 cores during these runs, so the wall times are several times those of
an idle machine. Each unit ran by its own ``make synth-unit-<unit>`` (the recipes of ``make
synth``), datacenter configuration; ideal clocks, no wire parasitics.

Post-synthesis, datacenter, the units run on this tree (``make synth-unit-<unit>``; levels
count the cells of the data path after its start point):

================ ======= ======= ================ ================================================
unit (inst.)     cells   um^2    slack ps         worst path (start -> end, levels)
================ ======= ======= ================ ================================================
die_sched (1)    265,698 36,744  +484.9 WC        ``cmd_i[54]`` -> ``cmd_ready_o``, 8
                                 +1,121.9 r2r     ``gen_die[13].u_dieq/prop_read_o`` ->
                                                  ``gen_die[13].u_dieq/ent_aged[241]``, 26
                                 +15.2 BC hold    ``gen_chan[0].u_chan/state_q[3]`` ->
                                                  ``gen_chan[0].u_chan/state_q[2]``
regfile (1)      16,766  2,236   +605.1 WC        ``s_apb_req_i[37]`` -> ``s_apb_rsp_o[0]``, 2
                                 +1,539.5 r2r     ``u_regfile/u_stats/stat_abort_late_o[2]`` ->
                                                  ``u_regfile/u_stats/stat_abort_late_o[10]``, 13
                                 +10.8 BC hold    ``u_apb_cdc.u_req_sync.u_req_sync.stage_q[1]``
                                                  -> ``...u_req_sync.q_o``
xor (0)          59,908  33,183  +880.2 WC        ``cmd_i[52]`` ->
                                                  ``u_ctrl/u_imm_fifo.mem_q[2][11]``, 16
                                 +1,489.3 r2r     ``u_meta/init_q`` -> ``u_ctrl/u_job_fifo.mem_q[0][5]``,
                                                  17
                                 -21.4 BC hold    ``u_meta/s2_value_q[95]`` -> a
                                                  ``fakeregfile_64x64`` of ``u_meta``
codec (1)        189,774 27,965  +132.5 WC        ``dec_job_valid_i[0]`` -> ``dec_job_ready_o[7]``,
                                                  18
                                 +887.2 r2r       ``u_ctx/free_q[11]`` ->
                                                  ``u_dec/u_syn_reg/out_data_o[1400]``, 30
                                 +15.6 BC hold    ``u_dec/u_cs_arb.u_arb.mask_q[0]`` (itself)
chan_seq (8)     39,073  4,793   +291.9 WC        ``regs_i[2074]`` ->
                                                  ``gen_die[1].u_ctx/u_flow/u_chain.wait_q[11]``,
                                                  33
                                 +347.2 r2r       ``gen_die[0].u_ctx/u_flow/cur_pre_o`` ->
                                                  ``gen_die[0].u_ctx/u_susp.resume_wait_q[13]``,
                                                  47
                                 +16.5 BC hold    ``gen_die[1].u_ctx/u_poll/tmo_pre_x_q[3]``
                                                  (itself)
phy_adapter (8)  61,947  8,485   +88.8 WC         ``flush_i`` -> ``pop_ready_o``, 18
                                 +581.9 r2r       ``u_tx/rx_op_o[96]`` -> ``u_guard/obytes_q[4]``,
                                                  36
                                 +10.8 BC hold    ``u_rb_sync.stage_q[4]`` -> ``u_rb_sync.q_o[0]``
corr (1)         87,398  14,973  +503.9 WC        ``fin_clear_ctx[0]`` -> ``cs_ready_o``, 23
                                 +832.1 r2r       ``fin_clear_ctx[0]`` ->
                                                  ``u_chk_ram.u_ram/rd_data_o[19]``, 32
                                 -9.5 BC hold     ``dec_pos_q[15]`` -> a ``fakeregfile_128x64``
                                                  of ``u_undo_ram``
bufmgr (1)       169,893 213,231 +234.3 WC        a ``fakeram7_2048x39`` of ``gen_bank[3].u_bank``
                                                  -> ``rsp_o[2565]``, 27
                                 +1,009.4 r2r     ``gen_port[11].u_port/fence_q[16]`` ->
                                                  ``gen_port[12].u_port/fence_q[24]``, 25
                                 -21.3 BC hold    ``gen_bank[0].u_bank/acc_req_q[5]`` -> a
                                                  ``fakeram7_2048x39`` of that bank
================ ======= ======= ================ ================================================

After the last merges (packed pages, host-side AXI timing, fail-stop, ring service, the
encoder's pipeline, these fixes), ``make synth-unit-kes_ibm`` on the merged tree (load about
10): 125,456 cells, 15,657 um^2, WC setup +1,288.0 ps (``out_ready_i`` ->
``u_unit/out_o[760]``), register to register +1,356.8 ps (``state_q[2]`` -> ``delta_q[12]``),
BC hold +17.2 ps. ``make synth-unit-frontend`` and ``make synth-unit-chien`` were started on
the merged tree and stopped unfinished (the front end after 81 minutes in ABC's mapping of
the block-order unit ``idn_fe_order``); both have since run to the end with the
constraints as they now are, as have the solver and the encoder with its pipeline (see
"With the constraints as they now are" above). The sequencer and PHY adapter rows above are
of the tree before the packed pages.

The register file by clock group: ``core_clk`` +943.6 (``abort_late_i`` into the late-abort
counter ``u_regfile/u_stats/stat_abort_late_o[10]``, 12 levels), ``host_clk`` +605.1 (the
APB request through the slave to ``s_apb_rsp_o``, combinational), crossings +1,273.8 (a
handshake payload register to ``s_apb_rsp_o``), BC hold +10.8 on both clocks. It is 1,131
cells larger than on the tree before the merges (15,635) with this tree's ring arbitration
and regulator registers, and needs no timing change.

Fixed in the RTL on this tree:

* ``idn_die_sched``: the first run of this tree failed by -337.6 ps WC (total negative slack
  -2,604,335 ps), register to register, ``abort_q`` -> ``gen_die[19].u_dieq/ent_q[140]``, 23
  levels. The abort search register drove, as one net, the hold of all 8 channel dispatches
  and the search of all 32 die queues (231 pins across the module boundaries, which ABC,
  mapping each kept module apart, does not see): one ``INVx1`` took 1,048.6 ps, and the
  held pick then went through the channel's arbiter into the die queue's entry update.
  Each die queue now registers its own copy of the search flag and tag, and each channel
  its own copy of the hold, all loaded from the launch (``abort_launch``), so the search
  runs in the same cycle as before. 265,698 cells (3,860 fewer), +484.9 WC, the worst path
  now an input port to ``cmd_ready_o``; register to register +1,121.9.
* ``idn_xor`` (not in the top): -1,763.8 ps on the RTL before this tree (unchanged here
  until the fix; the first run of this tree was the fixed RTL), one address net into all
  88 ``fakeregfile_128x64`` macros of the accumulator (see the analysis under "Earlier
  trees"). ``idn_xor_rmw`` now splits its RAM into banks of 128 words, each an
  ``idn_ram_2p`` with its own read and write address and enable registers (loaded in the
  stage before the read and before the write), so an address net drives one bank's 8
  macros; the forwarding compares are made a cycle ahead and registered; the pipeline is
  one cycle longer (read-out data 3 cycles after the handshake) and the engine's read-out
  queue limit is 5 (was 4) so read-outs still issue every cycle. +880.2 WC (an input port
  into the immediate response queue), +1,489.3 register to register, 6,826 fewer cells.
  The BC hold into the address-record macro's data pin is now -21.4 (was -3.9): the stage
  register drives the macro directly, no longer through the clear select; the same kind
  as the other macro-pin hold figures below.

The codec's own logic (lane controllers, receive stream units, encode writer, solver and
Chien pools with their skid registers, response unit; its datapath units black boxes) is
9,278 cells and 1,270 um^2 larger than on the earlier tree (180,496 cells, 26,695 um^2,
+330.1 WC) with this tree's pairing and response changes; its worst path is still a port
path from a decode job's valid to a ready (18 levels), which meets, and register to
register it meets with +887.2. No change was needed.

Codec area figure: ``make syn-codec-gates``, run in the build that holds every unit's
report of this tree (the solver's, the Chien engine's and the front end's copied in, as for
``make syn-dc-table``) with ``SYN_CODEC_BPC_LOG`` naming the codec bench's throughput log
of this tree's CI run (``codec_t40_bytes_per_cycle`` 29.23, 93.54 Gb/s): 268,606 um^2 =
4,605,720 NAND2 equivalents, ``codec_nand2_gates_per_gbps`` 49,240 (aim 30,000 or fewer,
missed), the datapath units alone 44,112. The own
logic alone cannot bring the figure to the aim: the datapath units alone are past it.

Wall time of each unit's target (synthesis and timing) on the loaded machine: die_sched
31 minutes (the failing run) and 40:16 (the fixed one), xor 12:40, regfile 1:55, codec
13:34, chan_seq 3:16, phy_adapter 2:37, corr 4:10, bufmgr 14:08. Functional checks of the changes: the
XOR bench, ``make test-xor-boot`` and ``make test-xor-datacenter``, 8 of 8 runs each; the
die scheduler, boot top-level tests (``make top-boot-<test>``, seed 1, built without
coverage): smoke, random, hol, abort, abort_before_fetch, late_abort,
faults_abort_queued, faults_abort_burst, fig_read_2plane, fig_program_2plane,
order_same_block, order_chain_collide, order_insert_event, cache_program, cache_late,
cache_wait, read_merge, suspend, suspend_race and reset_traffic, 20 of 20 pass; ``make
lint-verilator-<config>`` and ``lint-slang-<config>`` clean in both configurations.

Not failing on this tree's runs and so not changed: the register file, the codec's own
logic, the buffer manager, the channel sequencer (now with the cache-program confirm
wait), the PHY adapter and the correction unit (the buffer manager and the correction
unit with the same figures as on the tree before the merges). BC hold fails only into macro data pins (the XOR unit's address-record RAM,
-21.4, the correction unit's undo store -9.5, the same figure and path as on the earlier tree, the buffer manager's bank RAM -21.3,
likewise), the kind the layout's hold repair fixes (below; the buffer manager's own layout
fails its hold repair on its input ports).

``make syn-dc-table`` on these reports fails on the units not run here (front end, DMA,
``bch_encsyn``, ``kes_ibm``, ``chien``) and sums the others over their instances: 1,537,689
cells and 401,369 um^2 (incomplete: without those five units and the top level's own
cells).

The tree before this release's RTL merges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every figure in this section was measured on the RTL of commit ``4f5ca3a``. The flow
changes committed with this chapter (commits ``6a5c990`` and ``3ba402d``: the codec
figure's count, the routed timing script, the gate-level bench's cell step) leave the
recipes of ``make synth``, ``make synth-boot`` and ``make gate-boot-reset`` as they were;
``make syn-codec-gates`` and ``make gate-boot-test`` ran with them.

Post-synthesis, datacenter configuration unit by unit (``make synth-unit-<unit>``, the
recipes of ``make synth``; ``make syn-dc-table`` prints the table; ideal clocks, no wire
parasitics, high-fanout nets not yet buffered). Per unit: the worst WC setup slack over its
clock groups, the worst WC register-to-register ("r2r") slack and the worst BC hold slack,
each with its path; instance paths are below the unit's own instance:

================ ======= ======= ================ ================================================
unit (inst.)     cells   um^2    slack ps         worst path (start -> end, levels)
================ ======= ======= ================ ================================================
phy_adapter (8)  61,630  8,409   -27.8 WC         ``regs_i[1410]`` -> ``pop_ready_o``, 19
                                 +780.7 r2r       ``u_tx/rx_op_o[96]`` -> ``u_guard/obytes_q[11]``
                                 +10.8 BC hold    ``u_rb_sync.stage_q[4]`` -> ``u_rb_sync.q_o[0]``
chan_seq (8)     38,250  4,668   +301.8 WC        ``regs_i[1322]`` ->
                                                  ``gen_die[0].u_ctx/u_flow/u_jobs.bp_o[1]``, 33
                                 +467.4 r2r       ``gen_die[3].u_ctx/u_flow/cur_pre_o`` ->
                                                  ``gen_die[3].u_ctx/u_susp.resume_wait_q[14]``
                                 +16.0 BC hold    ``gen_die[1].u_ctx/u_poll/wait_q[15]`` (itself)
dma (1)          55,749  11,653  +557.8 WC        ``wr_req_i[605]`` -> ``wr_req_ready_o``, 7
                                 +1,000.9 r2r     ``u_dma/u_rd/u_tmo/cnt_q[81]`` ->
                                                  ``u_dma/u_rd/u_rob/full_q[1]``
                                 -21.9 BC hold    ``u_dma/u_rd/u_r_reg/out_data_o[3]`` ->
                                                  a ``fakeregfile_32x46`` of ``u_rd/u_rob``
regfile (1)      15,635  2,089   +605.1 WC        ``s_apb_req_i[37]`` -> ``s_apb_rsp_o[0]``, 2
                                 +1,573.3 r2r     ``u_apb_cdc.m_req_o[51]`` ->
                                                  ``u_regfile/timeout_axi_q[1]``
                                 +10.8 BC hold    ``u_apb_cdc.u_req_sync.u_req_sync.stage_q[1]``
                                                  -> ``...u_req_sync.q_o``
kes_ibm (4)      125,456 15,657  +1,288.0 WC      ``out_ready_i`` -> ``out_o[760]``, 8
                                 +1,356.8 r2r     ``state_q[2]`` -> ``delta_q[12]``
                                 +17.2 BC hold    ``state_q[0]`` (itself)
corr (1)         87,398  14,973  +503.9 WC        ``fin_clear_ctx[0]`` -> ``cs_ready_o``, 22
                                 +832.1 r2r       ``fin_clear_ctx[0]`` ->
                                                  ``u_chk_ram.u_ram/rd_data_o[19]``
                                 -9.5 BC hold     ``dec_pos_q[15]`` -> a ``fakeregfile_128x64``
                                                  of ``u_undo_ram``
xor (0)          66,734  33,409  -1,763.8 WC      ``u_engine/state_q[5]`` -> ``u_acc/s1_addr_q[5]``,
                                                  10 (register to register)
                                 -3.9 BC hold     ``u_meta/s2_value_q[95]`` -> a
                                                  ``fakeregfile_64x64`` of ``u_meta/u_ram``
die_sched (1)    265,282 36,465  +516.2 WC        ``seq_done_valid_i[3]`` ->
                                                  ``seq_done_ready_o[4]``, 10
                                 +819.7 r2r       ``abort_q`` -> ``gen_die[0].u_dieq/ent_aged[313]``
                                 +15.2 BC hold    ``gen_chan[0].u_chan/state_q[3]`` ->
                                                  ``gen_chan[0].u_chan/state_q[2]``
bufmgr (1)       169,893 213,231 +234.3 WC        a ``fakeram7_2048x39`` of ``gen_bank[3].u_bank``
                                                  -> ``rsp_o[2565]``, 27
                                 +1,009.4 r2r     ``gen_port[11].u_port/fence_q[16]`` ->
                                                  ``gen_port[12].u_port/fence_q[24]``
                                 -21.3 BC hold    ``gen_bank[0].u_bank/acc_req_q[5]`` -> a
                                                  ``fakeram7_2048x39`` of that bank
frontend (1)     199,297 35,642  -222.8 WC        ``prog_credit_i[4]`` ->
                                                  ``u_prog/list_head_q[0][103]``, 42
                                 +72.2 r2r        a ``fakeregfile_128x64`` of
                                                  ``u_tagtab/u_static_ram`` ->
                                                  ``u_schedq/wr_cmd_q[61]``
                                 -18.1 BC hold    ``u_schedq/wr_cmd_q[45]`` -> a
                                                  ``fakeregfile_128x64`` of ``u_schedq``
bch_encsyn (4)   102,930 16,154  +193.5 WC        ``in_data_i[1]`` -> ``state_q[878]``, 23
                                 +334.8 r2r       ``state_q[582]`` -> ``state_q[878]``
                                 +16.9 BC hold    ``u_rx_arb.mask_q[1]`` (itself)
chien (4)        156,847 24,585  +1,052.2 WC      ``u_root_fifo.rd_ptr_q[0]`` -> ``root_cnt_q[6]``,
                                                  24 (register to register)
                                 +18.2 BC hold    ``group_sent_q`` (itself)
================ ======= ======= ================ ================================================

The two-clock units by clock group (WC setup; BC hold): ``dma`` ``core_clk`` +557.8,
``host_clk`` +752.8 (``m_axi_rsp_i[532]`` into the write port of the W FIFO's
register-file macro, 3 levels), crossings +1,764.8 (an AW FIFO entry into its read
register), hold ``host_clk`` +10.8; ``regfile`` ``core_clk`` +942.3 (``fe_status_i[29]``
into the completion interrupt status ``u_regfile/u_irq/stat_cpl_o[31]``, 10 levels),
``host_clk`` +605.1 (the APB request through the slave to ``s_apb_rsp_o``, combinational),
crossings +1,273.8 (a handshake payload register to ``s_apb_rsp_o``), hold ``host_clk``
+10.8. Every path between the clocks falls in the crossing group: none is left to the
default check. The register file, with that tree's ``RB_FAULT``, ``AXI_STALL`` and
``CACHE_WAIT`` registers, is 2,272 cells larger than on the earlier tree (13,363) and meets
every figure, so its RTL needs no timing change.

Wall time and peak memory of each unit's target (synthesis and timing, ``/usr/bin/time
-v``, on the loaded machine): regfile 0:55 (0.4 GB), corr 5:19 (0.7 GB), phy_adapter 3:59
(0.6 GB), chan_seq 4:13 (0.5 GB), dma 4:20 (0.6 GB), xor 4:11 (0.6 GB), kes_ibm 18:10 (0.8
GB), chien 38:37 (1.4 GB), frontend 13:21 (1.2 GB), die_sched 16:36 (1.6
GB), bch_encsyn 14:44 (2.3 GB), bufmgr 8:45 (1.2 GB).

Negative WC setup on that tree, by unit (the owners of these units fix them in the RTL):

* ``idn_phy_adapter``, -27.8 ps, ``regs_i[1410]`` -> ``pop_ready_o``, 19 levels: a
  combinational path from an input port to an output port inside the 875 ps that the two
  750 ps port delays and the 125 ps uncertainty leave. A timing field of the register
  interface enters the transmit side's timing unit (``u_tx/u_timing``,
  ``rtl/phy/idn_phy_tx_timing.sv``: the field against the entry counters into ``fit_o``,
  combinational from ``entry_i`` and the fields, 10 levels with two buffers), whose
  ``fit_o`` decides the op's last entry and so ``op_done``, ``op_free`` and ``op_ready_o =
  flush_i || op_free`` (``rtl/phy/idn_phy_tx.sv`` lines 193-194, 9 levels with three
  buffers). Register to register the unit meets with +780.7. Fix in the RTL, either of:
  compare the timing fields with the counters one entry ahead into flops (the fields are
  static while the channel runs), or take the op's completion out of ``op_ready_o`` (the op
  frees in the cycle after its last entry, one cycle per operation). The earlier tree's run
  failed on the same end point from ``flush_i`` (-1.6 ps, the same ``op_ready_o``). In the
  top the field comes from the register file's flops and the ready ends in the sequencer's
  stream register, so there the path does not carry the two port delays (not timed: no run
  of the whole datacenter top); the unit rule (30 % of the period on every port) fails it.
* ``idn_xor`` (not in the top), -1,763.8 ps register to register, ``u_engine.state_q[5]``
  -> ``u_acc.s1_addr_q[5]``, 10 levels, one ``AO21x1`` driving the accumulator's read
  address bit into all 88 ``fakeregfile_128x64`` macros and ``s1_addr_q`` (fanout 89): the
  same figure and path as on the earlier tree, analysed there (below, earlier trees); not
  fixed.
* ``idn_frontend``, -222.8 ps, ``prog_credit_i[4]`` -> ``u_prog/list_head_q[0][103]``
  (``rtl/frontend/idn_fe_prog.sv``), 42 levels: the same figure and path as on the tree
  before this one's interface changes. The buffer manager's per-die program credit enters
  at the port (750 ps input delay) and makes the park's pick request (``pick_req =
  list_busy_q && credit_i``, lines 172-177, 12 levels), goes through the 32-way round-robin
  pick ``u_pick_arb`` (11 levels) into the popped die's list head (``park_tag``, an AND-OR
  over the heads), whose next pointer is read from the flop array (``pop_next =
  next_q[park_tag]``) into ``list_head_q`` (19 levels). Register to register the unit meets
  with only +72.2 (a tag-table static RAM macro into ``u_schedq/wr_cmd_q[61]``, 46 levels).
  Fix in the RTL, either of: register the pick (grant and ``park_tag`` in flops, the pop and
  the next-pointer read a cycle later; one program is taken at a time, so the cycle is
  paid once per parked program), or take the credit from a register of the front end (the
  credit is a level that changes only when frames come and go). In the top the credit is a
  compare of the buffer manager's per-die count register with a constant
  (``rtl/bufmgr/idn_buf_credit.sv`` line 160), a few levels after a flop instead of the
  750 ps port delay; the path there is not timed (no run of the whole top), and the unit
  rule fails it.

BC hold fails only into RAM and register-file macro data pins before the clock tree
(``idn_dma`` -21.9, ``idn_corr`` -9.5, ``idn_xor`` -3.9, ``idn_frontend`` -18.1,
``idn_bufmgr`` -21.3): the macros' hold requirement exceeds a flop's clock-to-output delay
at the fast corner with ideal clocks; the flow's hold repair after the clock tree fixes this
kind of path (the previous release's boot top layout fixed 1,621 such endpoints). No RTL
change is called for; the targets fail on them, as they must, until the units are laid out.

Not synthesized on that tree (no slot for large builds came free in time; see "Not run"):
the codec's own logic (180,496 cells, 26,695 um^2 on the earlier tree below). ``make
syn-dc-table`` therefore fails on its missing report and sums the other units only:
3,133,226 cells and 644,254 um^2 over the instances of the datacenter top, macros included
(most of the buffer manager's area), the codec's own logic and the top level's own cells
left out; with the codec's earlier figure about 3.31 million cells and 671,000 um^2. The
encoder and syndrome unit, the solver, the Chien engine, the correction unit and the XOR
unit gave the same cells, area and slacks as on the earlier trees; the die scheduler is 997
cells smaller than there (266,279), with the same worst WC setup path and slack.

Codec area figure, ``codec_nand2_gates_per_gbps`` (``make syn-codec-gates``): the target
now counts the whole ``idn_codec``, its own logic (lane controllers, receive stream units,
encode writer, solver and Chien pools with their skid registers, response unit) besides the
four datapath units. It needs the report of the codec's own logic, which was not
synthesized on that tree, so it fails here (``FAIL: no area in ...``) and prints no figure.
The four datapath units alone, all of this tree, over that tree's
``codec_t40_bytes_per_cycle`` of 29.23 (``make codec-datacenter-throughput``, 93.54 Gb/s):
``make syn-codec-gates SYN_CODEC_UNITS="bch_encsyn:4 kes_ibm:4 chien:4 corr:1"`` prints
44,098 (240,557 um^2; the previous release's tree gave 43,799 at 29.43 bytes per cycle).
With the codec's own logic of the earlier tree (26,695 um^2, not rerun) the whole codec
would be 48,992, by arithmetic only. The aim stays 30,000 or fewer.

Post-synthesis, boot top, ``make synth-boot`` (25 minutes, 1.8 GB peak, on the loaded
machine): 336,712 cells, 54,942 um^2 (45 macros: 18 ``fakeram7_256x32`` in the two buffer
banks, 27 ``fakeregfile_32x46`` in the front end's staging and static tag RAMs and the DMA
read reorder buffer). Ideal clocks, no wire parasitics:

=============== ========= ========= ========= ========= ==========================================
clock           WC setup  WC hold   BC setup  BC hold   worst path (WC setup; BC hold)
=============== ========= ========= ========= ========= ==========================================
``core_clk``    +323.8    +35.4     +1,282.8  -18.2     a ``fakeregfile_32x46`` of
                                                        ``u_frontend.u_tagtab.u_static_ram`` ->
                                                        ``u_frontend.u_schedq.wr_cmd_q[40]`` (37
                                                        levels, register to register); hold:
                                                        ``u_dma.u_rd.u_r_reg.out_data_o[3]`` -> a
                                                        ``fakeregfile_32x46`` of ``u_rd.u_rob``
``host_clk``    +597.0    +47.2     +648.9    +10.8     ``s_apb_penable`` -> ``s_apb_pslverr`` (2
                                                        levels through the APB slave)
crossings       +1,273.8  -         +1,341.5  -         ``u_apb_cdc.u_rsp_sync`` payload ->
                                                        ``s_apb_pslverr``
=============== ========= ========= ========= ========= ==========================================

The one negative figure is the BC hold into a register-file macro's data pin before the
clock tree, the kind of path the flow's hold repair after the clock tree fixes; the target
fails on it, as it must. Register to register at WC: ``core_clk`` +323.8 (the path above),
``host_clk`` +1,482.3 (``u_axi_cdc.u_w_fifo`` read pointer into the FIFO's read register),
crossings +1,743.6 (an AXI W FIFO entry into its read register). Against the earlier run of
this release (305,700 cells, 50,300 um^2, ``core_clk`` +573.8 from the PHY adapter's
transmit register) the top is 31,012 cells larger, and its worst core path is now the tag
table's static RAM into the scheduler-command write register (the front end's change since;
the datacenter front end's own run is listed above).

Boot cells unit by unit (the same run's ``synth_stat.txt``, each unit with everything below
it), the order of ``make pnr`` (smallest first): ``idn_bch_encsyn`` 5,219, ``idn_chien``
6,993, ``idn_bufmgr`` 9,743 (with its 18 macros), ``idn_kes_ibm`` 11,860, ``idn_regfile``
14,640, ``idn_chan_seq`` 16,159 and 16,166, ``idn_corr`` 24,938, PHY adapter per
channel: receive 19,960, transmit 8,356, guard 1,025, ``idn_die_sched`` 28,137, DMA
29,044 (read 12,184, write 16,860) with the AXI bridge 10,332, ``idn_codec`` 74,221 (the
four datapath units above included), ``idn_frontend`` 76,296, top level 3,178.

Gate level, on the netlist of that run:

* ``make gate-boot-reset`` (Icarus 13, the platform's RVT cell models with their UDPs, the
  project's macro models; 5:24, 3.6 GB): every one of the 17 control outputs is known at
  each of the 393 checked core edges after the reset release: ``GATE RESET PASSED``.
* ``make gate-boot-test`` (``smoke``, the bench of ``syn/gate`` in Verilator on the same
  netlist after ``syn/gate/idn_gate_flat.tcl``): Yosys 5:27 (3.5 GB), Verilator 11:12 and
  the C++ compile 15:02 (two compile jobs) on the loaded machine; the test itself ran in 4 s
  (15,059 core cycles, about 4,500 cycles per second): 4 commands posted and completed,
  8,704 bytes checked against the reference model, 2,272 PHY strobe entries with no timing
  violation, every frame and tag returned at the end: ``TEST PASSED``, on seeds 1, 7 and 13.
  The same build also passed ``prog_read_errors`` (54 commands, 13 s), ``random`` (149
  commands, 36 s) and ``reset_traffic`` (6 s) on seed 1 (``make gate-boot-test
  GATE_TEST=<test>``). No shorter workload was needed: the earlier attempt never reached
  the simulation because Verilator did not get through the netlist's cell instances (see
  ``syn/gate/idn_gate_flat.tcl`` above), not because the netlist simulates slowly or hangs.
  As a check of the cell-function step, the reset check of ``make gate-boot-reset`` was also
  run once by hand in Icarus on the converted netlist instead of the platform's cell models:
  ``GATE RESET PASSED`` there too. The conversion is not proved equivalent to the
  platform's models (no equivalence run).

Earlier trees
~~~~~~~~~~~~~

Not rerun on this tree; kept for comparison and for the units and runs this tree has no figure of.

On the tree before this one's register and interface changes (commit ``8ae0349``: the
release with the late aborts, command-memory check bits, AXI response time-out, read
re-issue, per-die frame credits and late-bound cache operations), two units were synthesized
again, each by its own ``make synth-unit-<unit>`` (datacenter, ``NUM_CORES`` 4): the front
end, 199,295 cells, 35,641.5 um2, WC setup -222.8 ps from ``prog_credit_i[4]`` (the buffer
manager's per-die program credit) into ``u_prog/list_head_q`` (the program park's die pick),
WC register-to-register +72.2 ps (a tag-table macro into ``u_schedq/wr_cmd_q``), BC hold
-18.1 ps into a scheduler-command macro pin; the PHY adapter, WC setup -27.8 ps on the port
path ``regs_i[1362]`` to ``pop_ready_o``, register-to-register +780.7 ps, BC hold +10.8 ps.
Both fail; neither is fixed in the RTL. The DMA with the response time-out (before its
time-out pulse was registered): WC setup +448.4 ps core, +752.8 ps host,
register-to-register +1,000.9 ps, BC hold -21.9 ps into a macro pin. The other units were
not rerun on that tree.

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

Over-built for boot (the earlier run of this release's boot top, 305,700 cells; what the
run shows, and what should size it):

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

Layout of an earlier tree of this release, boot units, ``make pnr-unit-<unit>``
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

Not run, and why
----------------

* With the constraints as they now are every unit of ``SYN_DC_UNITS`` was run (above):
  every unit passes. Not run with them:
  ``make synth-boot``, ``make gate-boot-reset``, ``make gate-boot-test`` and ``make
  pnr-top``.
* ``make synth`` on this tree, for the units that did not get a turn: one flow run at a
  time on a machine at a load average of 27 to 37, the die scheduler alone took 40
  minutes per run. Every unit has since been run with the constraints as they now are
  (above), and ``make syn-dc-table`` finds every report and passes. ``make syn-codec-gates`` ran
  with the CI run's throughput log (above). ``make synth`` as one make call was not used:
  each unit ran by its own ``make synth-unit-<unit>`` (the same recipes).
* Datacenter top-level tests of the die scheduler change (smoke, random, hol,
  fig_read_2plane): not run (no slot for a datacenter top build in the time); the boot
  top-level tests listed above ran instead.
* ``make synth-top`` (whole datacenter top): the datacenter top is not synthesized or timed
  as one design. The previous release's runs stopped at the flow's memory check (first on
  the AXI write-channel FIFO of ``idn_axi_cdc``, then on the DMA write engine's W FIFO, now
  in ``idn_fifo_sync_ram``); a run with that change passed the memory check after 24
  minutes and was stopped on purpose after 35 minutes at 15.7 GB, with the machine out of
  memory, before timing. Each codec instance is its own module, so the four Chien engines,
  four lanes and four solvers (about 1.6 million cells from the unit figures) are in memory
  as fine-grained gates at once. ``make synth`` times the datacenter unit by unit instead;
  bringing the units' netlists into one top netlist (the flow's ``SYNTH_NETLIST_FILES``) is
  not built, so no path between two units is timed.
* Paths between units: none is timed. Each unit is timed against the port delays of
  ``syn/idn.sdc`` (a maximum of 30 % of the period on every port, so with the 5 % setup
  uncertainty 35 % of the period is left for a path through a unit from port to port, and
  a minimum of 0); the top's own
  registers and glue (reset synchronizers, interrupt registers and synchronizers) are in no
  unit and are left out of the sum.
* The codec's black boxes have no timing model in the codec's run: paths from the codec's
  own logic into a lane's encoder and syndrome unit, a solver, a Chien engine or the
  correction unit end there untimed, and those units' own runs time their ports against the
  port delays instead.
* ``make pnr`` with the constraints as they now are: the first five units of ``PNR_UNITS``
  were run, each by its own ``make pnr-unit-<unit>`` (the recipes of ``make pnr``; figures
  under "Layout with the constraints as they now are"): ``bch_encsyn``, ``chien`` and
  ``kes_ibm`` pass, ``bufmgr`` fails in the clock-tree step (hold repair out of buffers).
  ``regfile`` was stopped in detailed routing. Not run, for want of time: ``chan_seq``,
  ``corr``, ``phy_adapter``, ``dma``, ``die_sched`` and ``frontend``. ``make pnr`` as one
  make call was not used. ``make pnr-release`` on these layouts fails, as it must: it names
  the codec's own logic and the top's cells as not laid out and eight units as failing or
  not run (``bufmgr``, ``regfile`` and the six not run). The codec's own logic cannot be
  laid out alone: its black boxes have no LEF view; it needs the units' abstracts (the
  flow's ``generate_abstract`` of each laid-out unit) first.
* ``make pnr-top`` on an earlier tree ran through floorplan, placement and the clock tree
  (figures above) and was stopped after 14 minutes in global routing; routing 227,664
  instances would need far more than this machine's memory at the flow's rate of about
  18 GB per 60,000 cells.
* Placed timing of the datacenter encoder and solver: not run.
* The flow's area mapping script (``ABC_AREA = 1``) was tried on the datacenter encoder and
  Chien engine and stopped at 8.4 GB and 6.9 GB of memory in ABC; the default speed script
  (used for every figure above) stays under 0.5 GB in ABC.

* At floorplan the boot top reports four unconstrained endpoints: the first flops of the
  R/B synchronizers (``u_phy_adapter.u_rb_sync``), behind the ``phy_rb_n_i`` false path.
  Intended.
