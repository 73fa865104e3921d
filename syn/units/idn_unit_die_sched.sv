// idn_unit_die_sched: synthesis wrapper of the die scheduler (idn_die_sched), in the
// configuration of idn_unit_pkg, with the parameters and types that idn_top gives it and
// flat ports for the flow: each unpacked array port of the unit is a packed vector here,
// entry i at index i. Wiring only.
module idn_unit_die_sched
  import idn_unit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Commands from the front end
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input sched_cmd_t cmd_i,
    // Abort by tag
    input logic abort_valid_i,
    output logic abort_ready_o,
    input logic [idn_cfg_pkg::tag_bits(CFG)-1:0] abort_tag_i,
    // Operations to the channel sequencers
    output logic [CFG.num_channels-1:0] op_valid_o,
    input logic [CFG.num_channels-1:0] op_ready_i,
    output nand_op_t [CFG.num_channels-1:0] op_o,
    // Dones from the channel sequencers
    input logic [CFG.num_channels-1:0] seq_done_valid_i,
    output logic [CFG.num_channels-1:0] seq_done_ready_o,
    input nand_done_t [CFG.num_channels-1:0] seq_done_i,
    // Dones to the front end
    output logic done_valid_o,
    input logic done_ready_i,
    output nand_done_t done_o,
    // Per channel: a one-plane read of one of its dies is in flight (frame credits)
    output logic [CFG.num_channels-1:0] chan_rd_one_o,
    // Program-pending hint: per global die in, per channel (dies of the channel) out
    input logic [idn_cfg_pkg::num_dies(CFG)-1:0] prog_pend_i,
    output logic [CFG.num_channels-1:0][CFG.dies_per_channel-1:0] prog_pend_o
);

  // Unpacked arrays of the unit's ports
  nand_op_t op_a[CFG.num_channels];
  nand_done_t seq_done_a[CFG.num_channels];
  logic chan_rd_one_a[CFG.num_channels];
  logic [CFG.dies_per_channel-1:0] prog_pend_a[CFG.num_channels];

  for (genvar i = 0; i < CFG.num_channels; i++) begin : gen_unpack0
    assign op_o[i] = op_a[i];
    assign seq_done_a[i] = seq_done_i[i];
    assign chan_rd_one_o[i] = chan_rd_one_a[i];
    assign prog_pend_o[i] = prog_pend_a[i];
  end

  idn_die_sched #(
      .CFG(CFG),
      .sched_cmd_t(sched_cmd_t),
      .nand_op_t(nand_op_t),
      .nand_done_t(nand_done_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd_i),
      .abort_valid_i(abort_valid_i),
      .abort_ready_o(abort_ready_o),
      .abort_tag_i(abort_tag_i),
      .op_valid_o(op_valid_o),
      .op_ready_i(op_ready_i),
      .op_o(op_a),
      .seq_done_valid_i(seq_done_valid_i),
      .seq_done_ready_o(seq_done_ready_o),
      .seq_done_i(seq_done_a),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o(done_o),
      .chan_rd_one_o(chan_rd_one_a),
      .prog_pend_i(prog_pend_i),
      .prog_pend_o(prog_pend_a)
  );

endmodule
