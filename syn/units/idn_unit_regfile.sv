// idn_unit_regfile: synthesis wrapper of the register file (idn_regfile) and its APB bridge
// from the host domain (idn_apb_cdc), connected as in idn_top, in the configuration of
// idn_unit_pkg. The APB4 slave port of the bridge (s_apb_req_i, s_apb_rsp_o) is in the host
// domain (hclk_i), as on the top, so idn.sdc times it against the host clock; the register
// outputs, status and fault inputs and the core-domain interrupt levels are in the core
// domain (clk_i). Wiring only.
module idn_unit_regfile
  import idn_unit_pkg::*;
(
    // Core clock and reset
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Host clock and reset
    input  logic                                                          hclk_i,
    input  logic                                                          hrst_ni,
    // APB4 slave, host domain
    input  apb_req_t                                                      s_apb_req_i,
    output apb_rsp_t                                                      s_apb_rsp_o,
    // Register outputs to the units
    output idn_enc_pkg::idn_regs_t                                        regs_o,
    output idn_enc_pkg::idn_reg_cmd_t                                     reg_cmd_o,
    // Status from the front end
    input  idn_enc_pkg::idn_fe_status_t                                   fe_status_i,
    // Fault reports (pulses)
    input  logic                        [           CFG.num_channels-1:0] chan_rst_i,
    input  logic                                                          desc_err_valid_i,
    input  logic                        [                            1:0] desc_err_ring_i,
    input  logic                        [ idn_cfg_pkg::RING_IDX_BITS-1:0] desc_err_index_i,
    input  logic                                                          cpl_err_valid_i,
    input  logic                        [ idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_err_slot_i,
    input  logic                        [              CFG.buf_banks-1:0] buf_ecc_corr_i,
    input  logic                        [              CFG.buf_banks-1:0] buf_ecc_err_i,
    // Dies offline (levels) and back online (pulses)
    input  logic                        [ idn_cfg_pkg::num_dies(CFG)-1:0] die_offline_i,
    output logic                        [ idn_cfg_pkg::num_dies(CFG)-1:0] die_online_o,
    // Fault reports and statistics (pulses, counts)
    input  logic                                                          abort_miss_i,
    input  logic                                                          codec_pair_err_i,
    input  logic                        [           CFG.num_channels-1:0] flush_timeout_i,
    input  logic                                                          abort_late_i,
    input  logic                                                          ctrl_ecc_fix_i,
    input  logic                        [                            7:0] desc_drop_i,
    input  logic                        [           CFG.num_channels-1:0] reissue_i,
    input  logic                                                          axi_timeout_i,
    input  logic                        [ idn_cfg_pkg::num_dies(CFG)-1:0] rb_fault_i,
    input  logic                        [idn_enc_pkg::AXI_STALL_BITS-1:0] axi_stall_i,
    // Interrupts (core domain, level)
    output logic                                                          irq_cpl_o,
    output logic                                                          irq_err_o
);

  // APB4 between the bridge and the register file, core domain
  apb_req_t apb_core_req;
  apb_rsp_t apb_core_rsp;

  idn_apb_cdc #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_cdc (
      .s_clk_i (hclk_i),
      .s_rst_ni(hrst_ni),
      .s_req_i (s_apb_req_i),
      .s_rsp_o (s_apb_rsp_o),
      .m_clk_i (clk_i),
      .m_rst_ni(rst_ni),
      .m_req_o (apb_core_req),
      .m_rsp_i (apb_core_rsp)
  );

  idn_regfile #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_core_req),
      .apb_rsp_o       (apb_core_rsp),
      .regs_o          (regs_o),
      .reg_cmd_o       (reg_cmd_o),
      .fe_status_i     (fe_status_i),
      .chan_rst_i      (chan_rst_i),
      .desc_err_valid_i(desc_err_valid_i),
      .desc_err_ring_i (desc_err_ring_i),
      .desc_err_index_i(desc_err_index_i),
      .cpl_err_valid_i (cpl_err_valid_i),
      .cpl_err_slot_i  (cpl_err_slot_i),
      .buf_ecc_corr_i  (buf_ecc_corr_i),
      .buf_ecc_err_i   (buf_ecc_err_i),
      .die_offline_i   (die_offline_i),
      .die_online_o    (die_online_o),
      .abort_miss_i    (abort_miss_i),
      .codec_pair_err_i(codec_pair_err_i),
      .flush_timeout_i (flush_timeout_i),
      .abort_late_i    (abort_late_i),
      .ctrl_ecc_fix_i  (ctrl_ecc_fix_i),
      .desc_drop_i     (desc_drop_i),
      .reissue_i       (reissue_i),
      .axi_timeout_i   (axi_timeout_i),
      .rb_fault_i      (rb_fault_i),
      .axi_stall_i     (axi_stall_i),
      .irq_cpl_o       (irq_cpl_o),
      .irq_err_o       (irq_err_o)
  );

endmodule
