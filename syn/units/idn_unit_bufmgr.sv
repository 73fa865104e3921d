// idn_unit_bufmgr: synthesis wrapper of the buffer manager (idn_bufmgr) with the ports
// that idn_top gives it (channels, codec lanes, correction unit, DMA writer and reader;
// front end and channels on the frame ports), in the configuration of idn_unit_pkg, with
// the parameters and types that idn_top gives it and flat ports for the flow: each
// unpacked array port of the unit is a packed vector here, entry i at index i. Wiring
// only.
module idn_unit_bufmgr
  import idn_unit_pkg::*;
#(
    localparam int unsigned NUM_PORTS = CFG.num_channels + CFG.codec_lanes + 3,
    localparam int unsigned NUM_ALLOC = CFG.num_channels + 1,
    localparam int unsigned FRAME_W   = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned DIE_W     = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned NUM_DIES  = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned COUNT_W   = $clog2(idn_cfg_pkg::num_frames(CFG) + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Word ports
    input logic [NUM_PORTS-1:0] req_valid_i,
    output logic [NUM_PORTS-1:0] req_ready_o,
    input buf_req_t [NUM_PORTS-1:0] req_i,
    output logic [NUM_PORTS-1:0] rsp_valid_o,
    output buf_rsp_t [NUM_PORTS-1:0] rsp_o,
    // Frame allocation
    input logic [NUM_ALLOC-1:0] alloc_req_i,
    input logic [NUM_ALLOC-1:0] alloc_two_i,
    input logic [DIE_W-1:0] alloc_die_i,
    output logic [NUM_ALLOC-1:0] alloc_gnt_o,
    output logic [1:0][FRAME_W-1:0] alloc_frame_o,
    // Frame release
    input logic [NUM_ALLOC-1:0] free_valid_i,
    output logic [NUM_ALLOC-1:0] free_ready_o,
    input logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame_i,
    // Program credit per die
    output logic [NUM_DIES-1:0] prog_credit_o,
    output logic [COUNT_W-1:0] free_frames_o,
    output logic [COUNT_W-1:0] prog_frames_o,
    // Buffer ECC events, one bit per bank: a corrected word, a double-bit error (pulses)
    output logic [CFG.buf_banks-1:0] ecc_corr_o,
    output logic [CFG.buf_banks-1:0] ecc_err_o
);

  // Unpacked arrays of the unit's ports
  logic req_valid_a[NUM_PORTS];
  logic req_ready_a[NUM_PORTS];
  buf_req_t req_a[NUM_PORTS];
  logic rsp_valid_a[NUM_PORTS];
  buf_rsp_t rsp_a[NUM_PORTS];
  logic alloc_req_a[NUM_ALLOC];
  logic alloc_two_a[NUM_ALLOC];
  logic alloc_gnt_a[NUM_ALLOC];
  logic free_valid_a[NUM_ALLOC];
  logic free_ready_a[NUM_ALLOC];
  logic [FRAME_W-1:0] free_frame_a[NUM_ALLOC];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : gen_unpack0
    assign req_valid_a[i] = req_valid_i[i];
    assign req_ready_o[i] = req_ready_a[i];
    assign req_a[i] = req_i[i];
    assign rsp_valid_o[i] = rsp_valid_a[i];
    assign rsp_o[i] = rsp_a[i];
  end

  for (genvar i = 0; i < NUM_ALLOC; i++) begin : gen_unpack1
    assign alloc_req_a[i]  = alloc_req_i[i];
    assign alloc_two_a[i]  = alloc_two_i[i];
    assign alloc_gnt_o[i]  = alloc_gnt_a[i];
    assign free_valid_a[i] = free_valid_i[i];
    assign free_ready_o[i] = free_ready_a[i];
    assign free_frame_a[i] = free_frame_i[i];
  end

  idn_bufmgr #(
      .CFG(CFG),
      .NUM_PORTS(NUM_PORTS),
      .NUM_ALLOC(NUM_ALLOC),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_a),
      .req_ready_o(req_ready_a),
      .req_i(req_a),
      .rsp_valid_o(rsp_valid_a),
      .rsp_o(rsp_a),
      .alloc_req_i(alloc_req_a),
      .alloc_two_i(alloc_two_a),
      .alloc_die_i(alloc_die_i),
      .alloc_gnt_o(alloc_gnt_a),
      .alloc_frame_o(alloc_frame_o),
      .free_valid_i(free_valid_a),
      .free_ready_o(free_ready_a),
      .free_frame_i(free_frame_a),
      .prog_credit_o(prog_credit_o),
      .free_frames_o(free_frames_o),
      .prog_frames_o(prog_frames_o),
      .ecc_corr_o(ecc_corr_o),
      .ecc_err_o(ecc_err_o)
  );

endmodule
