Integration
===========

Deliverables
------------

* ``rtl/``: the design, a folder per unit, shared packages in ``rtl/pkg``, struct macros in
  ``rtl/include``, common cells in ``rtl/common``. File lists ``rtl/idn_datacenter.f`` and
  ``rtl/idn_boot.f`` (packages first, then every module after the modules it instantiates;
  include directories ``rtl/include`` and ``rtl/frontend``). Each holds the files its top
  elaborates, with the ASAP7 RAM wrappers that macro builds select; the two lists differ
  only in the top, as the configurations differ only in parameters. The common cells
  ``idn_clk_gate``, ``idn_credit_cnt``, ``idn_pulse_sync`` and ``idn_wrr_arb`` are used by no
  top and are in neither list (``make lint`` checks them alone).
  ``rtl/common/tech/asap7/`` holds simulation models of the ASAP7 memory macros and is not
  part of the synthesis file lists.
* Tops: ``idn_top`` (struct ports, types as parameters), ``idn_top_flat`` (flat AXI4, APB4
  and PHY ports, configuration as a parameter), and the configuration tops
  ``idn_top_datacenter`` and ``idn_top_boot`` (no parameters).
* ``sw/idn_regs.h`` (register map, descriptor and completion layouts) and
  ``sw/idn_driver.[ch]`` (a polled driver: ring set-up, submission, completion reaping).
  The driver builds as C99 and C11 (``make lint-sw`` checks both, on the host and for
  Arm A64, RISC-V and x86-64). Its two ordering points have defaults per architecture:
  ``IDN_WMB`` (descriptor stores before the doorbell's register store: ``DSB ST``,
  ``FENCE W,O``, ``SFENCE``) and ``IDN_RMB`` (a completion's phase-bit load before the
  rest of it: ``DMB OSHLD``, ``FENCE R,R``, a compiler barrier on x86-64); another
  architecture, or ring memory that is not coherent with the block's DMA, defines both
  (with its cache maintenance). ``IDN_REG_WR32`` and ``IDN_REG_RD32`` give the register
  accesses (volatile word accesses by default). The top-level test ``driver`` runs the
  driver against the RTL: the bench's platform (``dv/top/idn_drv_plat.h``,
  ``dv/top/idn_drv_dpi.cpp``) routes its register accesses to the APB agent and serves its
  memory to the block's DMA, and a firmware program (``dv/top/idn_drv_prog.c``) brings the
  block up with ``idn_init``, posts on the four rings with ``idn_submit``, reaps with
  ``idn_poll`` past a wrap of the completion ring, and checks the data read back.

Clocks and resets
-----------------

=========== ========= ================================================================
port        domain    notes
=========== ========= ================================================================
clk_i       core      400 MHz reference; every unit
rst_ni      core      active low, asynchronous assertion, released through idn_rst_sync
hclk_i      host      500 MHz reference; AXI4 master and APB4 slave
hrst_ni     host      active low, asynchronous assertion, released through idn_rst_sync
=========== ========= ================================================================

The two clocks are asynchronous to each other. Either reset resets the whole block: each
domain's synchronizer is cleared by both resets and releases its domain, synchronously to
its own clock, once both are released, so the bridge FIFOs never run with one side in
reset.

Host interfaces
---------------

* AXI4 master (``m_axi_*``): 48-bit addresses, ``axi_data_bits`` data, 6-bit IDs; INCR
  bursts only, full-width beats, never across a 4 KiB boundary, at most 256 beats; reads on
  IDs below ``axi_max_reads`` and writes on IDs below ``axi_max_writes``, one burst per ID
  at a time (32 and 16 in datacenter). ``cache`` is 4'b0011, ``prot`` 3'b000. No exclusive
  or locked accesses. Completion writes use write strobes (16 bytes of a beat).
* APB4 slave (``s_apb_*``): 12-bit address, zero wait states in the core domain plus the
  bridge's synchronization (about 10 host cycles per access).
* Interrupts: ``irq_cpl_o`` (coalesced completions) and ``irq_err_o`` (error causes), level,
  host domain.

NAND PHY interface
------------------

One per channel, in the core domain: ``phy_tx_valid_o`` with the entry fields
(``phy_ce_n_o``, ``phy_cle_o``, ``phy_ale_o``, ``phy_we_o``, ``phy_re_o``, ``phy_dq_o``,
``phy_dq_oe_o``, ``phy_dqs_gate_o``), ``phy_tx_credit_i``, the receive beats
(``phy_rx_valid_i``, ``phy_rx_dq_i``) and the R/B pins (``phy_rb_n_i``, asynchronous).
Channel ``c`` occupies slice ``c`` of each flat vector. The protocol is in
doc/interfaces.rst ("PHY interface protocol"). The PHY itself is outside this block.

Memories
--------

``idn_ram_1p`` and ``idn_ram_2p`` are the only memory wrappers. In simulation and in a
generic synthesis they are arrays; with ``SYNTHESIS`` and ``IDN_ASAP7_MACROS`` defined, an
array over 4,096 bits is tiled with the ASAP7 fakeram macros (doc/units/common.rst). The
datacenter buffer is 384 slots of 1,216 bytes in four banks.

Bring-up sequence
-----------------

1. Release both resets; read ``ID`` (0x464E4449) and ``CFG_INFO``.
2. Program the NAND timing, poll-interval and time-out registers for the attached parts,
   the opcode table entries that differ from ONFI (suspend and resume have no default),
   and the read-retry feature address and table if read retry is used.
3. Program the four submission rings (base, size, weight) and the completion ring.
4. Enable interrupts and write ``CTRL.ENABLE`` (with ``SCRAMBLE`` as wanted).
5. Post descriptors and ring the doorbell of their ring; reap completions by their phase
   bit and write ``CPL_HEAD``.
