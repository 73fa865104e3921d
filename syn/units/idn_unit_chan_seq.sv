// idn_unit_chan_seq: synthesis wrapper of one channel sequencer (idn_chan_seq, channel 0:
// every channel has the same logic), in the configuration of idn_unit_pkg, with the
// parameters and types that idn_top gives it and flat ports for the flow: each unpacked
// array port of the unit is a packed vector here, entry i at index i. Wiring only.
module idn_unit_chan_seq
  import idn_unit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Operations from the die scheduler
    input logic op_valid_i,
    output logic op_ready_o,
    input nand_op_t op_i,
    // Completions to the die scheduler
    output logic done_valid_o,
    input logic done_ready_i,
    output nand_done_t done_o,
    // Phy ops to the PHY adapter
    output logic pop_valid_o,
    input logic pop_ready_i,
    output phy_op_t pop_o,
    // Events from the PHY adapter
    input logic pevt_valid_i,
    input phy_evt_t pevt_i,
    // Synchronized R/B per die (1: ready)
    input logic [CFG.dies_per_channel-1:0] rb_n_i,
    // Frame allocation (reads, before data out)
    output logic alloc_req_o,
    output logic alloc_two_o,
    input logic alloc_gnt_i,
    input logic [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    input logic [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_p1_i,
    // Frame release (programs, after data in)
    output logic free_valid_o,
    input logic free_ready_i,
    output logic [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o,
    // Channel reset started (one-cycle pulse)
    output logic chan_rst_o,
    // Adapter flush of a channel reset (level until flush_done_i)
    output logic flush_o,
    input logic flush_done_i,
    // Dies offline (levels) and REG_DIE_ONLINE (pulses)
    output logic [CFG.dies_per_channel-1:0] die_offline_o,
    input logic [CFG.dies_per_channel-1:0] die_online_i,
    // R/B faults (pulses)
    output logic [CFG.dies_per_channel-1:0] rb_fault_o,
    // Program-pending hint per die of the channel (die scheduler)
    input logic [CFG.dies_per_channel-1:0] prog_pend_i
);

  idn_chan_seq #(
      .CFG(CFG),
      .CHANNEL(0),
      .nand_op_t(nand_op_t),
      .nand_done_t(nand_done_t),
      .phy_op_t(phy_op_t),
      .phy_evt_t(phy_evt_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .op_valid_i(op_valid_i),
      .op_ready_o(op_ready_o),
      .op_i(op_i),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o(done_o),
      .pop_valid_o(pop_valid_o),
      .pop_ready_i(pop_ready_i),
      .pop_o(pop_o),
      .pevt_valid_i(pevt_valid_i),
      .pevt_i(pevt_i),
      .rb_n_i(rb_n_i),
      .alloc_req_o(alloc_req_o),
      .alloc_two_o(alloc_two_o),
      .alloc_gnt_i(alloc_gnt_i),
      .alloc_frame_i(alloc_frame_i),
      .alloc_frame_p1_i(alloc_frame_p1_i),
      .free_valid_o(free_valid_o),
      .free_ready_i(free_ready_i),
      .free_frame_o(free_frame_o),
      .chan_rst_o(chan_rst_o),
      .flush_o(flush_o),
      .flush_done_i(flush_done_i),
      .die_offline_o(die_offline_o),
      .die_online_i(die_online_i),
      .rb_fault_o(rb_fault_o),
      .prog_pend_i(prog_pend_i)
  );

endmodule
