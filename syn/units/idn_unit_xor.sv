// idn_unit_xor: synthesis wrapper of the XOR parity unit (idn_xor, not yet in the top;
// parameters and types as in lint/idn_elab_units.sv), in the configuration of
// idn_unit_pkg, with flat ports for the flow: each unpacked array port of the unit is a
// packed vector here, entry i at index i. Wiring only.
module idn_unit_xor
  import idn_unit_pkg::*;
#(
    localparam int unsigned STRIPES  = idn_xor_pkg::stripes(CFG),
    localparam int unsigned REBUILDS = idn_xor_pkg::REBUILDS
) (
    input logic clk_i,
    input logic rst_ni,
    // Commands from the front end and responses
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input xor_cmd_t cmd_i,
    output logic rsp_valid_o,
    input logic rsp_ready_i,
    output xor_rsp_t rsp_o,
    // Buffer writes of the DMA's H2B port, as accepted by the buffer
    input logic tap_valid_i,
    input buf_req_t tap_i,
    // Encode jobs, as accepted by the codec
    input logic enc_valid_i,
    input codec_job_t enc_i,
    // Buffer port of the unit
    output logic buf_req_valid_o,
    input logic buf_req_ready_i,
    output buf_req_t buf_req_o,
    input logic buf_rsp_valid_i,
    input buf_rsp_t buf_rsp_i,
    // Status
    output logic init_done_o,
    output logic [STRIPES-1:0] stripe_open_o,
    output logic [STRIPES-1:0] stripe_closing_o,
    output logic [STRIPES-1:0] stripe_broken_o,
    output logic [REBUILDS-1:0] rebuild_busy_o,
    output logic parity_done_o,
    output logic sector_rebuilt_o,
    output logic err_o
);

  idn_xor #(
      .CFG(CFG),
      .xor_cmd_t(xor_cmd_t),
      .xor_rsp_t(xor_rsp_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .codec_job_t(codec_job_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i(cmd_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o(rsp_o),
      .tap_valid_i(tap_valid_i),
      .tap_i(tap_i),
      .enc_valid_i(enc_valid_i),
      .enc_i(enc_i),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_req_o(buf_req_o),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .buf_rsp_i(buf_rsp_i),
      .init_done_o(init_done_o),
      .stripe_open_o(stripe_open_o),
      .stripe_closing_o(stripe_closing_o),
      .stripe_broken_o(stripe_broken_o),
      .rebuild_busy_o(rebuild_busy_o),
      .parity_done_o(parity_done_o),
      .sector_rebuilt_o(sector_rebuilt_o),
      .err_o(err_o)
  );

endmodule
