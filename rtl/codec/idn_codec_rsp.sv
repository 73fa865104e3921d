// idn_codec_rsp: response side of the codec. Encode completions of the lanes merge
// round-robin and read their context's record (tag, slot, sector, written at dispatch);
// raw jobs answer at once through a short FIFO (SEC_DONE), and so do decode jobs whose
// sequence number did not pair with their records, or came in their channel's flush
// (SEC_PAIR_ERR, corrected PAIR_MISMATCH or PAIR_FLUSHED); the correction unit's
// responses, the encode responses and the raw responses merge round-robin into the
// output register. A context is released (ctx_release_o) when its response enters the
// output register: every unit has finished with it by then.
// Latency: encode completion to rsp_valid_o 3 cycles, raw job 3, correction response 2.
// Handshakes: valid/ready on every input and on rsp; rec_valid_i is an event.
module idn_codec_rsp #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type codec_job_t = logic,
    parameter type codec_rsp_t = logic
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Context record of an encode job, written at dispatch
    input  logic                                         rec_valid_i,
    input  logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] rec_ctx_i,
    input  codec_job_t                                   rec_job_i,
    // Raw jobs, and decode jobs that did not pair (answered SEC_PAIR_ERR)
    input  logic                                         raw_valid_i,
    output logic                                         raw_ready_o,
    input  codec_job_t                                   raw_job_i,
    input  logic                                         raw_flush_i,
    // Encode completions of the lanes
    input  logic       [            CFG.codec_lanes-1:0] encd_valid_i,
    output logic       [            CFG.codec_lanes-1:0] encd_ready_o,
    input  logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] encd_ctx_i       [CFG.codec_lanes],
    input  logic                                         encd_buf_ecc_i   [CFG.codec_lanes],
    // Responses of the correction unit
    input  logic                                         corr_valid_i,
    output logic                                         corr_ready_o,
    input  codec_rsp_t                                   corr_rsp_i,
    input  logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] corr_ctx_i,
    // Sector results
    output logic                                         rsp_valid_o,
    input  logic                                         rsp_ready_i,
    output codec_rsp_t                                   rsp_o,
    // Context released
    output logic                                         ctx_release_o,
    output logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] ctx_release_idx_o
);

  localparam int unsigned NLANE = CFG.codec_lanes;
  localparam int unsigned LANE_W = idn_cfg_pkg::clog2_min1(NLANE);
  localparam int unsigned CTX_W = idn_cfg_pkg::CODEC_CTX_BITS;
  // Contexts: one per sector in the codec, and every such sector holds a buffer slot, so
  // the buffer's sector count bounds them below the context field's range.
  localparam int unsigned NCTX = (CFG.buf_sectors < (1 << CTX_W)) ? CFG.buf_sectors : (1 << CTX_W);
  localparam int unsigned NCTX_W = idn_cfg_pkg::clog2_min1(NCTX);  // context RAM address
  localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned RAW_DEP = 2;
  localparam int unsigned NUM_RSP_SRC = 3;  // response sources
  localparam int unsigned RS_CORR = 0;
  localparam int unsigned RS_ENC = 1;
  localparam int unsigned RS_RAW = 2;
  localparam int unsigned RSP_SRC_W = idn_cfg_pkg::clog2_min1(NUM_RSP_SRC);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_codec_rsp: invalid configuration");
  end
  if ($bits(codec_job_t) <= 1 || $bits(codec_rsp_t) <= 1) begin : gen_type_check
    $error("idn_codec_rsp: every type parameter must be overridden");
  end

  // A response with the context it frees.
  typedef struct packed {
    codec_rsp_t       rsp;
    logic             has_ctx;
    logic [CTX_W-1:0] ctx;
  } rsp_src_t;

  // ---------------------------------------------------------------------------------------
  // Encode completions: the context record gives tag, slot and sector.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    logic [SEC_W-1:0]  sector;
  } enc_rec_t;

  // An encode completion: its context and whether a read of the sector saw a double-bit
  // buffer error.
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             buf_ecc;
  } enc_done_t;

  logic                    encd_merge_valid;
  logic                    encd_merge_ready;
  enc_done_t               encd_lane         [NLANE];
  enc_done_t               encd_merge;
  logic       [ CTX_W-1:0] encd_merge_ctx;
  logic       [LANE_W-1:0] encd_merge_idx;
  logic                    enc_rsp_valid_q;
  logic       [ CTX_W-1:0] enc_rsp_ctx_q;
  logic                    enc_rsp_buf_ecc_q;
  logic                    enc_rsp_ready;
  enc_rec_t                enc_wr;
  enc_rec_t                enc_rd;
  codec_rsp_t              enc_rsp;

  for (genvar l = 0; l < NLANE; l++) begin : gen_encd_lane
    assign encd_lane[l].ctx     = encd_ctx_i[l];
    assign encd_lane[l].buf_ecc = encd_buf_ecc_i[l];
  end

  idn_stream_arb #(
      .T(enc_done_t),
      .N(NLANE)
  ) u_encd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (encd_valid_i),
      .in_ready_o (encd_ready_o),
      .in_data_i  (encd_lane),
      .out_valid_o(encd_merge_valid),
      .out_ready_i(encd_merge_ready),
      .out_data_o (encd_merge),
      .out_idx_o  (encd_merge_idx)
  );

  assign encd_merge_ctx   = encd_merge.ctx;

  assign enc_wr           = '{tag: rec_job_i.tag, slot: rec_job_i.slot, sector: rec_job_i.sector};
  assign encd_merge_ready = !enc_rsp_valid_q || enc_rsp_ready;

  // The record is read when the completion is taken; the read data holds until the next
  // completion is taken, which is not before this response has left.
  idn_ram_2p #(
      .DEPTH(NCTX),
      .WIDTH($bits(enc_rec_t))
  ) u_enc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (rec_valid_i),
      .wr_addr_i(rec_ctx_i[NCTX_W-1:0]),
      .wr_data_i(enc_wr),
      .rd_en_i  (encd_merge_valid && encd_merge_ready),
      .rd_addr_i(encd_merge_ctx[NCTX_W-1:0]),
      .rd_data_o(enc_rd)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_rsp_valid_q <= 1'b0;
    end else if (encd_merge_ready) begin
      enc_rsp_valid_q <= encd_merge_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (encd_merge_valid && encd_merge_ready) begin
      enc_rsp_ctx_q     <= encd_merge_ctx;
      enc_rsp_buf_ecc_q <= encd_merge.buf_ecc;
    end
  end

  always_comb begin
    enc_rsp           = '0;
    enc_rsp.mode      = idn_enc_pkg::CODEC_ENC;
    enc_rsp.tag       = enc_rd.tag;
    enc_rsp.slot      = enc_rd.slot;
    enc_rsp.sector    = enc_rd.sector;
    enc_rsp.status    = enc_rsp_buf_ecc_q ? idn_enc_pkg::SEC_BUF_ECC : idn_enc_pkg::SEC_DONE;
    enc_rsp.corrected = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Raw jobs answer at once; a decode job on this path did not pair with its records.
  // ---------------------------------------------------------------------------------------
  codec_rsp_t                         raw_rsp_in;
  logic                               raw_valid;
  logic                               raw_ready;
  codec_rsp_t                         raw_rsp;
  logic       [$clog2(RAW_DEP+1)-1:0] raw_count;

  always_comb begin
    raw_rsp_in = '0;
    raw_rsp_in.mode = raw_job_i.mode;
    raw_rsp_in.tag = raw_job_i.tag;
    raw_rsp_in.slot = raw_job_i.slot;
    raw_rsp_in.sector = raw_job_i.sector;
    raw_rsp_in.status    = (raw_job_i.mode == idn_enc_pkg::CODEC_DEC) ?
        idn_enc_pkg::SEC_PAIR_ERR : idn_enc_pkg::SEC_DONE;
    // A decode job answered here during its channel's flush is no pairing mismatch: the
    // answer says so, and the front end reads the sector again.
    raw_rsp_in.corrected = (raw_job_i.mode == idn_enc_pkg::CODEC_DEC && raw_flush_i) ?
        idn_enc_pkg::PAIR_FLUSHED : idn_enc_pkg::PAIR_MISMATCH;
  end

  idn_fifo_sync #(
      .T    (codec_rsp_t),
      .DEPTH(RAW_DEP)
  ) u_raw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (raw_valid_i),
      .in_ready_o (raw_ready_o),
      .in_data_i  (raw_rsp_in),
      .out_valid_o(raw_valid),
      .out_ready_i(raw_ready),
      .out_data_o (raw_rsp),
      .count_o    (raw_count)
  );

  // ---------------------------------------------------------------------------------------
  // Response merge and output register.
  // ---------------------------------------------------------------------------------------
  logic     [NUM_RSP_SRC-1:0] rsp_src_valid;
  logic     [NUM_RSP_SRC-1:0] rsp_src_ready;
  rsp_src_t                   rsp_src         [NUM_RSP_SRC];
  logic                       rsp_merge_valid;
  logic                       rsp_merge_ready;
  rsp_src_t                   rsp_merge;
  logic     [  RSP_SRC_W-1:0] rsp_merge_idx;
  rsp_src_t                   rsp_out;

  assign rsp_src_valid[RS_CORR] = corr_valid_i;
  assign rsp_src[RS_CORR]       = '{rsp: corr_rsp_i, has_ctx: 1'b1, ctx: corr_ctx_i};
  assign corr_ready_o           = rsp_src_ready[RS_CORR];
  assign rsp_src_valid[RS_ENC]  = enc_rsp_valid_q;
  assign rsp_src[RS_ENC]        = '{rsp: enc_rsp, has_ctx: 1'b1, ctx: enc_rsp_ctx_q};
  assign enc_rsp_ready          = rsp_src_ready[RS_ENC];
  assign rsp_src_valid[RS_RAW]  = raw_valid;
  assign rsp_src[RS_RAW]        = '{rsp: raw_rsp, has_ctx: 1'b0, ctx: '0};
  assign raw_ready              = rsp_src_ready[RS_RAW];

  idn_stream_arb #(
      .T(rsp_src_t),
      .N(NUM_RSP_SRC)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_src_valid),
      .in_ready_o (rsp_src_ready),
      .in_data_i  (rsp_src),
      .out_valid_o(rsp_merge_valid),
      .out_ready_i(rsp_merge_ready),
      .out_data_o (rsp_merge),
      .out_idx_o  (rsp_merge_idx)
  );

  // A context is released when its response enters the output register: every unit has
  // finished with it by then.
  assign ctx_release_o     = rsp_merge_valid && rsp_merge_ready && rsp_merge.has_ctx;
  assign ctx_release_idx_o = rsp_merge.ctx;

  idn_stream_reg #(
      .T(rsp_src_t)
  ) u_rsp_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_merge_valid),
      .in_ready_o (rsp_merge_ready),
      .in_data_i  (rsp_merge),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_out)
  );

  assign rsp_o = rsp_out.rsp;

  // Job fields the responses do not carry; context bits above the record RAM address.
  logic unused_signals;
  assign unused_signals = ^{encd_merge_idx, rsp_merge_idx, raw_count, rsp_out.has_ctx,
                            rsp_out.ctx, rec_job_i, raw_job_i, rec_ctx_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes
  assert_rsp_valid_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> rsp_valid_o);
  assert_rsp_payload_stable :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> $stable(rsp_o));
  assert_raw_path_raw_or_unpaired :
  assert property (@(posedge clk_i) raw_valid_i |->
                   raw_job_i.mode inside {idn_enc_pkg::CODEC_RAW, idn_enc_pkg::CODEC_DEC});
  assert_corr_valid_held_until_ready :
  assert property (@(posedge clk_i) (corr_valid_i && !corr_ready_o) |=> corr_valid_i);
  for (genvar l = 0; l < NLANE; l++) begin : gen_encd_assert
    assert_encd_valid_held_until_ready :
    assert property (@(posedge clk_i) (encd_valid_i[l] && !encd_ready_o[l]) |=> encd_valid_i[l]);
  end
`endif

endmodule
