// codec_if: every port of idn_codec as testbench signals. The buffer ports of the lanes
// and of the correction unit are one array here: index 0..L-1 the lanes, index L the
// correction port; the top connects them to the separate DUT ports.
// Timing convention of the bench: drivers change inputs at the falling edge, and every
// component samples one time unit later, when the design's combinational outputs have
// settled; a handshake seen then completes at the next rising edge (edge_no + 1).
interface codec_if (
    input logic clk_i
);

  import codec_tb_pkg::*;

  logic                   rst_ni;
  longint                 edge_no;
  idn_enc_pkg::idn_regs_t regs;

  // Decode (and raw) job inputs, one per channel
  logic                   dec_job_valid [NUM_DEC_PORTS];
  logic                   dec_job_ready [NUM_DEC_PORTS];
  codec_job_t             dec_job       [NUM_DEC_PORTS];

  // Encode job input
  logic                   enc_job_valid;
  logic                   enc_job_ready;
  codec_job_t             enc_job;

  // Responses
  logic                   rsp_valid;
  logic                   rsp_ready;
  codec_rsp_t             rsp;

  // Buffer ports: lanes, then the correction port
  logic                   buf_req_valid [NUM_BUF_PORTS];
  logic                   buf_req_ready [NUM_BUF_PORTS];
  buf_req_t               buf_req       [NUM_BUF_PORTS];
  logic                   buf_rsp_valid [NUM_BUF_PORTS];
  buf_rsp_t               buf_rsp       [NUM_BUF_PORTS];

  // Receive streams driven by a test (codec_rx_driver, rx_man set) in place of the bench
  // top's streamer, which streams a job's slot before offering the job; the codec's
  // stream ready; the receive-stream flush request and its acknowledge, per decode port.
  logic                   rx_man        [NUM_DEC_PORTS];
  logic                   rx_man_valid  [NUM_DEC_PORTS];
  rx_strm_t               rx_man_strm   [NUM_DEC_PORTS];
  logic                   rx_strm_ready [NUM_DEC_PORTS];
  logic                   rx_flush      [NUM_DEC_PORTS];
  logic                   rx_flush_ack  [NUM_DEC_PORTS];

  initial edge_no = 0;

  always @(posedge clk_i) begin
    edge_no <= edge_no + 1;
  end

  // Wait for the next drive point (falling edge).
  task automatic drive_point();
    @(negedge clk_i);
  endtask

  // Sample point: one time unit after the drive point.
  task automatic sample_point();
    #1;
  endtask

endinterface
