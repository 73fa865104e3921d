// idn_xor: XOR parity across dies (doc/units/xor.rst). Accumulates the data and metadata
// of a stripe's data pages as the DMA writes them into the buffer (tap) and as their
// encode jobs leave (address records), reads the parity page out into the parity
// program's frame, and rebuilds a page from the corrected sectors of the stripe's other
// pages.
// Structure: idn_xor_tap (taps to accumulate operations), idn_xor_ctrl (commands, stripe
// and rebuild state, job and response queues), idn_xor_engine (jobs on the buffer port),
// two idn_xor_rmw (the accumulator RAM and the address-record RAM).
// Latency: a tap word of cycle t is in the accumulator for every job of a command accepted
// in t+1 or later; commands take effect at their handshake; see the chapter for the jobs.
// Throughput: one tap word and one encode job per cycle, never stalled; one accumulator
// operation per cycle, taps first.
// Handshakes: cmd, rsp and the buffer port valid/ready; taps and buffer read data without
// ready. After reset no command is taken until init_done_o (both RAMs cleared).
`include "idn_typedef.svh"
`include "idn_xor_typedef.svh"

module idn_xor #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   xor_cmd_t   = logic,
    parameter  type                   xor_rsp_t   = logic,
    parameter  type                   buf_req_t   = logic,
    parameter  type                   buf_rsp_t   = logic,
    parameter  type                   codec_job_t = logic,
    localparam int unsigned           STRIPES     = idn_xor_pkg::stripes(CFG),
    localparam int unsigned           REBUILDS    = idn_xor_pkg::REBUILDS
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Commands from the front end and responses
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  xor_cmd_t                  cmd_i,
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output xor_rsp_t                  rsp_o,
    // Buffer writes of the DMA's H2B port, as accepted by the buffer
    input  logic                      tap_valid_i,
    input  buf_req_t                  tap_i,
    // Encode jobs, as accepted by the codec
    input  logic                      enc_valid_i,
    input  codec_job_t                enc_i,
    // Buffer port of the unit
    output logic                      buf_req_valid_o,
    input  logic                      buf_req_ready_i,
    output buf_req_t                  buf_req_o,
    input  logic                      buf_rsp_valid_i,
    input  buf_rsp_t                  buf_rsp_i,
    // Status
    output logic                      init_done_o,
    output logic       [ STRIPES-1:0] stripe_open_o,
    output logic       [ STRIPES-1:0] stripe_closing_o,
    output logic       [ STRIPES-1:0] stripe_broken_o,
    output logic       [REBUILDS-1:0] rebuild_busy_o,
    output logic                      parity_done_o,
    output logic                      sector_rebuilt_o,
    output logic                      err_o
);

  import idn_cfg_pkg::*;

  localparam int unsigned FRAMES = num_frames(CFG);
  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned DATA_BITS = CFG.axi_data_bits;
  localparam int unsigned IDX_BITS = idn_enc_pkg::XOR_IDX_BITS;
  localparam int unsigned ACC_WORDS = idn_xor_pkg::acc_words(CFG);
  localparam int unsigned ACC_BITS = clog2_min1(ACC_WORDS);
  localparam int unsigned META_WORDS = idn_xor_pkg::meta_words(CFG);
  localparam int unsigned META_BITS = clog2_min1(META_WORDS);
  localparam int unsigned META_WIDTH = 8 * CFG.meta_bytes;

  if (!idn_xor_pkg::xor_cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_xor: invalid configuration");
  end
  if ($bits(
          xor_cmd_t
      ) <= 1 || $bits(
          xor_rsp_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1 || $bits(
          codec_job_t
      ) <= 1) begin : gen_type_check
    $error("idn_xor: every struct type parameter must be overridden");
  end

  `IDN_XOR_TYPEDEF(CFG)

  // ---------------------------------------------------------------------------------------
  // Wires between the sub-units.
  // ---------------------------------------------------------------------------------------
  logic                  [    FRAMES-1:0] fr_bound;
  logic                  [  IDX_BITS-1:0] fr_stripe      [  FRAMES];
  logic                  [   SECTORS-1:0] failed         [REBUILDS];
  logic                                   job_valid;
  logic                                   job_ready;
  xor_job_t                               job;
  logic                                   done_valid;
  logic                                   done_ready;
  idn_enc_pkg::xor_rsp_e                  done_kind;
  xor_job_t                               done_job;
  logic                                   done_ecc;
  logic                                   done_wrote;

  logic                                   acc_a_valid;
  logic                  [  ACC_BITS-1:0] acc_a_addr;
  logic                  [ DATA_BITS-1:0] acc_a_data;
  logic                                   acc_b_valid;
  logic                                   acc_b_ready;
  logic                                   acc_b_clear;
  logic                  [  ACC_BITS-1:0] acc_b_addr;
  logic                  [ DATA_BITS-1:0] acc_b_data;
  logic                                   acc_rd_valid;
  logic                  [ DATA_BITS-1:0] acc_rd_data;
  logic                                   acc_init_done;

  logic                                   meta_a_valid;
  logic                  [ META_BITS-1:0] meta_a_addr;
  logic                  [META_WIDTH-1:0] meta_a_data;
  logic                                   meta_b_valid;
  logic                                   meta_b_ready;
  logic                  [ META_BITS-1:0] meta_b_addr;
  logic                                   meta_rd_valid;
  logic                  [META_WIDTH-1:0] meta_rd_data;
  logic                                   meta_init_done;

  assign init_done_o = acc_init_done && meta_init_done;

  // ---------------------------------------------------------------------------------------
  // Taps.
  // ---------------------------------------------------------------------------------------
  idn_xor_tap #(
      .CFG        (CFG),
      .buf_req_t  (buf_req_t),
      .codec_job_t(codec_job_t)
  ) u_tap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tap_valid_i (tap_valid_i),
      .tap_i       (tap_i),
      .enc_valid_i (enc_valid_i),
      .enc_i       (enc_i),
      .fr_bound_i  (fr_bound),
      .fr_stripe_i (fr_stripe),
      .acc_valid_o (acc_a_valid),
      .acc_addr_o  (acc_a_addr),
      .acc_data_o  (acc_a_data),
      .meta_valid_o(meta_a_valid),
      .meta_addr_o (meta_a_addr),
      .meta_data_o (meta_a_data)
  );

  // ---------------------------------------------------------------------------------------
  // Commands, state, queues.
  // ---------------------------------------------------------------------------------------
  idn_xor_ctrl #(
      .CFG      (CFG),
      .xor_cmd_t(xor_cmd_t),
      .xor_rsp_t(xor_rsp_t),
      .xor_job_t(xor_job_t)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_o),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_o           (rsp_o),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_kind_i     (done_kind),
      .done_job_i      (done_job),
      .done_ecc_i      (done_ecc),
      .done_wrote_i    (done_wrote),
      .failed_o        (failed),
      .fr_bound_o      (fr_bound),
      .fr_stripe_o     (fr_stripe),
      .stripe_open_o   (stripe_open_o),
      .stripe_closing_o(stripe_closing_o),
      .stripe_broken_o (stripe_broken_o),
      .rebuild_busy_o  (rebuild_busy_o),
      .parity_done_o   (parity_done_o),
      .sector_rebuilt_o(sector_rebuilt_o),
      .err_o           (err_o)
  );

  // ---------------------------------------------------------------------------------------
  // Jobs.
  // ---------------------------------------------------------------------------------------
  idn_xor_engine #(
      .CFG      (CFG),
      .xor_job_t(xor_job_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_kind_o    (done_kind),
      .done_job_o     (done_job),
      .done_ecc_o     (done_ecc),
      .done_wrote_o   (done_wrote),
      .failed_i       (failed),
      .acc_valid_o    (acc_b_valid),
      .acc_ready_i    (acc_b_ready),
      .acc_clear_o    (acc_b_clear),
      .acc_addr_o     (acc_b_addr),
      .acc_data_o     (acc_b_data),
      .acc_rd_valid_i (acc_rd_valid),
      .acc_rd_data_i  (acc_rd_data),
      .meta_valid_o   (meta_b_valid),
      .meta_ready_i   (meta_b_ready),
      .meta_addr_o    (meta_b_addr),
      .meta_rd_valid_i(meta_rd_valid),
      .meta_rd_data_i (meta_rd_data),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_req_o      (buf_req_o),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .buf_rsp_i      (buf_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // Accumulator RAM (one page per open stripe and per rebuild) and address-record RAM.
  // ---------------------------------------------------------------------------------------
  idn_xor_rmw #(
      .DEPTH(ACC_WORDS),
      .WIDTH(DATA_BITS)
  ) u_acc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (acc_a_valid),
      .a_addr_i   (acc_a_addr),
      .a_data_i   (acc_a_data),
      .b_valid_i  (acc_b_valid),
      .b_ready_o  (acc_b_ready),
      .b_clear_i  (acc_b_clear),
      .b_addr_i   (acc_b_addr),
      .b_data_i   (acc_b_data),
      .rd_valid_o (acc_rd_valid),
      .rd_data_o  (acc_rd_data),
      .init_done_o(acc_init_done)
  );

  idn_xor_rmw #(
      .DEPTH(META_WORDS < 2 ? 2 : META_WORDS),
      .WIDTH(META_WIDTH)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_valid_i  (meta_a_valid),
      .a_addr_i   (meta_a_addr),
      .a_data_i   (meta_a_data),
      .b_valid_i  (meta_b_valid),
      .b_ready_o  (meta_b_ready),
      .b_clear_i  (1'b1),
      .b_addr_i   (meta_b_addr),
      .b_data_i   ('0),
      .rd_valid_o (meta_rd_valid),
      .rd_data_o  (meta_rd_data),
      .init_done_o(meta_init_done)
  );

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_no_tap_before_init :
  assert property (@(posedge clk_i) !init_done_o |-> !acc_a_valid && !meta_a_valid);
  assert_cmd_ready_only_after_init :
  assert property (@(posedge clk_i) cmd_ready_o |-> init_done_o);
  assert_buf_req_held_until_ready :
  assert property (@(posedge clk_i)
    (buf_req_valid_o && !buf_req_ready_i) |=> (buf_req_valid_o && $stable(
      buf_req_o
  )));
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
`endif

endmodule
