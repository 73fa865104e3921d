// idn_codec_lane_ctrl: controller of one codec lane around idn_bch_encsyn. Encode jobs:
// reads the data words of the slot, appends the metadata (the job's, or with meta_in_slot
// the bytes the DMA wrote at byte sector_bytes of the slot, read after the data) and the
// CRC-32 of data and metadata, feeds the message to the lane and writes metadata, CRC,
// parity and zero pad from byte sector_bytes to the slot end. A sector whose reads return a
// word with a double-bit buffer error completes with enc_done_buf_ecc_o set. Receive banks
// pass through to idn_bch_encsyn; a record queue gives the sequence number of the
// syndromes at its output (syn_seq_o), and a bank's flush (rx_flush_i) has its sectors'
// syndromes dropped. Buffer words are split into lane words by a gearbox (byte 0 of lane
// word k at byte k * lane_bytes). Reads in flight plus words in the receive FIFO never
// exceed RX_WORDS (buffer responses cannot be stalled); writes have priority on the port,
// and the port request is a register (payload stable until ready).
// Latency: first buffer request valid 2 cycles after the job; a lane word reaches the lane
// one cycle after its buffer word is at the receive FIFO head; metadata from the slot adds
// one cycle per metadata buffer word; syn_o as idn_bch_encsyn; enc_done when the last
// write is accepted.
// Throughput: one lane word per cycle within and between sectors (the lane holds the input
// for PAR_WORDS(t) cycles per sector for its parity phase).
// Handshakes: valid/ready on job, buffer request, rx, syn and enc_done; rsp has no ready.
module idn_codec_lane_ctrl #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   codec_job_t = logic,
    parameter  type                   syn_t       = logic,
    parameter  type                   buf_req_t   = logic,
    parameter  type                   buf_rsp_t   = logic,
    // Channels served by the lane, one receive bank each
    localparam int unsigned           BANKS       = CFG.num_channels / CFG.codec_lanes,
    localparam int unsigned           BANK_W      = idn_cfg_pkg::clog2_min1(BANKS)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Encode jobs with their codec context
    input  logic                                         job_valid_i,
    output logic                                         job_ready_o,
    input  codec_job_t                                   job_i,
    input  logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] job_ctx_i,
    // Buffer port
    output logic                                         buf_req_valid_o,
    input  logic                                         buf_req_ready_i,
    output buf_req_t                                     buf_req_o,
    input  logic                                         buf_rsp_valid_i,
    input  buf_rsp_t                                     buf_rsp_i,
    // Receive streams of the lane's channels, one bank each
    input  logic                                         rx_valid_i        [BANKS],
    output logic                                         rx_ready_o        [BANKS],
    input  logic       [              CFG.lane_bits-1:0] rx_data_i         [BANKS],
    input  logic                                         rx_first_i        [BANKS],
    input  logic                                         rx_last_i         [BANKS],
    input  logic       [        idn_cfg_pkg::T_BITS-1:0] rx_t_i            [BANKS],
    input  logic       [   idn_cfg_pkg::RX_SEQ_BITS-1:0] rx_seq_i          [BANKS],
    // Flush of a bank: its sectors' syndromes are dropped (level)
    input  logic                                         rx_flush_i        [BANKS],
    // Syndromes of a received sector, its bank and its sequence number
    output logic                                         syn_valid_o,
    input  logic                                         syn_ready_i,
    output syn_t                                         syn_o,
    output logic       [                     BANK_W-1:0] syn_bank_o,
    output logic       [   idn_cfg_pkg::RX_SEQ_BITS-1:0] syn_seq_o,
    // Encode finished: metadata, CRC and parity written to the slot
    output logic                                         enc_done_valid_o,
    input  logic                                         enc_done_ready_i,
    output logic       [idn_cfg_pkg::CODEC_CTX_BITS-1:0] enc_done_ctx_o,
    output logic                                         enc_done_buf_ecc_o
);

  import idn_bch_tables_pkg::*;

  localparam int unsigned GF_M = CFG.gf_m;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_BITS = idn_cfg_pkg::T_BITS;
  localparam int unsigned CTX_BITS = idn_cfg_pkg::CODEC_CTX_BITS;
  localparam int unsigned CRC_BITS = 8 * idn_cfg_pkg::CRC_BYTES;
  localparam int unsigned LANE = CFG.lane_bits;
  localparam int unsigned LANE_B = LANE / 8;
  localparam int unsigned BUF_W = CFG.axi_data_bits;
  localparam int unsigned BUF_B = BUF_W / 8;
  localparam int unsigned RATIO = BUF_W / LANE;  // lane words per buffer word
  localparam int unsigned K_W = idn_cfg_pkg::clog2_min1(RATIO);
  localparam int unsigned META_W = 8 * CFG.meta_bytes;
  localparam int unsigned TAIL_W = META_W + CRC_BITS;  // metadata and CRC field
  localparam int unsigned DATA_BW = CFG.sector_bytes / BUF_B;  // data buffer words
  localparam int unsigned META_BW = (CFG.meta_bytes + BUF_B - 1) / BUF_B;  // metadata words
  localparam int unsigned MW_W = $clog2(META_BW + 1);
  localparam int unsigned DATA_LW = CFG.sector_bytes / LANE_B;  // data lane words
  localparam int unsigned TAIL_LW = TAIL_W / LANE;
  localparam int unsigned MSG_LW = DATA_LW + TAIL_LW;
  localparam int unsigned PW_MAX = (idn_cfg_pkg::parity_bits(T_MAX, GF_M) + LANE - 1) / LANE;
  localparam int unsigned LW_W = $clog2(MSG_LW + PW_MAX + 1);
  localparam int unsigned PW_W = $clog2(PW_MAX + 1);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned WORD_W = idn_cfg_pkg::word_bits(CFG);
  localparam int unsigned TI_W = idn_cfg_pkg::clog2_min1(TAIL_LW);
  // Receive FIFO depth in buffer words: read-ahead for a read latency of about
  // RX_LAT_COVER cycles at one lane word per cycle, and no more, because words queued ahead
  // add to the decode latency measured from the last buffer answer.
  localparam int unsigned RX_LAT_COVER = 12;
  localparam int unsigned RX_WORDS = 1 + (RX_LAT_COVER + RATIO - 1) / RATIO;
  localparam int unsigned RXC_W = $clog2(RX_WORDS + 1);
  localparam bit IS_M14 = (GF_M == GF_M_M14);
  localparam logic [CRC_BITS-1:0] CRC_INIT = '1;
  localparam int unsigned SINFO_DEP = 2;  // sectors queued between intake and lane words
  localparam int unsigned DONE_DEP = 2;  // encode completions queued
  localparam int unsigned SINFO_CNT_W = $clog2(SINFO_DEP + 1);
  localparam int unsigned DONE_CNT_W = $clog2(DONE_DEP + 1);

  // ---------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------
  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_codec_lane_ctrl: invalid configuration");
  end
  if ($bits(
          codec_job_t
      ) <= 1 || $bits(
          syn_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1) begin : gen_type_check
    $error("idn_codec_lane_ctrl: every struct type parameter must be overridden");
  end
  // The first metadata lane word carries no CRC byte, so the CRC register has settled over
  // the data before the lane word that carries the CRC field is built.
  if ((BUF_W % LANE) != 0 || (TAIL_W % LANE) != 0 || META_W < LANE ||
      (CFG.sector_bytes % BUF_B) != 0) begin : gen_layout_check
    $error("idn_codec_lane_ctrl: sector layout does not fit the lane and buffer words");
  end

  // Parity word count and bits used in the final word, per t (constant tables).
  function automatic logic [T_MAX:0][PW_W-1:0] words_table();
    logic [T_MAX:0][PW_W-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = PW_W'(IS_M14 ? PAR_WORDS_M14[t] : PAR_WORDS_M13[(t<=T_MAX_M13)?t : 0]);
    end
    return tab;
  endfunction

  localparam logic [T_MAX:0][PW_W-1:0] WORDS_TAB = words_table();

  // ---------------------------------------------------------------------------------------
  // Job intake. A job enters when the read issuer is idle and the lane, stream and write
  // queues have room; the three queues keep sector order.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [META_W-1:0] meta;
    logic              meta_in_slot;  // metadata from the slot, read after the data words
  } stream_info_t;

  logic                    job_fire;
  logic         [PW_W-1:0] job_pw;
  logic                    lane_start_valid;
  logic                    lane_start_ready;
  logic                    sinfo_ready;
  logic                    winfo_ready;
  stream_info_t            sinfo_in;
  logic                    rd_active_q;

  logic                    unused_job_fields;

  // Mode, tag, sector and zero count belong to other stages of the codec.
  assign unused_job_fields = ^{job_i.mode, job_i.tag, job_i.sector, job_i.zero_count};

  always_comb begin
    job_pw = '0;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      if (job_i.t == T_BITS'(t)) begin
        job_pw = WORDS_TAB[t];
      end
    end
  end

  assign lane_start_valid      = job_valid_i && !rd_active_q && sinfo_ready && winfo_ready;
  assign job_ready_o           = !rd_active_q && sinfo_ready && winfo_ready && lane_start_ready;
  assign job_fire              = job_valid_i && job_ready_o;

  assign sinfo_in.meta         = job_i.meta;
  assign sinfo_in.meta_in_slot = job_i.meta_in_slot;

  // ---------------------------------------------------------------------------------------
  // Read issuer and buffer port. The request register is loaded only when empty or taken.
  // ---------------------------------------------------------------------------------------
  logic     [    SLOT_W-1:0] rd_slot_q;
  logic     [    WORD_W-1:0] rd_word_q;
  logic     [    WORD_W-1:0] rd_last_q;
  logic     [    WORD_W-1:0] rd_last_d;
  logic     [     RXC_W-1:0] rx_used_q;
  logic                      rx_pop;
  logic                      port_load;
  logic                      pick_wr;
  logic                      pick_rd;
  logic                      req_valid_q;
  logic                      req_final_q;
  buf_req_t                  req_q;
  buf_req_t                  req_d;
  logic                      wr_valid;
  logic                      wr_final;
  logic     [  CTX_BITS-1:0] wr_ctx;
  logic     [  CTX_BITS-1:0] req_ctx_q;
  logic     [    WORD_W-1:0] wr_word;
  logic     [    SLOT_W-1:0] wr_slot;
  logic     [     BUF_W-1:0] wr_data;
  logic                      done_push;
  logic                      done_ready;
  logic     [DONE_CNT_W-1:0] done_count;

  assign port_load = !req_valid_q || buf_req_ready_i;
  assign pick_wr   = wr_valid && (!wr_final || done_ready);
  // A word leaving the receive FIFO in this cycle frees its space for this cycle's read.
  assign pick_rd   = !pick_wr && rd_active_q && ((rx_used_q < RXC_W'(RX_WORDS)) || rx_pop);

  always_comb begin
    req_d       = '0;
    req_d.we    = pick_wr;
    req_d.slot  = pick_wr ? wr_slot : rd_slot_q;
    req_d.word  = pick_wr ? wr_word : rd_word_q;
    req_d.wdata = pick_wr ? wr_data : '0;
  end

  // Metadata in the slot: the metadata buffer words are read right after the data.
  assign rd_last_d = job_i.meta_in_slot ? WORD_W'(DATA_BW + META_BW - 1) : WORD_W'(DATA_BW - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_slot_q   <= '0;
      rd_word_q   <= '0;
      rd_last_q   <= '0;
    end else if (job_fire) begin
      rd_active_q <= 1'b1;
      rd_slot_q   <= job_i.slot;
      rd_word_q   <= '0;
      rd_last_q   <= rd_last_d;
    end else if (port_load && pick_rd) begin
      rd_word_q <= rd_word_q + 1'b1;
      if (rd_word_q == rd_last_q) begin
        rd_active_q <= 1'b0;
      end
    end
  end

  // Reads in flight plus words held in the receive FIFO.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_used_q <= '0;
    end else if ((port_load && pick_rd) && !rx_pop) begin
      rx_used_q <= rx_used_q + 1'b1;
    end else if (rx_pop && !(port_load && pick_rd)) begin
      rx_used_q <= rx_used_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_final_q <= 1'b0;
    end else if (port_load) begin
      req_valid_q <= pick_wr || pick_rd;
      req_final_q <= pick_wr && wr_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_load) begin
      req_q <= req_d;
    end
  end

  assign buf_req_valid_o = req_valid_q;
  assign buf_req_o       = req_q;
  assign done_push       = req_valid_q && buf_req_ready_i && req_final_q;

  // ---------------------------------------------------------------------------------------
  // Receive FIFO and gearbox. Each word keeps its double-bit error flag.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [BUF_W-1:0] data;
    logic             ecc_err;
  } rx_word_t;

  logic                 rx_in_ready;
  logic                 rx_valid;
  rx_word_t             rx_in;
  rx_word_t             rx_word;
  logic     [RXC_W-1:0] rx_count;
  logic     [  K_W-1:0] lane_k_q;
  logic     [ LANE-1:0] gear_word;

  assign rx_in.data    = buf_rsp_i.rdata;
  assign rx_in.ecc_err = buf_rsp_i.ecc_err;

  idn_fifo_sync #(
      .T    (rx_word_t),
      .DEPTH(RX_WORDS)
  ) u_rx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_rsp_valid_i),
      .in_ready_o (rx_in_ready),
      .in_data_i  (rx_in),
      .out_valid_o(rx_valid),
      .out_ready_i(rx_pop),
      .out_data_o (rx_word),
      .count_o    (rx_count)
  );

  assign gear_word = rx_word.data[lane_k_q*LANE+:LANE];

  // ---------------------------------------------------------------------------------------
  // Lane-word stream: data from the gearbox, then metadata and CRC from the job.
  // ---------------------------------------------------------------------------------------
  stream_info_t                sinfo;
  logic                        sinfo_valid;
  logic                        sinfo_pop;
  logic         [    LW_W-1:0] lw_idx_q;
  logic                        lw_valid_q;
  logic         [    LANE-1:0] lw_data_q;
  logic                        lw_last_q;
  logic                        lw_is_data_q;
  logic                        lw_enc_tail_q;
  logic                        lw_first_q;
  logic                        lw_fire;
  logic                        lw_load;
  logic                        src_is_tail;
  logic         [    TI_W-1:0] tail_idx;
  logic                        src_avail;
  logic                        src_last;
  logic         [    LANE-1:0] src_word;
  logic         [CRC_BITS-1:0] crc_q;
  logic         [CRC_BITS-1:0] crc_data_next;
  logic         [CRC_BITS-1:0] crc_meta_next;
  logic         [CRC_BITS-1:0] enc_crc;
  logic         [  TAIL_W-1:0] enc_tail;
  logic                        lane_in_valid;
  logic                        lane_in_ready;
  logic                        acc_tail_ready;
  logic                        meta_ready;
  logic                        meta_take;
  logic         [    MW_W-1:0] meta_words_q;
  logic         [  META_W-1:0] meta_slot_q;
  logic         [  META_W-1:0] meta;
  logic                        sec_ecc_q;
  logic                        sec_ecc_d;

  assign tail_idx    = TI_W'(lw_idx_q - LW_W'(DATA_LW));
  assign src_is_tail = (lw_idx_q >= LW_W'(DATA_LW));
  assign src_last    = (lw_idx_q == LW_W'(MSG_LW - 1));
  // The tail words wait for the metadata words of the slot, when the sector has them.
  assign meta_ready  = !sinfo.meta_in_slot || (meta_words_q == MW_W'(META_BW));
  assign src_avail   = sinfo_valid && (src_is_tail ? meta_ready : rx_valid);
  assign lw_load     = (!lw_valid_q || lw_fire) && src_avail;
  assign sinfo_pop   = lw_load && src_last;
  // Metadata words leave the receive FIFO once every data lane word has been taken.
  assign meta_take   = sinfo_valid && src_is_tail && !meta_ready && rx_valid;
  // The buffer word is released after its last lane word.
  assign rx_pop      = (lw_load && !src_is_tail && (lane_k_q == K_W'(RATIO - 1))) || meta_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_words_q <= '0;
    end else if (sinfo_pop) begin
      meta_words_q <= '0;
    end else if (meta_take) begin
      meta_words_q <= meta_words_q + 1'b1;
    end
  end

  // Metadata word w holds metadata bits from w BUF_W, as many as are left.
  for (genvar w = 0; w < META_BW; w++) begin : gen_meta_slot
    localparam int unsigned LO = w * BUF_W;
    localparam int unsigned BITS = (META_W - LO < BUF_W) ? META_W - LO : BUF_W;
    always_ff @(posedge clk_i) begin
      if (meta_take && (meta_words_q == MW_W'(w))) begin
        meta_slot_q[LO+:BITS] <= rx_word.data[BITS-1:0];
      end
    end
  end

  assign meta = sinfo.meta_in_slot ? meta_slot_q : sinfo.meta;

  // Double-bit buffer error in any word of the sector (data or metadata).
  always_comb begin
    sec_ecc_d = sec_ecc_q;
    if (rx_pop && rx_word.ecc_err) begin
      sec_ecc_d = 1'b1;
    end
    if (sinfo_pop) begin
      sec_ecc_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_ecc_q <= 1'b0;
    end else begin
      sec_ecc_q <= sec_ecc_d;
    end
  end

  // Metadata bytes 0.., then the CRC of data and metadata, most significant byte first.
  idn_crc32_par #(
      .DATA_BITS(META_W)
  ) u_crc_meta (
      .data_i(meta),
      .crc_i (crc_q),
      .crc_o (crc_meta_next)
  );

  assign enc_crc  = ~crc_meta_next;
  assign enc_tail = {enc_crc[7:0], enc_crc[15:8], enc_crc[23:16], enc_crc[31:24], meta};
  assign src_word = src_is_tail ? enc_tail[tail_idx*LANE+:LANE] : gear_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_idx_q   <= '0;
      lane_k_q   <= '0;
      lw_valid_q <= 1'b0;
    end else begin
      if (lw_load) begin
        lw_idx_q <= src_last ? '0 : lw_idx_q + 1'b1;
        if (rx_pop) begin
          lane_k_q <= '0;
        end else if (!src_is_tail) begin
          lane_k_q <= lane_k_q + 1'b1;
        end
      end
      if (lw_load) begin
        lw_valid_q <= 1'b1;
      end else if (lw_fire) begin
        lw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lw_load) begin
      lw_data_q     <= src_word;
      lw_last_q     <= src_last;
      lw_first_q    <= (lw_idx_q == '0);
      lw_is_data_q  <= !src_is_tail;
      lw_enc_tail_q <= src_is_tail;
    end
  end

  assign lane_in_valid = lw_valid_q && (!lw_enc_tail_q || acc_tail_ready);
  assign lw_fire       = lane_in_valid && lane_in_ready;

  // CRC register over the data words, as they enter the lane.
  idn_crc32_par #(
      .DATA_BITS(LANE)
  ) u_crc_data (
      .data_i(lw_data_q),
      .crc_i (lw_first_q ? CRC_INIT : crc_q),
      .crc_o (crc_data_next)
  );

  always_ff @(posedge clk_i) begin
    if (lw_fire && lw_is_data_q) begin
      crc_q <= crc_data_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sector queue
  // ---------------------------------------------------------------------------------------
  logic [SINFO_CNT_W-1:0] sinfo_count;

  idn_fifo_sync #(
      .T    (stream_info_t),
      .DEPTH(SINFO_DEP)
  ) u_sinfo_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_fire),
      .in_ready_o (sinfo_ready),
      .in_data_i  (sinfo_in),
      .out_valid_o(sinfo_valid),
      .out_ready_i(sinfo_pop),
      .out_data_o (sinfo),
      .count_o    (sinfo_count)
  );

  // ---------------------------------------------------------------------------------------
  // Lane
  // ---------------------------------------------------------------------------------------
  logic            par_valid;
  logic            par_ready;
  logic [LANE-1:0] par_data;
  logic            par_last;
  logic            lane_rx_ready  [BANKS];
  logic            lane_syn_valid;
  logic            lane_syn_ready;

  idn_bch_encsyn #(
      .CFG  (CFG),
      .syn_t(syn_t)
  ) u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(lane_start_valid),
      .start_ready_o(lane_start_ready),
      .start_t_i    (job_i.t),
      .in_valid_i   (lane_in_valid),
      .in_ready_o   (lane_in_ready),
      .in_data_i    (lw_data_q),
      .in_last_i    (lw_last_q),
      .par_valid_o  (par_valid),
      .par_ready_i  (par_ready),
      .par_data_o   (par_data),
      .par_last_o   (par_last),
      .rx_valid_i   (rx_valid_i),
      .rx_ready_o   (lane_rx_ready),
      .rx_data_i    (rx_data_i),
      .rx_first_i   (rx_first_i),
      .rx_last_i    (rx_last_i),
      .rx_t_i       (rx_t_i),
      .syn_valid_o  (lane_syn_valid),
      .syn_ready_i  (lane_syn_ready),
      .syn_o        (syn_o),
      .syn_bank_o   (syn_bank_o)
  );

  // ---------------------------------------------------------------------------------------
  // Record queue: bank and sequence number of each sector from the grant of its last word
  // to its syndromes' handshake. The lane's syndrome path (input register, residue
  // register, output register) keeps grant order, so the head belongs to the syndromes at
  // the lane's output. A flushed bank's entries are marked; a marked head's syndromes are
  // taken and dropped. A flushed bank sends no word while its flush is high, so no entry of
  // it is pushed while it is marked.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SEQ_W = idn_cfg_pkg::RX_SEQ_BITS;
  localparam int unsigned SQ_DEP = 4;  // last-word step, residue and output register, +1
  localparam int unsigned SQ_W = $clog2(SQ_DEP);

  logic [SQ_DEP-1:0]             sq_valid_q;
  logic [SQ_DEP-1:0]             sq_drop_q;
  logic [SQ_DEP-1:0][BANK_W-1:0] sq_bank_q;
  logic [SQ_DEP-1:0][ SEQ_W-1:0] sq_seq_q;
  logic [  SQ_W-1:0]             sq_wr_q;
  logic [  SQ_W-1:0]             sq_rd_q;
  logic                          sq_push;
  logic                          sq_pop;
  logic [BANK_W-1:0]             sq_push_bank;
  logic [ SEQ_W-1:0]             sq_push_seq;
  logic [ BANKS-1:0]             bank_last_take;
  logic                          sq_head_drop;

  for (genvar b = 0; b < BANKS; b++) begin : gen_rx_ready
    assign rx_ready_o[b]     = lane_rx_ready[b];
    assign bank_last_take[b] = rx_valid_i[b] && lane_rx_ready[b] && rx_last_i[b];
  end

  // The lane grants one bank per cycle (one-hot): AND-OR select of its bank and number.
  always_comb begin
    sq_push_bank = '0;
    sq_push_seq  = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      sq_push_bank = sq_push_bank | (BANK_W'(b) & {BANK_W{bank_last_take[b]}});
      sq_push_seq  = sq_push_seq | (rx_seq_i[b] & {SEQ_W{bank_last_take[b]}});
    end
  end

  assign sq_push        = (bank_last_take != '0);
  assign sq_head_drop   = sq_drop_q[sq_rd_q];
  assign sq_pop         = lane_syn_valid && lane_syn_ready;
  assign syn_valid_o    = lane_syn_valid && !sq_head_drop;
  assign lane_syn_ready = sq_head_drop || syn_ready_i;
  assign syn_seq_o      = sq_seq_q[sq_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= '0;
      sq_drop_q  <= '0;
      sq_wr_q    <= '0;
      sq_rd_q    <= '0;
    end else begin
      for (int unsigned e = 0; e < SQ_DEP; e++) begin
        if (sq_valid_q[e] && rx_flush_i[(BANKS>1)?sq_bank_q[e] : 0]) begin
          sq_drop_q[e] <= 1'b1;
        end
      end
      if (sq_pop) begin
        sq_valid_q[sq_rd_q] <= 1'b0;
        sq_rd_q             <= sq_rd_q + 1'b1;
      end
      if (sq_push) begin
        sq_valid_q[sq_wr_q] <= 1'b1;
        sq_drop_q[sq_wr_q]  <= 1'b0;
        sq_wr_q             <= sq_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_push) begin
      sq_bank_q[sq_wr_q] <= sq_push_bank;
      sq_seq_q[sq_wr_q]  <= sq_push_seq;
    end
  end

  // ---------------------------------------------------------------------------------------
  // ENC write assembly (metadata, CRC, parity, zero pad to the slot end)
  // ---------------------------------------------------------------------------------------
  logic winfo_push;
  logic wr_ready;
  logic tail_take;

  assign winfo_push = job_fire;
  assign tail_take  = lw_fire && lw_enc_tail_q;
  assign wr_ready   = port_load && (!wr_final || done_ready);

  idn_codec_enc_wr #(
      .CFG(CFG)
  ) u_enc_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sec_valid_i    (winfo_push),
      .sec_ready_o    (winfo_ready),
      .sec_slot_i     (job_i.slot),
      .sec_ctx_i      (job_ctx_i),
      .sec_par_words_i(job_pw),
      .tail_ready_o   (acc_tail_ready),
      .tail_take_i    (tail_take),
      .tail_data_i    (lw_data_q),
      .par_valid_i    (par_valid),
      .par_ready_o    (par_ready),
      .par_data_i     (par_data),
      .par_last_i     (par_last),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_slot_o      (wr_slot),
      .wr_word_o      (wr_word),
      .wr_data_o      (wr_data),
      .wr_final_o     (wr_final),
      .wr_ctx_o       (wr_ctx)
  );

  // ---------------------------------------------------------------------------------------
  // Encode completion. The buffer error flag of a sector is queued when its message has
  // been read (sector order, as the writes) and joins the completion at its last write;
  // the sectors between the two are held in the write assembly, so its depth bounds them.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ECC_DEP = 4;  // sector depth of idn_codec_enc_wr

  typedef struct packed {
    logic [CTX_BITS-1:0] ctx;
    logic                buf_ecc;
  } done_t;

  logic                          ecc_in_ready;
  logic                          ecc_valid;
  logic                          ecc_flag;
  logic  [$clog2(ECC_DEP+1)-1:0] ecc_count;
  done_t                         done_in;
  done_t                         done_out;

  always_ff @(posedge clk_i) begin
    if (port_load && pick_wr) begin
      req_ctx_q <= wr_ctx;
    end
  end

  idn_fifo_sync #(
      .T    (logic),
      .DEPTH(ECC_DEP)
  ) u_ecc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sinfo_pop),
      .in_ready_o (ecc_in_ready),
      .in_data_i  (sec_ecc_q),
      .out_valid_o(ecc_valid),
      .out_ready_i(done_push),
      .out_data_o (ecc_flag),
      .count_o    (ecc_count)
  );

  assign done_in.ctx     = req_ctx_q;
  assign done_in.buf_ecc = ecc_flag;

  idn_fifo_sync #(
      .T    (done_t),
      .DEPTH(DONE_DEP)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_push),
      .in_ready_o (done_ready),
      .in_data_i  (done_in),
      .out_valid_o(enc_done_valid_o),
      .out_ready_i(enc_done_ready_i),
      .out_data_o (done_out),
      .count_o    (done_count)
  );

  assign enc_done_ctx_o     = done_out.ctx;
  assign enc_done_buf_ecc_o = done_out.buf_ecc;

  logic unused_ecc_count;
  assign unused_ecc_count = ^ecc_count;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Jobs, buffer port and receive space
  assert_job_is_enc :
  assert property (job_valid_i |-> job_i.mode == idn_enc_pkg::CODEC_ENC);
  assert_job_valid_held_until_ready :
  assert property (job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ) && $stable(
      job_ctx_i
  ));
  assert_syn_held_until_ready :
  assert property (syn_valid_o && !syn_ready_i && !rx_flush_i[(BANKS>1)?syn_bank_o : 0]
                   |=> syn_valid_o && $stable(
      syn_o
  ) && $stable(
      syn_seq_o
  ));
  // Record queue
  assert_record_queue_never_overflows :
  assert property (sq_push |-> !sq_valid_q[sq_wr_q] || sq_pop && (sq_wr_q == sq_rd_q));
  assert_record_for_every_syndrome :
  assert property (lane_syn_valid |-> sq_valid_q[sq_rd_q]);
  assert_record_bank_matches :
  assert property (lane_syn_valid |-> sq_bank_q[sq_rd_q] == syn_bank_o);
  assert_one_last_word_per_cycle :
  assert property ($onehot0(bank_last_take));
  assert_job_t_in_range :
  assert property (job_valid_i |-> job_i.t >= T_BITS'(CFG.t_min) && job_i.t <= T_BITS'(T_MAX));
  assert_buf_req_held_until_ready :
  assert property (buf_req_valid_o && !buf_req_ready_i |=> buf_req_valid_o && $stable(buf_req_o));
  assert_rx_fifo_never_overflows :
  assert property (buf_rsp_valid_i |-> rx_in_ready);
  assert_rx_space_accounted :
  assert property (rx_count <= rx_used_q);
  assert_no_read_beyond_rx_space :
  assert property (port_load && pick_rd && !rx_pop |-> rx_used_q < RXC_W'(RX_WORDS));
  assert_lane_start_taken_with_job :
  assert property (lane_start_valid && lane_start_ready |-> job_fire);
  assert_done_push_has_room :
  assert property (done_push |-> done_ready);
  assert_done_queue_bounded :
  assert property (32'(done_count) <= DONE_DEP);
  assert_stream_queue_bounded :
  assert property (32'(sinfo_count) <= SINFO_DEP);
  assert_enc_done_held_until_ready :
  assert property (enc_done_valid_o && !enc_done_ready_i |=> enc_done_valid_o && $stable(
      enc_done_ctx_o
  ) && $stable(
      enc_done_buf_ecc_o
  ));
  assert_ecc_flag_queue_never_overflows :
  assert property (sinfo_pop |-> ecc_in_ready);
  assert_ecc_flag_present_at_completion :
  assert property (done_push |-> ecc_valid);
  assert_metadata_words_only_from_slot :
  assert property (meta_take |-> sinfo.meta_in_slot && meta_words_q < MW_W'(META_BW));
`endif

endmodule
