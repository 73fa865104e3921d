# Timing constraints of Idaho-NFC for the ASAP7 flow (times in picoseconds).
# Core clock 400 MHz, host clock 500 MHz. The same file constrains a configuration top
# (idn_top_boot, idn_top_datacenter: both clocks) and a unit wrapper of syn/units (clk_i
# only, every port in the core domain).
set core_period 2500
set host_period 2000

# Port delays: 30 % of the period on every input and output, against the port's clock.
set core_io [expr {0.3 * $core_period}]
set host_io [expr {0.3 * $host_period}]

create_clock -name core_clk -period $core_period [get_ports clk_i]

if {[llength [get_ports -quiet hclk_i]] == 0} {
  # Unit wrapper: one clock, every input and output against it.
  set_input_delay  $core_io -clock core_clk [all_inputs -no_clocks]
  set_output_delay $core_io -clock core_clk [all_outputs]
} else {
  create_clock -name host_clk -period $host_period [get_ports hclk_i]
  # The two clocks are asynchronous: every path between them goes through a two-flop
  # synchronizer or an asynchronous FIFO of rtl/common, whose Gray-coded pointers change
  # one bit at a time, so the crossing paths are cut as a clock group.
  set_clock_groups -asynchronous -group {core_clk} -group {host_clk}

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
