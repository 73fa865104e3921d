// xor_if: the ports of idn_xor as the bench drives and samples them (the XOR parity
// chapter, "Unit idn_xor"). The bench drives inputs after the falling edge and samples at the
// rising edge.
interface xor_if
  import idn_dv_cfg_pkg::*;
  import xor_tb_pkg::*;
(
    input logic clk
);
  logic                          rst_n;
  // Commands and responses (front end side).
  logic                          cmd_valid;
  logic                          cmd_ready;
  xor_cmd_t                      cmd;
  logic                          rsp_valid;
  logic                          rsp_ready;
  xor_rsp_t                      rsp;
  // Taps: the DMA's buffer writes and the codec's encode jobs.
  logic                          tap_valid;
  buf_req_t                      tap;
  logic                          enc_valid;
  codec_job_t                    enc;
  // The unit's buffer port.
  logic                          breq_valid;
  logic                          breq_ready;
  buf_req_t                      breq;
  logic                          brsp_valid;
  buf_rsp_t                      brsp;
  // Status.
  logic                          init_done;
  logic       [ NUM_STRIPES-1:0] stripe_open;
  logic       [ NUM_STRIPES-1:0] stripe_closing;
  logic       [ NUM_STRIPES-1:0] stripe_broken;
  logic       [NUM_REBUILDS-1:0] rebuild_busy;
  logic                          parity_done;
  logic                          sector_rebuilt;
  logic                          err;
endinterface
