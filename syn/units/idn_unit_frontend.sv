// idn_unit_frontend: synthesis wrapper of the front end (idn_frontend), in the
// configuration of idn_unit_pkg, with the parameters and types that idn_top gives it and
// flat ports for the flow: each unpacked array port of the unit is a packed vector here,
// entry i at index i. Wiring only.
module idn_unit_frontend
  import idn_unit_pkg::*;
#(
    localparam int unsigned TAG_W   = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned FRAME_W = idn_cfg_pkg::frame_bits(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    input idn_enc_pkg::idn_reg_cmd_t reg_cmd_i,
    output idn_enc_pkg::idn_fe_status_t status_o,
    // DMA read jobs (descriptor fetch, program data) and their responses
    output logic dma_rd_req_valid_o,
    input logic dma_rd_req_ready_i,
    output dma_rd_req_t dma_rd_req_o,
    input logic dma_rd_rsp_valid_i,
    output logic dma_rd_rsp_ready_o,
    input dma_rd_rsp_t dma_rd_rsp_i,
    // DMA write jobs (read data, completions) and their responses
    output logic dma_wr_req_valid_o,
    input logic dma_wr_req_ready_i,
    output dma_wr_req_t dma_wr_req_o,
    input logic dma_wr_rsp_valid_i,
    output logic dma_wr_rsp_ready_o,
    input dma_wr_rsp_t dma_wr_rsp_i,
    // DMA completion-write responses (always accepted)
    input logic dma_cpl_rsp_valid_i,
    output logic dma_cpl_rsp_ready_o,
    input dma_wr_rsp_t dma_cpl_rsp_i,
    // Die scheduler commands and abort by tag
    output logic sched_cmd_valid_o,
    input logic sched_cmd_ready_i,
    output sched_cmd_t sched_cmd_o,
    output logic sched_abort_valid_o,
    input logic sched_abort_ready_i,
    output logic [TAG_W-1:0] sched_abort_tag_o,
    // NAND completions from the die scheduler
    input logic nand_done_valid_i,
    output logic nand_done_ready_o,
    input nand_done_t nand_done_i,
    // Codec encode jobs and results
    output logic enc_job_valid_o,
    input logic enc_job_ready_i,
    output codec_job_t enc_job_o,
    input logic codec_rsp_valid_i,
    output logic codec_rsp_ready_o,
    input codec_rsp_t codec_rsp_i,
    // Buffer frames: allocation (programs) and release (reads)
    output logic alloc_req_o,
    output logic [idn_cfg_pkg::die_bits(CFG)-1:0] alloc_die_o,
    input logic [idn_cfg_pkg::num_dies(CFG)-1:0] prog_credit_i,
    input logic alloc_gnt_i,
    input logic [FRAME_W-1:0] alloc_frame_i,
    output logic free_valid_o,
    input logic free_ready_i,
    output logic [FRAME_W-1:0] free_frame_o,
    // Fault reports for the register file
    output logic abort_miss_o,
    output logic cpl_frozen_o,
    output logic [idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_err_slot_o,
    output logic desc_err_valid_o,
    output logic [1:0] desc_err_ring_o,
    output logic [idn_cfg_pkg::RING_IDX_BITS-1:0] desc_err_index_o,
    output logic abort_late_o,
    output logic ctrl_ecc_fix_o,
    output logic [7:0] desc_drop_o,
    // Program-pending hint per global die
    output logic [idn_cfg_pkg::num_dies(CFG)-1:0] prog_pend_o,
    // Reads issued again after a channel reset (pulse per channel)
    output logic [CFG.num_channels-1:0] reissue_o
);

  idn_frontend #(
      .CFG(CFG),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .sched_cmd_t(sched_cmd_t),
      .nand_done_t(nand_done_t),
      .codec_job_t(codec_job_t),
      .codec_rsp_t(codec_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .reg_cmd_i(reg_cmd_i),
      .status_o(status_o),
      .dma_rd_req_valid_o(dma_rd_req_valid_o),
      .dma_rd_req_ready_i(dma_rd_req_ready_i),
      .dma_rd_req_o(dma_rd_req_o),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
      .dma_rd_rsp_ready_o(dma_rd_rsp_ready_o),
      .dma_rd_rsp_i(dma_rd_rsp_i),
      .dma_wr_req_valid_o(dma_wr_req_valid_o),
      .dma_wr_req_ready_i(dma_wr_req_ready_i),
      .dma_wr_req_o(dma_wr_req_o),
      .dma_wr_rsp_valid_i(dma_wr_rsp_valid_i),
      .dma_wr_rsp_ready_o(dma_wr_rsp_ready_o),
      .dma_wr_rsp_i(dma_wr_rsp_i),
      .dma_cpl_rsp_valid_i(dma_cpl_rsp_valid_i),
      .dma_cpl_rsp_ready_o(dma_cpl_rsp_ready_o),
      .dma_cpl_rsp_i(dma_cpl_rsp_i),
      .sched_cmd_valid_o(sched_cmd_valid_o),
      .sched_cmd_ready_i(sched_cmd_ready_i),
      .sched_cmd_o(sched_cmd_o),
      .sched_abort_valid_o(sched_abort_valid_o),
      .sched_abort_ready_i(sched_abort_ready_i),
      .sched_abort_tag_o(sched_abort_tag_o),
      .nand_done_valid_i(nand_done_valid_i),
      .nand_done_ready_o(nand_done_ready_o),
      .nand_done_i(nand_done_i),
      .enc_job_valid_o(enc_job_valid_o),
      .enc_job_ready_i(enc_job_ready_i),
      .enc_job_o(enc_job_o),
      .codec_rsp_valid_i(codec_rsp_valid_i),
      .codec_rsp_ready_o(codec_rsp_ready_o),
      .codec_rsp_i(codec_rsp_i),
      .alloc_req_o(alloc_req_o),
      .alloc_die_o(alloc_die_o),
      .prog_credit_i(prog_credit_i),
      .alloc_gnt_i(alloc_gnt_i),
      .alloc_frame_i(alloc_frame_i),
      .free_valid_o(free_valid_o),
      .free_ready_i(free_ready_i),
      .free_frame_o(free_frame_o),
      .abort_miss_o(abort_miss_o),
      .cpl_frozen_o(cpl_frozen_o),
      .cpl_err_slot_o(cpl_err_slot_o),
      .desc_err_valid_o(desc_err_valid_o),
      .desc_err_ring_o(desc_err_ring_o),
      .desc_err_index_o(desc_err_index_o),
      .abort_late_o(abort_late_o),
      .ctrl_ecc_fix_o(ctrl_ecc_fix_o),
      .desc_drop_o(desc_drop_o),
      .prog_pend_o(prog_pend_o),
      .reissue_o(reissue_o)
  );

endmodule
