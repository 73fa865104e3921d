# Timing constraints of Idaho-NFC for the ASAP7 flow (times in picoseconds).
# Core clock 400 MHz, host clock 500 MHz. The same file constrains a configuration top
# (idn_top_boot, idn_top_datacenter: both clocks) and a unit wrapper of syn/units (clk_i
# only, every port in the core domain).
set core_period 2500
set host_period 2000

# Port delays: 30 % of the period on every input and output, against the port's clock.
set core_io [expr {0.3 * $core_period}]
set host_io [expr {0.3 * $host_period}]

# Clock uncertainty: setup margin for jitter and for the clock skew that placement and
# clock-tree synthesis add after synthesis (5 % of the period); hold margin for the skew
# between neighbouring flops of the built tree.
set setup_uncertainty_frac 0.05
set hold_uncertainty 20

create_clock -name core_clk -period $core_period [get_ports clk_i]
set_clock_uncertainty -setup [expr {$setup_uncertainty_frac * $core_period}] \
  [get_clocks core_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

if {[llength [get_ports -quiet hclk_i]] == 0} {
  # Unit wrapper: one clock, every input and output against it.
  set_input_delay  $core_io -clock core_clk [all_inputs -no_clocks]
  set_output_delay $core_io -clock core_clk [all_outputs]
} else {
  create_clock -name host_clk -period $host_period [get_ports hclk_i]
  set_clock_uncertainty -setup [expr {$setup_uncertainty_frac * $host_period}] \
    [get_clocks host_clk]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks host_clk]

  # The two clocks are asynchronous. Every path between them starts at one of the common
  # cells of rtl/common: the Gray-coded pointer of an asynchronous FIFO (into its two-flop
  # synchronizer), a FIFO entry (read in the other domain), the request or acknowledge of
  # a handshake synchronizer, or a handshake payload register. Each is bounded by a data
  # path only delay (launch and capture clock latency ignored: the clocks have no phase
  # relation) of one period of the faster clock:
  # - Gray pointer: the bits of one increment must all arrive within one capture period,
  #   so the synchronizer never samples two changing bits in one cycle.
  # - FIFO entry: written at the edge that moves its pointer; it is read only after the
  #   pointer has passed the two synchronizer flops of the read side, at least one full
  #   read period later, so a path shorter than one period settles before it is read.
  # - Handshake payload: held stable from the request until the acknowledge returns; it is
  #   captured two destination cycles after the request at the earliest.
  # OpenSTA spells the data path only form -ignore_clock_latency. Hold is not checked on
  # these paths: there is no hold relation between asynchronous clocks, and the
  # synchronizer resolves a capture that violates it.
  set cdc_max_delay $host_period
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks host_clk] \
    $cdc_max_delay
  set_max_delay -ignore_clock_latency -from [get_clocks host_clk] -to [get_clocks core_clk] \
    $cdc_max_delay
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks host_clk]
  set_false_path -hold -from [get_clocks host_clk] -to [get_clocks core_clk]

  # Host domain: AXI4 master, APB4 slave, interrupts (synchronized into hclk_i).
  set host_inputs  [get_ports {m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp*
                               m_axi_bvalid m_axi_arready m_axi_rid* m_axi_rdata*
                               m_axi_rresp* m_axi_rlast m_axi_rvalid s_apb_paddr*
                               s_apb_pprot* s_apb_psel s_apb_penable s_apb_pwrite
                               s_apb_pwdata* s_apb_pstrb*}]
  set host_outputs [get_ports {m_axi_aw* m_axi_w* m_axi_bready m_axi_ar* m_axi_rready
                               s_apb_prdata* s_apb_pready s_apb_pslverr irq_*}]
  # Core domain: the PHY interface of every channel.
  set core_inputs  [get_ports {phy_tx_credit_i* phy_rx_valid_i* phy_rx_dq_i* phy_rb_n_i*}]
  set core_outputs [get_ports {phy_tx_valid_o* phy_ce_n_o* phy_cle_o* phy_ale_o* phy_we_o*
                               phy_re_o* phy_dq_o* phy_dq_oe_o* phy_dqs_gate_o*}]

  set_input_delay  $host_io -clock host_clk $host_inputs
  set_output_delay $host_io -clock host_clk $host_outputs
  set_input_delay  $core_io -clock core_clk $core_inputs
  set_output_delay $core_io -clock core_clk $core_outputs

  # Resets are asynchronous inputs; their release is synchronized inside (idn_rst_sync),
  # each against the clock of its synchronizer.
  set_input_delay $core_io -clock core_clk [get_ports rst_ni]
  set_input_delay $host_io -clock host_clk [get_ports hrst_ni]

  # R/B pins are asynchronous to the core clock (driven by the dies) and enter through
  # two-flop synchronizers in the PHY adapters: no timing relation to the core clock.
  set_false_path -from [get_ports phy_rb_n_i*]
}
