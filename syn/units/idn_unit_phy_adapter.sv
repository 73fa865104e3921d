// idn_unit_phy_adapter: synthesis wrapper of one PHY adapter (idn_phy_adapter), in the
// configuration of idn_unit_pkg, with the parameters and types that idn_top gives it and
// flat ports for the flow: each unpacked array port of the unit is a packed vector here,
// entry i at index i. Wiring only.
module idn_unit_phy_adapter
  import idn_unit_pkg::*;
#(
    localparam int unsigned DIES = CFG.dies_per_channel
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Operations from the sequencer
    input logic pop_valid_i,
    output logic pop_ready_o,
    input phy_op_t pop_i,
    // Events to the sequencer
    output logic pevt_valid_o,
    output phy_evt_t pevt_o,
    // Flush from the sequencer (channel reset)
    input logic flush_i,
    output logic flush_done_o,
    output logic flush_timeout_o,
    // Codec jobs
    output logic job_valid_o,
    input logic job_ready_i,
    output codec_job_t job_o,
    // Receive stream to the codec's syndrome lanes
    output logic strm_valid_o,
    input logic strm_ready_i,
    output rx_strm_t strm_o,
    output logic strm_flush_o,
    input logic codec_ack_i,
    // Buffer port
    output logic buf_req_valid_o,
    input logic buf_req_ready_i,
    output buf_req_t buf_req_o,
    input logic buf_rsp_valid_i,
    input buf_rsp_t buf_rsp_i,
    // PHY interface
    output logic phy_tx_valid_o,
    output phy_tx_t phy_tx_o,
    input logic phy_tx_credit_i,
    input phy_rx_t phy_rx_i,
    // Ready/busy
    input logic [DIES-1:0] rb_n_i,
    output logic [DIES-1:0] rb_n_sync_o
);

  idn_phy_adapter #(
      .CFG(CFG),
      .phy_op_t(phy_op_t),
      .phy_evt_t(phy_evt_t),
      .phy_tx_t(phy_tx_t),
      .phy_rx_t(phy_rx_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .codec_job_t(codec_job_t),
      .rx_strm_t(rx_strm_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .pop_valid_i(pop_valid_i),
      .pop_ready_o(pop_ready_o),
      .pop_i(pop_i),
      .pevt_valid_o(pevt_valid_o),
      .pevt_o(pevt_o),
      .flush_i(flush_i),
      .flush_done_o(flush_done_o),
      .flush_timeout_o(flush_timeout_o),
      .job_valid_o(job_valid_o),
      .job_ready_i(job_ready_i),
      .job_o(job_o),
      .strm_valid_o(strm_valid_o),
      .strm_ready_i(strm_ready_i),
      .strm_o(strm_o),
      .strm_flush_o(strm_flush_o),
      .codec_ack_i(codec_ack_i),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_req_o(buf_req_o),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .buf_rsp_i(buf_rsp_i),
      .phy_tx_valid_o(phy_tx_valid_o),
      .phy_tx_o(phy_tx_o),
      .phy_tx_credit_i(phy_tx_credit_i),
      .phy_rx_i(phy_rx_i),
      .rb_n_i(rb_n_i),
      .rb_n_sync_o(rb_n_sync_o)
  );

endmodule
