// idn_corr: correction and check. Takes the Chien stream (positions, then one done entry
// per context), the lane check data (computed CRC of the received data and metadata, the
// received CRC field) and the job record written at context allocation. Per open context
// it merges the error bits of one buffer word into a mask (a context's positions descend,
// so each buffer word of a sector is read, flipped and written once: no read-after-write
// hazard), adds x^(L-1-i+32) mod G to the computed CRC for each corrected data or
// metadata bit i (a constant table of x^(64a+32) mod G, a shift by 0..63 and a constant
// reduction), flips the stored CRC for each corrected CRC-field bit and counts the bits.
// At the done entry it decides ERASED (job zero count at or below the threshold; no bits
// are flipped), UNCORR (Chien fail), CRC_ERR, CLEAN or CORRECTED, and queues the response
// behind the sector's last buffer write.
// Pipeline: accept and RAM read -> table and shift -> reduce, merge, decide -> op FIFO ->
// buffer read -> buffer write -> response FIFO (once the write is accepted). Latency of a
// done entry with no pending word: 6 cycles to rsp_valid_o; with one, add the buffer read
// latency and the write acceptance.
// Handshakes: valid/ready on chk, Chien stream, buffer requests and responses out;
// job_valid_i is an event; buffer read data returns in order and is always accepted
// (reads in flight are limited to the read data FIFO space).
module idn_corr #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type codec_job_t = logic,
    parameter type codec_rsp_t = logic,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter type lane_chk_t = logic,
    parameter type chien_out_t = logic
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Registers (erased threshold)
    input  idn_enc_pkg::idn_regs_t                                   regs_i,
    // Job record of a decode context, written when the context is allocated
    input  logic                                                     job_valid_i,
    input  logic                   [idn_cfg_pkg::CODEC_CTX_BITS-1:0] job_ctx_i,
    input  codec_job_t                                               job_i,
    // Check data from the lanes
    input  logic                                                     chk_valid_i,
    output logic                                                     chk_ready_o,
    input  lane_chk_t                                                chk_i,
    // Chien search stream
    input  logic                                                     cs_valid_i,
    output logic                                                     cs_ready_o,
    input  chien_out_t                                               cs_i,
    // Buffer port
    output logic                                                     buf_req_valid_o,
    input  logic                                                     buf_req_ready_i,
    output buf_req_t                                                 buf_req_o,
    input  logic                                                     buf_rsp_valid_i,
    input  buf_rsp_t                                                 buf_rsp_i,
    // Sector result
    output logic                                                     rsp_valid_o,
    input  logic                                                     rsp_ready_i,
    output codec_rsp_t                                               rsp_o,
    output logic                   [idn_cfg_pkg::CODEC_CTX_BITS-1:0] rsp_ctx_o
);

  localparam int unsigned CTX_W = idn_cfg_pkg::CODEC_CTX_BITS;
  localparam int unsigned NCTX = 1 << CTX_W;
  localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned WORD_W = idn_cfg_pkg::word_bits(CFG);
  localparam int unsigned WB = CFG.axi_data_bits;  // buffer word bits
  localparam int unsigned LWB = $clog2(WB);
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_POLY = 32'h04C1_1DB7;  // x^32 implied
  localparam int unsigned L = 8 * (CFG.sector_bytes + CFG.meta_bytes);
  localparam int unsigned POS_W = 16;  // chien_out_t.pos
  localparam int unsigned SH_MAX = 64;  // shift step of the table
  localparam int unsigned LSH = $clog2(SH_MAX);
  localparam int unsigned NTAB = (L + SH_MAX - 1) / SH_MAX;
  localparam int unsigned SHW = CRC_W + SH_MAX - 1;  // shifted remainder bits
  localparam int unsigned NOPEN = CFG.chien_engines;  // contexts open at once
  localparam int unsigned CNT_W = 8;
  localparam int unsigned OP_DEP = 4;
  localparam int unsigned RD_DEP = 4;  // reads in flight
  localparam int unsigned IF_DEP = RD_DEP + 2;
  localparam int unsigned FIN_DEP = 2;
  localparam int unsigned RD_CNT_W = $clog2(RD_DEP + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_corr: invalid configuration");
  end
  if ($bits(
          codec_job_t
      ) <= 1 || $bits(
          codec_rsp_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1 || $bits(
          lane_chk_t
      ) <= 1 || $bits(
          chien_out_t
      ) <= 1) begin : gen_type_check
    $error("idn_corr: every type parameter must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // CRC constants: TAB[a] = x^(64 a + 32) mod G, RED[k] = x^k mod G for k = 32 .. SHW-1.
  // ---------------------------------------------------------------------------------------
  typedef logic [NTAB-1:0][CRC_W-1:0] tab_t;
  typedef logic [SHW-1:0][CRC_W-1:0] red_t;

  function automatic logic [CRC_W-1:0] crc_xmod(input logic [CRC_W-1:0] v);
    return {v[CRC_W-2:0], 1'b0} ^ (v[CRC_W-1] ? CRC_W'(CRC_POLY) : CRC_W'(0));
  endfunction

  function automatic tab_t crc_tab();
    tab_t             r;
    logic [CRC_W-1:0] v;
    v = CRC_W'(CRC_POLY);
    for (int unsigned a = 0; a < NTAB; a++) begin
      r[a] = v;
      for (int unsigned s = 0; s < SH_MAX; s++) begin
        v = crc_xmod(v);
      end
    end
    return r;
  endfunction

  function automatic red_t crc_red();
    red_t             r;
    logic [CRC_W-1:0] v;
    v = CRC_W'(1);
    for (int unsigned k = 0; k < SHW; k++) begin
      r[k] = v;
      v    = crc_xmod(v);
    end
    return r;
  endfunction

  localparam tab_t CRC_TAB = crc_tab();
  localparam red_t CRC_RED = crc_red();

  // ---------------------------------------------------------------------------------------
  // Context records: job (tag, slot, sector, erased) and check data, in RAMs by ctx.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    logic [SEC_W-1:0]  sector;
    logic              erased;
  } job_rec_t;

  typedef struct packed {
    logic [CRC_W-1:0] calc;
    logic [CRC_W-1:0] stored;
  } chk_rec_t;

  job_rec_t             job_wr;
  job_rec_t             job_rd;
  chk_rec_t             chk_wr;
  chk_rec_t             chk_rd;
  logic     [ NCTX-1:0] chk_present_q;
  logic                 cs_take;
  logic                 fin_clear;
  logic     [CTX_W-1:0] fin_clear_ctx;

  always_comb begin
    job_wr        = '0;
    job_wr.tag    = job_i.tag;
    job_wr.slot   = job_i.slot;
    job_wr.sector = job_i.sector;
    job_wr.erased = (job_i.zero_count <= regs_i.erased_thresh);
    chk_wr        = '0;
    chk_wr.calc   = chk_i.crc_calc;
    chk_wr.stored = chk_i.crc_stored;
  end

  idn_ram_2p #(
      .DEPTH(NCTX),
      .WIDTH($bits(job_rec_t))
  ) u_job_ram (
      .clk_i    (clk_i),
      .wr_en_i  (job_valid_i),
      .wr_addr_i(job_ctx_i),
      .wr_data_i(job_wr),
      .rd_en_i  (cs_take),
      .rd_addr_i(cs_i.ctx),
      .rd_data_o(job_rd)
  );

  idn_ram_2p #(
      .DEPTH(NCTX),
      .WIDTH($bits(chk_rec_t))
  ) u_chk_ram (
      .clk_i    (clk_i),
      .wr_en_i  (chk_valid_i),
      .wr_addr_i(chk_i.ctx),
      .wr_data_i(chk_wr),
      .rd_en_i  (cs_take),
      .rd_addr_i(cs_i.ctx),
      .rd_data_o(chk_rd)
  );

  assign chk_ready_o = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Stage 1: accepted Chien entry. A done entry waits until its check data is stored.
  // ---------------------------------------------------------------------------------------
  logic                 adv;
  logic                 p1_valid_q;
  chien_out_t           p1_q;
  logic                 p2_valid_q;
  chien_out_t           p2_q;
  job_rec_t             p2_job_q;
  chk_rec_t             p2_chk_q;
  logic       [SHW-1:0] p2_shift_q;

  assign cs_ready_o = adv && (!cs_i.done || chk_present_q[cs_i.ctx]);
  assign cs_take    = cs_valid_i && cs_ready_o;

  // Stage 1 to 2: table entry and shift of u = L-1-i = 64 a + b.
  logic [POS_W-1:0] p1_u;
  logic [CRC_W-1:0] p1_tab;
  logic [  SHW-1:0] p1_shift;

  assign p1_u     = POS_W'(L - 1) - p1_q.pos;
  assign p1_tab   = (32'(p1_u >> LSH) < NTAB) ? CRC_TAB[p1_u>>LSH] : '0;
  assign p1_shift = SHW'(p1_tab) << p1_u[LSH-1:0];

  // ---------------------------------------------------------------------------------------
  // Stage 3: reduction, open-context table, decision.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [CTX_W-1:0]  ctx;
    logic              has_word;
    logic [WORD_W-1:0] word;
    logic [WB-1:0]     mask;
    logic [CRC_W-1:0]  delta;
    logic [CRC_W-1:0]  flip;
    logic [CNT_W-1:0]  count;
  } open_t;

  typedef struct packed {
    logic              rmw;
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic [WB-1:0]     mask;
    logic              fin;
    logic [CTX_W-1:0]  ctx;
    codec_rsp_t        rsp;
  } op_t;

  open_t [ NOPEN-1:0] open_q;
  open_t [ NOPEN-1:0] open_d;
  logic  [ CRC_W-1:0] p2_delta;
  logic  [ NOPEN-1:0] hit;
  logic  [ NOPEN-1:0] free_ent;
  logic  [ NOPEN-1:0] alloc;
  logic  [ NOPEN-1:0] sel;
  open_t              cur;
  logic               p2_in_msg;
  logic               p2_in_crc;
  logic  [WORD_W-1:0] p2_word;
  logic  [   LWB-1:0] p2_bit;
  logic  [ POS_W-1:0] p2_crc_idx;
  logic               op_push;
  op_t                op_in;
  logic               op_in_ready;
  logic               crc_ok;

  for (genvar r = 0; r < CRC_W; r++) begin : gen_reduce
    logic [SHW-1:0] red_mask;
    for (genvar k = 0; k < SHW; k++) begin : gen_red_bit
      if (k < CRC_W) begin : gen_low
        assign red_mask[k] = (k == r);
      end else begin : gen_high
        assign red_mask[k] = CRC_RED[k][r];
      end
    end
    assign p2_delta[r] = ^(p2_shift_q & red_mask);
  end

  // Codeword bit i: buffer word i / WB; within the word byte (i/8) mod (WB/8), bit 7 - i%8.
  assign p2_word    = WORD_W'(p2_q.pos >> LWB);
  assign p2_bit     = {p2_q.pos[LWB-1:3], ~p2_q.pos[2:0]};
  assign p2_in_msg  = (32'(p2_q.pos) < L);
  assign p2_in_crc  = (32'(p2_q.pos) >= L) && (32'(p2_q.pos) < L + CRC_W);
  assign p2_crc_idx = p2_q.pos - POS_W'(L);

  for (genvar e = 0; e < NOPEN; e++) begin : gen_hit
    assign hit[e]      = open_q[e].valid && (open_q[e].ctx == p2_q.ctx);
    assign free_ent[e] = !open_q[e].valid;
  end
  assign alloc = (hit != '0) ? '0 : (free_ent & (~free_ent + 1'b1));
  assign sel   = (hit != '0) ? hit : alloc;

  always_comb begin
    cur = '0;
    for (int unsigned e = 0; e < NOPEN; e++) begin
      if (hit[e]) begin
        cur = open_q[e];
      end
    end
  end

  assign crc_ok = ((p2_chk_q.calc ^ cur.delta) == (p2_chk_q.stored ^ cur.flip));

  // Operation for the buffer and response path. A position that leaves its word flushes
  // the word's mask; a done entry flushes the last word and finishes the sector.
  always_comb begin
    op_in            = '0;
    op_in.slot       = p2_job_q.slot;
    op_in.word       = cur.word;
    op_in.mask       = cur.mask;
    op_in.ctx        = p2_q.ctx;
    op_in.rsp.mode   = idn_enc_pkg::CODEC_DEC;
    op_in.rsp.tag    = p2_job_q.tag;
    op_in.rsp.slot   = p2_job_q.slot;
    op_in.rsp.sector = p2_job_q.sector;
    if (p2_job_q.erased) begin
      op_in.rsp.status = idn_enc_pkg::SEC_ERASED;
    end else if (p2_q.fail) begin
      op_in.rsp.status = idn_enc_pkg::SEC_UNCORR;
    end else if (!crc_ok) begin
      op_in.rsp.status = idn_enc_pkg::SEC_CRC_ERR;
    end else if (cur.count == '0) begin
      op_in.rsp.status = idn_enc_pkg::SEC_CLEAN;
    end else begin
      op_in.rsp.status = idn_enc_pkg::SEC_CORRECTED;
    end
    op_in.rsp.corrected = p2_job_q.erased ? '0 : cur.count;
    op_in.fin = p2_q.done;
    op_in.rmw = cur.has_word && !p2_job_q.erased && (p2_q.done || (cur.word != p2_word));
  end

  assign op_push = p2_valid_q && (op_in.fin || op_in.rmw);
  // Stall the pipeline while the op FIFO is full and an entry waits in the last stage
  // (conservative: also when that entry would push nothing; keeps the path short).
  assign adv     = !(p2_valid_q && !op_in_ready);

  always_comb begin
    open_t nxt;
    nxt = cur;
    if (p2_q.done) begin
      nxt = '0;
    end else begin
      nxt.valid = 1'b1;
      nxt.ctx   = p2_q.ctx;
      if (cur.has_word && cur.word == p2_word) begin
        nxt.mask = cur.mask | (WB'(1) << p2_bit);
      end else begin
        nxt.mask = WB'(1) << p2_bit;
      end
      nxt.has_word = 1'b1;
      nxt.word     = p2_word;
      nxt.count    = cur.count + 1'b1;
      if (p2_in_msg) begin
        nxt.delta = cur.delta ^ p2_delta;
      end
      if (p2_in_crc) begin
        nxt.flip = cur.flip ^ (CRC_W'(1) << (CRC_W - 1 - 32'(p2_crc_idx)));
      end
    end
    open_d = open_q;
    for (int unsigned e = 0; e < NOPEN; e++) begin
      if (p2_valid_q && adv && sel[e]) begin
        open_d[e] = nxt;
      end
    end
  end

  assign fin_clear     = p2_valid_q && adv && p2_q.done;
  assign fin_clear_ctx = p2_q.ctx;

  // ---------------------------------------------------------------------------------------
  // Pipeline registers.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q    <= 1'b0;
      p2_valid_q    <= 1'b0;
      open_q        <= '0;
      chk_present_q <= '0;
    end else begin
      if (adv) begin
        p1_valid_q <= cs_take;
        p2_valid_q <= p1_valid_q;
      end
      open_q <= open_d;
      for (int unsigned c = 0; c < NCTX; c++) begin
        if (chk_valid_i && (32'(chk_i.ctx) == c)) begin
          chk_present_q[c] <= 1'b1;
        end else if (fin_clear && (32'(fin_clear_ctx) == c)) begin
          chk_present_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      if (cs_take) begin
        p1_q <= cs_i;
      end
      if (p1_valid_q) begin
        p2_q       <= p1_q;
        p2_job_q   <= job_rd;
        p2_chk_q   <= chk_rd;
        p2_shift_q <= p1_shift;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer read-modify-write and responses, in order of the op FIFO.
  // ---------------------------------------------------------------------------------------
  logic                               op_valid;
  logic                               op_pop;
  op_t                                op_head;
  logic                               if_in_ready;
  logic                               if_valid;
  logic                               if_pop;
  op_t                                if_head;
  logic                               rd_valid;
  logic                               rd_in_ready;
  logic                               rd_pop;
  buf_rsp_t                           rd_data;
  logic                               fin_push;
  logic                               fin_in_ready;
  logic       [         RD_CNT_W-1:0] rd_resv_q;
  logic                               wr_want;
  logic                               wr_go;
  logic                               rd_want;
  logic                               rd_go;
  logic                               breq_valid;
  logic                               req_valid_q;
  logic                               req_fin_q;
  buf_req_t                           req_q;
  logic                               req_fin_go;
  logic                               fin_only;
  logic                               fin_only_go;
  logic                               breq_ready;
  buf_req_t                           breq;
  codec_rsp_t                         fin_rsp;
  logic       [            CTX_W-1:0] fin_ctx;
  logic       [ $clog2(OP_DEP+1)-1:0] op_count;
  logic       [ $clog2(IF_DEP+1)-1:0] if_count;
  logic       [ $clog2(RD_DEP+1)-1:0] rd_count;
  logic       [$clog2(FIN_DEP+1)-1:0] fin_count;

  typedef struct packed {
    codec_rsp_t       rsp;
    logic [CTX_W-1:0] ctx;
  } fin_t;

  fin_t fin_in;
  fin_t fin_out;
  fin_t req_fin_data_q;

  idn_fifo_sync #(
      .T    (op_t),
      .DEPTH(OP_DEP)
  ) u_op_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (op_push),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_valid),
      .out_ready_i(op_pop),
      .out_data_o (op_head),
      .count_o    (op_count)
  );

  // Ops whose read is issued (or that need none), in order.
  idn_fifo_sync #(
      .T    (op_t),
      .DEPTH(IF_DEP)
  ) u_inflight_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (op_pop),
      .in_ready_o (if_in_ready),
      .in_data_i  (op_head),
      .out_valid_o(if_valid),
      .out_ready_i(if_pop),
      .out_data_o (if_head),
      .count_o    (if_count)
  );

  // Read data; space is reserved when the read is issued.
  idn_fifo_sync #(
      .T    (buf_rsp_t),
      .DEPTH(RD_DEP)
  ) u_rdata_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_rsp_valid_i),
      .in_ready_o (rd_in_ready),
      .in_data_i  (buf_rsp_i),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_data),
      .count_o    (rd_count)
  );

  // The buffer request is a register loaded when empty or taken. Writes go first: they
  // retire ops and free read data space. A sector's response is queued only when its last
  // write is accepted by the buffer, so the data is in place before the sector is
  // released; while such a write waits, no other response is queued (the write reserved
  // its response FIFO entry when it was loaded).
  assign breq_ready = !req_valid_q || buf_req_ready_i;
  assign req_fin_go = req_valid_q && req_fin_q && buf_req_ready_i;
  assign wr_want    = if_valid && if_head.rmw && rd_valid &&
                      (!if_head.fin || (fin_in_ready && !(req_valid_q && req_fin_q)));
  assign wr_go = wr_want && breq_ready;
  assign rd_want = op_valid && op_head.rmw && if_in_ready && (32'(rd_resv_q) < RD_DEP);
  assign rd_go = rd_want && breq_ready && !wr_want;
  assign op_pop = op_valid && (op_head.rmw ? rd_go : if_in_ready);
  assign fin_only = if_valid && !if_head.rmw && if_head.fin;
  assign fin_only_go = fin_only && fin_in_ready && !(req_valid_q && req_fin_q);
  assign if_pop = if_valid && (if_head.rmw ? wr_go : (!if_head.fin || fin_only_go));
  assign rd_pop = wr_go;

  assign fin_push = req_fin_go || fin_only_go;
  assign fin_in = req_fin_go ? req_fin_data_q : '{rsp: if_head.rsp, ctx: if_head.ctx};

  always_comb begin
    breq       = '0;
    breq.we    = wr_want;
    breq.slot  = wr_want ? if_head.slot : op_head.slot;
    breq.word  = wr_want ? if_head.word : op_head.word;
    breq.wdata = rd_data.rdata ^ if_head.mask;
  end

  assign breq_valid = wr_want || rd_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_fin_q   <= 1'b0;
    end else if (breq_ready) begin
      req_valid_q <= wr_go || rd_go;
      req_fin_q   <= wr_go && if_head.fin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_go || rd_go) begin
      req_q          <= breq;
      req_fin_data_q <= '{rsp: if_head.rsp, ctx: if_head.ctx};
    end
  end

  assign buf_req_valid_o = req_valid_q;
  assign buf_req_o       = req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_resv_q <= '0;
    end else if (rd_go && !rd_pop) begin
      rd_resv_q <= rd_resv_q + 1'b1;
    end else if (rd_pop && !rd_go) begin
      rd_resv_q <= rd_resv_q - 1'b1;
    end
  end

  idn_fifo_sync #(
      .T    (fin_t),
      .DEPTH(FIN_DEP)
  ) u_fin_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fin_push),
      .in_ready_o (fin_in_ready),
      .in_data_i  (fin_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (fin_out),
      .count_o    (fin_count)
  );

  assign fin_rsp   = fin_out.rsp;
  assign fin_ctx   = fin_out.ctx;
  assign rsp_o     = fin_rsp;
  assign rsp_ctx_o = fin_ctx;

  // Register, job and Chien entry fields that the decision does not need.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, job_i, chk_i, breq_valid, op_count, if_count, rd_count,
                           fin_count, p2_q.count, p2_crc_idx};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_open_context_available :
  assert property (@(posedge clk_i) (p2_valid_q && !p2_q.done) |-> (sel != '0));
  assert_open_select_onehot :
  assert property (@(posedge clk_i) $onehot0(sel));
  assert_read_data_never_overflows :
  assert property (@(posedge clk_i) buf_rsp_valid_i |-> rd_in_ready);
  assert_read_reservation_bounded :
  assert property (@(posedge clk_i) 32'(rd_resv_q) <= RD_DEP);
  assert_rmw_has_data :
  assert property (@(posedge clk_i) wr_go |-> rd_valid);
  assert_response_fifo_never_overflows :
  assert property (@(posedge clk_i) fin_push |-> fin_in_ready);
  assert_one_response_source :
  assert property (@(posedge clk_i) !(req_fin_go && fin_only_go));
  assert_cs_valid_held_until_ready :
  assert property (@(posedge clk_i) (cs_valid_i && !cs_ready_o) |=> cs_valid_i);
  assert_buf_req_valid_held_until_ready :
  assert property (@(posedge clk_i) (buf_req_valid_o && !buf_req_ready_i) |=> buf_req_valid_o);
  assert_rsp_valid_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> rsp_valid_o);
  assert_position_inside_slot :
  assert property (@(posedge clk_i)
    (p2_valid_q && !p2_q.done) |-> (32'(p2_q.pos >> LWB) < idn_cfg_pkg::slot_words(
      CFG
  )));
`endif

endmodule
