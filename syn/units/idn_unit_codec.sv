// idn_unit_codec: synthesis wrapper of the codec (idn_codec) in the configuration of
// idn_unit_pkg, with the parameters and types that idn_top gives it and flat ports for the
// flow: each unpacked array port of the unit is a packed vector here, entry i at index i.
// The flow synthesizes the codec's own logic: the lanes' encoder and syndrome units, the
// solvers, the Chien engines and the correction unit are black boxes there
// (syn/config_unit.mk), each synthesized and timed alone. Wiring only.
module idn_unit_codec
  import idn_unit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Registers (erased threshold)
    input idn_enc_pkg::idn_regs_t regs_i,
    // Decode or raw jobs from the PHY adapters
    input logic [CFG.num_channels-1:0] dec_job_valid_i,
    output logic [CFG.num_channels-1:0] dec_job_ready_o,
    input codec_job_t [CFG.num_channels-1:0] dec_job_i,
    // Receive streams of the PHY adapters
    input logic [CFG.num_channels-1:0] rx_strm_valid_i,
    output logic [CFG.num_channels-1:0] rx_strm_ready_o,
    input rx_strm_t [CFG.num_channels-1:0] rx_strm_i,
    // PHY adapter flush: a level request per channel, acknowledged by rx_flush_ack_o
    input logic [CFG.num_channels-1:0] rx_flush_i,
    output logic [CFG.num_channels-1:0] rx_flush_ack_o,
    // Encode jobs from the front end
    input logic enc_job_valid_i,
    output logic enc_job_ready_o,
    input codec_job_t enc_job_i,
    // Sector results
    output logic rsp_valid_o,
    input logic rsp_ready_i,
    output codec_rsp_t rsp_o,
    // Buffer ports of the lanes
    output logic [CFG.codec_lanes-1:0] lane_buf_req_valid_o,
    input logic [CFG.codec_lanes-1:0] lane_buf_req_ready_i,
    output buf_req_t [CFG.codec_lanes-1:0] lane_buf_req_o,
    input logic [CFG.codec_lanes-1:0] lane_buf_rsp_valid_i,
    input buf_rsp_t [CFG.codec_lanes-1:0] lane_buf_rsp_i,
    // Buffer port of the correction unit
    output logic corr_buf_req_valid_o,
    input logic corr_buf_req_ready_i,
    output buf_req_t corr_buf_req_o,
    input logic corr_buf_rsp_valid_i,
    input buf_rsp_t corr_buf_rsp_i,
    // A sector's records did not pair with its job (pulse)
    output logic pair_err_o
);

  // Unpacked arrays of the unit's ports
  logic dec_job_valid_a[CFG.num_channels];
  logic dec_job_ready_a[CFG.num_channels];
  codec_job_t dec_job_a[CFG.num_channels];
  logic rx_strm_valid_a[CFG.num_channels];
  logic rx_strm_ready_a[CFG.num_channels];
  rx_strm_t rx_strm_a[CFG.num_channels];
  logic rx_flush_a[CFG.num_channels];
  logic rx_flush_ack_a[CFG.num_channels];
  logic lane_buf_req_valid_a[CFG.codec_lanes];
  logic lane_buf_req_ready_a[CFG.codec_lanes];
  buf_req_t lane_buf_req_a[CFG.codec_lanes];
  logic lane_buf_rsp_valid_a[CFG.codec_lanes];
  buf_rsp_t lane_buf_rsp_a[CFG.codec_lanes];

  for (genvar i = 0; i < CFG.num_channels; i++) begin : gen_unpack0
    assign dec_job_valid_a[i] = dec_job_valid_i[i];
    assign dec_job_ready_o[i] = dec_job_ready_a[i];
    assign dec_job_a[i] = dec_job_i[i];
    assign rx_strm_valid_a[i] = rx_strm_valid_i[i];
    assign rx_strm_ready_o[i] = rx_strm_ready_a[i];
    assign rx_strm_a[i] = rx_strm_i[i];
    assign rx_flush_a[i] = rx_flush_i[i];
    assign rx_flush_ack_o[i] = rx_flush_ack_a[i];
  end

  for (genvar i = 0; i < CFG.codec_lanes; i++) begin : gen_unpack1
    assign lane_buf_req_valid_o[i] = lane_buf_req_valid_a[i];
    assign lane_buf_req_ready_a[i] = lane_buf_req_ready_i[i];
    assign lane_buf_req_o[i] = lane_buf_req_a[i];
    assign lane_buf_rsp_valid_a[i] = lane_buf_rsp_valid_i[i];
    assign lane_buf_rsp_a[i] = lane_buf_rsp_i[i];
  end

  idn_codec #(
      .CFG(CFG),
      .codec_job_t(codec_job_t),
      .codec_rsp_t(codec_rsp_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_t(syn_t),
      .loc_t(loc_t),
      .chien_out_t(chien_out_t),
      .rx_strm_t(rx_strm_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .dec_job_valid_i(dec_job_valid_a),
      .dec_job_ready_o(dec_job_ready_a),
      .dec_job_i(dec_job_a),
      .rx_strm_valid_i(rx_strm_valid_a),
      .rx_strm_ready_o(rx_strm_ready_a),
      .rx_strm_i(rx_strm_a),
      .rx_flush_i(rx_flush_a),
      .rx_flush_ack_o(rx_flush_ack_a),
      .enc_job_valid_i(enc_job_valid_i),
      .enc_job_ready_o(enc_job_ready_o),
      .enc_job_i(enc_job_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o(rsp_o),
      .lane_buf_req_valid_o(lane_buf_req_valid_a),
      .lane_buf_req_ready_i(lane_buf_req_ready_a),
      .lane_buf_req_o(lane_buf_req_a),
      .lane_buf_rsp_valid_i(lane_buf_rsp_valid_a),
      .lane_buf_rsp_i(lane_buf_rsp_a),
      .corr_buf_req_valid_o(corr_buf_req_valid_o),
      .corr_buf_req_ready_i(corr_buf_req_ready_i),
      .corr_buf_req_o(corr_buf_req_o),
      .corr_buf_rsp_valid_i(corr_buf_rsp_valid_i),
      .corr_buf_rsp_i(corr_buf_rsp_i),
      .pair_err_o(pair_err_o)
  );

endmodule
