// idn_dma_rd: read engine of the AXI DMA master. DESC_RD jobs read count descriptors at
// addr and return one dma_rd_rsp_t per descriptor, in order, last on the final one; H2B
// jobs read the scatter list from sg_off for len granules into slot words 0.. of the slot
// (with meta, then one granule from meta_off into the words that follow) and return one
// dma_rd_rsp_t after the job's last buffer word is accepted.
// Flow: job -> idn_dma_walk (bursts) -> AR register, one ID per burst from
// idn_dma_id_alloc; R beats (any interleaving across IDs, in order per ID) -> register
// slice -> per-ID context (job, slot, next word) -> buffer write port, or the descriptor
// reorder buffer idn_dma_desc_rob (DESC_RD). Several jobs are in flight: a new job
// starts as soon as the walker has issued the previous one's bursts.
// Latency: AR valid five cycles after the job handshake; an R beat reaches the buffer port
// one cycle after the R handshake. Throughput: one R beat per cycle.
// Ordering: H2B responses leave in completion order (any order between jobs); descriptor
// responses leave in job order through the reorder buffer. resp = worst AXI response seen
// (descriptors: worst of the job so far, so the last one carries the job's worst).
// Time-out: each burst is timed from the host's AR handshake to its last R beat (idn_dma_tmo).
// An H2B burst past the time-out ends its job (one response, SLVERR, timeout set) and
// quarantines the job's outstanding IDs, whose late beats are dropped; the job's bursts
// not yet issued are dropped without an AR. A descriptor burst past it marks its
// descriptors not yet written as timed out in the reorder buffer. A burst that waits for a
// free ID past the same bound (every ID held) ends its job in the same way (tmo_o not
// pulsed; id_stall_o instead), a descriptor fetch with its descriptors from that burst on.
// Job entries, IDs, timers and done FIFO: idn_dma_jobs.
// Handshakes: valid/ready everywhere; r_ready follows the buffer port for H2B beats.
module idn_dma_rd #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   axi_req_t    = logic,
    parameter  type                   dma_rd_req_t = logic,
    parameter  type                   dma_rd_rsp_t = logic,
    parameter  type                   buf_req_t    = logic,
    // Prescaler ticks per time-out (idn_dma_tmo); width of the host-side handshake count
    parameter  int unsigned           TMO_TICKS    = 8,
    parameter  int unsigned           ACC_BITS     = 7,
    localparam int unsigned           ID_BITS      = CFG.axi_id_bits,
    localparam int unsigned           DATA_BITS    = CFG.axi_data_bits
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Time-out prescaler tick (idn_dma), a pulse per transaction that timed out and one per
    // job ended by its wait for an ID (AXI_STALL_RID)
    input  logic                        tmo_tick_i,
    output logic                        tmo_o,
    // AR handshakes at the host side of idn_axi_cdc (binary, core domain): a burst's
    // response time-out starts once its address is counted there
    input  logic        [ ACC_BITS-1:0] ar_acc_i,
    output logic                        id_stall_o,
    // Jobs from the front end
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  dma_rd_req_t                 req_i,
    // Job and descriptor responses
    output logic                        rsp_valid_o,
    input  logic                        rsp_ready_i,
    output dma_rd_rsp_t                 rsp_o,
    // Buffer write port (H2B data)
    output logic                        bufw_req_valid_o,
    input  logic                        bufw_req_ready_i,
    output buf_req_t                    bufw_req_o,
    // AXI4 read channels: AR and r_ready in axi_req_o (its write-channel fields are zero),
    // AR ready and R from the bus
    output axi_req_t                    axi_req_o,
    input  logic                        ar_ready_i,
    input  logic                        r_valid_i,
    input  logic        [  ID_BITS-1:0] r_id_i,
    input  logic        [DATA_BITS-1:0] r_data_i,
    input  logic        [          1:0] r_resp_i,
    input  logic                        r_last_i
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_rd: invalid configuration");
  end
  // verilog_format: off (the formatter breaks $bits of a type onto several lines)
  localparam bit TYPES_SET = ($bits(axi_req_t) > 1) && ($bits(dma_rd_req_t) > 1) &&
                             ($bits(dma_rd_rsp_t) > 1) && ($bits(buf_req_t) > 1);
  // verilog_format: on
  if (!TYPES_SET) begin : gen_type_check
    $error("idn_dma_rd: every struct type parameter must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ADDR_BITS = CFG.axi_addr_bits;
  localparam int unsigned BEAT_BYTES = DATA_BITS / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned GRAN_SHIFT = $clog2(GRANULE_BYTES);
  localparam int unsigned NUM_IDS = CFG.axi_max_reads;
  localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS);
  // H2B jobs in flight: each holds a job-table entry until its response leaves; every
  // outstanding burst may belong to a different job.
  localparam int unsigned NUM_JOBS = (NUM_IDS < 2) ? 2 : NUM_IDS;
  localparam int unsigned JOB_BITS = $clog2(NUM_JOBS);
  localparam int unsigned SLOT_BITS = slot_bits(CFG);
  localparam int unsigned WORD_BITS = word_bits(CFG);
  localparam int unsigned OFF_BITS = sg_off_bits(CFG);
  localparam int unsigned SLOT_GRANS = slot_bytes(CFG) / GRANULE_BYTES;
  // Descriptor reorder buffer: whole descriptors of DESC_WORDS bus words each, enough
  // entries for every ring's prefetch and at least the largest count.
  localparam int unsigned DESC_WORDS = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned COUNT_BITS = 3;
  localparam int unsigned COUNT_MAX = (1 << COUNT_BITS) - 1;
  localparam int unsigned ROB_MIN = 1 << $clog2(CFG.num_rings * CFG.desc_prefetch);
  localparam int unsigned ROB_DESCS = (ROB_MIN < COUNT_MAX + 1) ? COUNT_MAX + 1 : ROB_MIN;
  localparam int unsigned ROB_WORDS = ROB_DESCS * DESC_WORDS;
  localparam int unsigned ROB_ABITS = $clog2(ROB_WORDS);
  localparam int unsigned DST_BITS = (WORD_BITS > ROB_ABITS) ? WORD_BITS : ROB_ABITS;
  localparam int unsigned DESC_SHIFT = $clog2(DESC_WORDS);
  localparam int unsigned DBITS = $clog2(ROB_DESCS);
  // Walker output widths.
  localparam int unsigned GADDR_BITS = HOST_ADDR_BITS - GRAN_SHIFT;
  localparam int unsigned BEAT_BITS = 9;
  localparam int unsigned LEN_BITS = 8;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

  if (COUNT_BITS != $bits(req_i.count)) begin : gen_count_check
    $error("idn_dma_rd: descriptor count width differs from dma_rd_req_t");
  end

  // What an H2B response carries from its job.
  typedef struct packed {
    logic [$bits(req_i.tag)-1:0] tag;
    logic [1:0]                  ring;
    logic [SLOT_BITS-1:0]        slot;
  } job_info_t;

  // ---------------------------------------------------------------------------------------
  // Job acceptance and walker
  // ---------------------------------------------------------------------------------------
  logic                          req_is_desc;
  logic                          res_ok;
  logic                          req_fire;
  sg_seg_t     [SG_SEGMENTS-1:0] walk_sg;
  logic        [   OFF_BITS-1:0] walk_off;
  logic        [   OFF_BITS-1:0] walk_len;
  logic                          walk_job_valid;
  logic                          walk_job_ready;
  logic                          burst_valid;
  logic                          burst_ready;
  logic        [ GADDR_BITS-1:0] burst_gaddr;
  logic        [  BEAT_BITS-1:0] burst_beats;
  logic                          burst_first;
  logic                          burst_last;
  logic                          burst_fire;
  logic                          walk_meta;

  // Job table (H2B).
  logic                          job_avail;
  logic        [   JOB_BITS-1:0] job_new;
  job_info_t                     job_info;
  job_info_t                     done_info;
  logic        [            1:0] done_resp;
  logic                          done_tmo;
  logic                          done_flag;
  logic                          id_wait;
  logic                          id_wait_end;
  logic                          kill;
  logic        [   JOB_BITS-1:0] kill_job;
  logic        [   NUM_JOBS-1:0] job_idle;
  // The cell's per-waiter and per-kind arrays (one of each here).
  logic        [   JOB_BITS-1:0] wait_jobs       [1];
  logic        [   JOB_BITS-1:0] done_jobs       [1];
  job_info_t                     done_infos      [1];
  logic        [            1:0] done_resps      [1];

  // Job being walked.
  logic                          cur_desc_q;
  logic        [   JOB_BITS-1:0] cur_job_q;
  logic        [  SLOT_BITS-1:0] cur_slot_q;
  logic        [   DST_BITS-1:0] cur_base_q;
  logic        [   DST_BITS-1:0] dst_q;
  logic        [   DST_BITS-1:0] dst_start;
  logic        [   DST_BITS-1:0] dst_end;
  logic        [      DBITS-1:0] cur_last_q;
  logic                          cur_dead_q;
  logic                          burst_take;

  // AR register and IDs.
  logic                          ar_valid;
  logic                          ar_free;
  logic        [    ID_BITS-1:0] ar_id;
  logic        [  ADDR_BITS-1:0] ar_addr;
  logic        [   LEN_BITS-1:0] ar_len;
  logic                          ar_fire;
  logic                          id_avail;
  logic        [   IDX_BITS-1:0] id_new;
  logic        [    NUM_IDS-1:0] id_busy;

  // Time-outs and quarantined IDs.
  logic        [   IDX_BITS-1:0] exp_id;
  logic        [    NUM_IDS-1:0] quar;
  logic                          tmo_take;
  logic                          tmo_has_job;
  logic                          r_quar;
  logic        [      DBITS-1:0] exp_first;
  logic        [      DBITS-1:0] exp_last;

  // R path.
  logic                          r_in_ready;
  logic                          r_beat_valid;
  logic        [   IDX_BITS-1:0] rid;
  logic        [  DATA_BITS-1:0] r_data;
  logic        [            1:0] r_resp;
  logic                          r_last;
  logic                          r_is_desc;
  logic                          r_has_job;
  logic                          r_only;
  logic        [            1:0] r_worst;
  logic        [   JOB_BITS-1:0] r_job;
  logic        [   DST_BITS-1:0] r_dst;
  logic                          r_fire;
  logic                          job_done;

  // H2B completions.
  logic                          done_valid;
  logic                          done_ready;
  logic        [   JOB_BITS-1:0] done_job;

  // Descriptor reorder buffer.
  logic                          rob_alloc_ready;
  logic        [  ROB_ABITS-1:0] rob_base;
  logic                          rob_wr_en;
  logic                          rob_tmo;
  logic        [      DBITS-1:0] rob_tmo_first;
  logic        [      DBITS-1:0] rob_tmo_last;
  logic                          desc_valid;
  logic                          desc_ready;

  // Response merge (0: descriptors, 1: H2B).
  logic        [            1:0] rsp_in_valid;
  logic        [            1:0] rsp_in_ready;
  dma_rd_rsp_t                   rsp_in          [2];
  logic                          rsp_idx;
  dma_rd_rsp_t                   h2b_rsp;

  assign req_is_desc = (req_i.kind == DMA_DESC_RD);

  // A descriptor fetch needs reorder space for all its descriptors; an H2B job needs a
  // job-table entry. The walker takes one job at a time.
  always_comb begin
    if (req_is_desc) begin
      res_ok = rob_alloc_ready;
    end else begin
      res_ok = job_avail;
    end
  end

  assign walk_job_valid = req_valid_i && res_ok;
  assign req_ready_o    = walk_job_ready && res_ok;
  assign req_fire       = req_valid_i && req_ready_o;

  // A descriptor fetch is one contiguous segment of count granules. An H2B job with meta
  // also walks its metadata granule, into the slot words after the data.
  always_comb begin
    walk_sg   = req_i.sg;
    walk_off  = req_i.sg_off;
    walk_len  = req_i.len;
    walk_meta = req_i.meta;
    if (req_is_desc) begin
      walk_meta            = 1'b0;
      walk_sg              = '0;
      walk_sg[0].addr_gran = req_i.addr[HOST_ADDR_BITS-1:GRAN_SHIFT];
      walk_sg[0].len_gran  = $bits(walk_sg[0].len_gran)'(req_i.count);
      walk_off             = '0;
      walk_len             = OFF_BITS'(req_i.count);
    end
  end

  idn_dma_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (walk_job_valid),
      .job_ready_o   (walk_job_ready),
      .job_sg_i      (walk_sg),
      .job_off_i     (walk_off),
      .job_len_i     (walk_len),
      .job_meta_i    (walk_meta),
      .job_meta_off_i(req_i.meta_off),
      .burst_valid_o (burst_valid),
      .burst_ready_i (burst_ready),
      .burst_gaddr_o (burst_gaddr),
      .burst_beats_o (burst_beats),
      .burst_first_o (burst_first),
      .burst_last_o  (burst_last)
  );

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      cur_desc_q <= req_is_desc;
      cur_job_q  <= job_new;
      cur_slot_q <= req_i.slot;
      cur_base_q <= req_is_desc ? DST_BITS'(rob_base) : '0;
      cur_last_q <= DBITS'((rob_base >> DESC_SHIFT) + ROB_ABITS'(req_i.count) - 1'b1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Burst issue: one ID per burst; the AR register takes a burst when empty or draining.
  // ---------------------------------------------------------------------------------------
  // The bursts of a job that timed out are taken from the walker without an AR.
  assign burst_ready = cur_dead_q || (id_avail && ar_free);
  assign burst_take  = burst_valid && burst_ready;
  assign burst_fire  = burst_take && !cur_dead_q;
  assign dst_start   = burst_first ? cur_base_q : dst_q;
  assign dst_end     = dst_start + DST_BITS'(burst_beats - 1'b1);

  idn_dma_ax_reg #(
      .ID_BITS   (ID_BITS),
      .ADDR_BITS (ADDR_BITS),
      .LEN_BITS  (LEN_BITS),
      .NUM_IDS   (NUM_IDS),
      .BEAT_BYTES(BEAT_BYTES)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_o     (ar_free),
      .load_i     (burst_fire),
      .load_id_i  (ID_BITS'(id_new)),
      .load_addr_i(ADDR_BITS'({burst_gaddr, GRAN_SHIFT'(0)})),
      .load_len_i (LEN_BITS'(burst_beats - 1'b1)),
      .valid_o    (ar_valid),
      .ready_i    (ar_ready_i),
      .id_o       (ar_id),
      .addr_o     (ar_addr),
      .len_o      (ar_len),
      .fire_o     (ar_fire)
  );

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      dst_q <= dst_start + DST_BITS'(burst_beats);
    end
  end

  // ---------------------------------------------------------------------------------------
  // R path: a register slice, then the per-ID context selects the destination. Descriptor
  // beats always go into the reorder RAM; H2B beats wait for the buffer port. Late beats of
  // a quarantined ID reach neither the buffer, nor the reorder buffer, nor the job table.
  // ---------------------------------------------------------------------------------------
  assign r_is_desc = !r_has_job;

  idn_dma_rd_r #(
      .buf_req_t (buf_req_t),
      .NUM_IDS   (NUM_IDS),
      .ID_BITS   (ID_BITS),
      .DATA_BITS (DATA_BITS),
      .SLOT_BITS (SLOT_BITS),
      .WORD_BITS (WORD_BITS),
      .DST_BITS  (DST_BITS),
      .DBITS     (DBITS),
      .DESC_SHIFT(DESC_SHIFT)
  ) u_r (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_i         (burst_fire),
      .issue_id_i      (id_new),
      .issue_slot_i    (cur_slot_q),
      .issue_dst_i     (dst_start),
      .issue_end_i     (DBITS'(dst_end >> DESC_SHIFT)),
      .r_valid_i       (r_valid_i),
      .r_ready_o       (r_in_ready),
      .r_id_i          (r_id_i),
      .r_data_i        (r_data_i),
      .r_resp_i        (r_resp_i),
      .r_last_i        (r_last_i),
      .beat_valid_o    (r_beat_valid),
      .beat_id_o       (rid),
      .beat_data_o     (r_data),
      .beat_resp_o     (r_resp),
      .beat_last_o     (r_last),
      .beat_dst_o      (r_dst),
      .beat_desc_i     (r_is_desc),
      .beat_quar_i     (r_quar),
      .beat_fire_o     (r_fire),
      .tmo_id_i        (exp_id),
      .tmo_first_o     (exp_first),
      .tmo_last_o      (exp_last),
      .bufw_req_valid_o(bufw_req_valid_o),
      .bufw_req_ready_i(bufw_req_ready_i),
      .bufw_req_o      (bufw_req_o)
  );

  // ---------------------------------------------------------------------------------------
  // Job table, IDs, timers and the done FIFO (idn_dma_jobs). A time-out is taken unless the
  // expired ID's own beat is in the R register (the beat goes first; a last beat frees the
  // ID) or, for an H2B burst, another job finishes in this cycle. An H2B time-out ends the
  // job and quarantines its outstanding IDs, the one loaded into the AR register now
  // included; a descriptor time-out ends its own burst. The walker's burst waits for an ID
  // while every ID is held: past the bound the job ends like a time-out.
  // ---------------------------------------------------------------------------------------
  assign job_info     = '{tag: req_i.tag, ring: req_i.ring, slot: req_i.slot};
  assign id_wait      = burst_valid && !cur_dead_q && !id_avail;
  assign wait_jobs[0] = cur_job_q;
  assign done_job     = done_jobs[0];
  assign done_info    = done_infos[0];
  assign done_resp    = done_resps[0];

  idn_dma_jobs #(
      .NUM_IDS  (NUM_IDS),
      .NUM_K0   (NUM_JOBS),
      .NUM_K1   (0),
      .NUM_WAITS(1),
      .TICKS    (TMO_TICKS),
      .ACC_BITS (ACC_BITS),
      .info_t   (job_info_t)
  ) u_jobs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tmo_tick_i),
      .alloc_kind_i   (1'b0),
      .alloc_valid_o  (job_avail),
      .alloc_job_o    (job_new),
      .alloc_i        (req_fire && !req_is_desc),
      .alloc_info_i   (job_info),
      .id_valid_o     (id_avail),
      .id_o           (id_new),
      .id_busy_o      (id_busy),
      .issue_i        (burst_fire),
      .issue_has_job_i(!cur_desc_q),
      .issue_job_i    (cur_job_q),
      .issue_last_i   (burst_last),
      .addr_i         (ar_fire),
      .addr_id_i      (IDX_BITS'(ar_id)),
      .acc_i          (ar_acc_i),
      .rsp_valid_i    (r_beat_valid),
      .rsp_id_i       (rid),
      .rsp_quar_o     (r_quar),
      .rsp_has_job_o  (r_has_job),
      .rsp_job_o      (r_job),
      .rsp_only_o     (r_only),
      .rsp_worst_o    (r_worst),
      .beat_i         (r_fire),
      .beat_resp_i    (r_resp),
      .beat_last_i    (r_last),
      .end_i          (1'b0),
      .job_done_o     (job_done),
      .flag_i         (1'b0),
      .flag_job_i     ('0),
      .wait_i         (id_wait),
      .wait_has_job_i (!cur_desc_q),
      .wait_job_i     (wait_jobs),
      .wait_end_o     (id_wait_end),
      .tmo_o          (tmo_take),
      .tmo_id_o       (exp_id),
      .tmo_has_job_o  (tmo_has_job),
      .kill_o         (kill),
      .kill_job_o     (kill_job),
      .quar_o         (quar),
      .job_idle_o     (job_idle),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_job_o     (done_jobs),
      .done_info_o    (done_infos),
      .done_resp_o    (done_resps),
      .done_tmo_o     (done_tmo),
      .done_flag_o    (done_flag)
  );

  // Read only by the write engine's users of the cell; the reorder buffer takes the low
  // bits of the destination.
  logic unused_jobs;
  assign unused_jobs = ^{r_dst, r_only, r_worst, done_flag, job_idle, quar, r_job, job_done, done_job};

  assign tmo_o = tmo_take;
  assign id_stall_o = id_wait_end;

  // The job being walked ended: its remaining bursts are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_dead_q <= 1'b0;
    end else if (req_fire) begin
      cur_dead_q <= 1'b0;
    end else if (id_wait_end || (kill && !cur_desc_q && (cur_job_q == kill_job))) begin
      cur_dead_q <= 1'b1;
    end
  end

  always_comb begin
    h2b_rsp         = '0;
    h2b_rsp.kind    = DMA_H2B;
    h2b_rsp.tag     = done_info.tag;
    h2b_rsp.ring    = done_info.ring;
    h2b_rsp.slot    = done_info.slot;
    h2b_rsp.resp    = done_resp;
    h2b_rsp.timeout = done_tmo;
    h2b_rsp.last    = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Descriptor reorder buffer: descriptors leave in job order whatever the R order.
  // ---------------------------------------------------------------------------------------
  assign rob_wr_en = r_fire && r_is_desc && !r_quar;
  // A descriptor burst that timed out: from its next word's descriptor to its last one. A
  // fetch whose burst waited too long for an ID: from that burst's first descriptor to the
  // fetch's last (its later bursts are dropped).
  assign rob_tmo   = (tmo_take && !tmo_has_job) || (id_wait_end && cur_desc_q);

  always_comb begin
    if (tmo_take) begin
      rob_tmo_first = exp_first;
      rob_tmo_last  = exp_last;
    end else begin
      rob_tmo_first = DBITS'(dst_start >> DESC_SHIFT);
      rob_tmo_last  = cur_last_q;
    end
  end

  idn_dma_desc_rob #(
      .CFG         (CFG),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .DESCS       (ROB_DESCS)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(req_fire && req_is_desc),
      .alloc_ready_o(rob_alloc_ready),
      .alloc_count_i(req_i.count),
      .alloc_tag_i  (req_i.tag),
      .alloc_ring_i (req_i.ring),
      .alloc_slot_i (req_i.slot),
      .alloc_base_o (rob_base),
      .wr_valid_i   (rob_wr_en),
      .wr_addr_i    (ROB_ABITS'(r_dst)),
      .wr_data_i    (r_data),
      .wr_resp_i    (r_resp),
      .tmo_valid_i  (rob_tmo),
      .tmo_first_i  (rob_tmo_first),
      .tmo_last_i   (rob_tmo_last),
      .rsp_valid_o  (desc_valid),
      .rsp_ready_i  (desc_ready),
      .rsp_o        (rsp_in[0])
  );

  // ---------------------------------------------------------------------------------------
  // Response merge, round-robin: alternate when both wait; an offered response keeps its
  // grant until it is taken, so the output is stable while valid.
  // ---------------------------------------------------------------------------------------
  assign rsp_in_valid = {done_valid, desc_valid};
  assign rsp_in[1]    = h2b_rsp;
  assign desc_ready   = rsp_in_ready[0];
  assign done_ready   = rsp_in_ready[1];

  idn_stream_arb #(
      .T(dma_rd_rsp_t),
      .N(2)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_in_valid),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .out_idx_o  (rsp_idx)
  );

  // The merge's grant is read through the readies only.
  logic unused_rsp_idx;
  assign unused_rsp_idx = rsp_idx;

  // The write-channel fields stay zero; idn_dma merges the two engines' requests by OR.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = ar_id;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.len   = ar_len;
    axi_req_o.ar.size  = 3'(BEAT_SIZE);
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.ar.cache = AXI_CACHE;
    axi_req_o.ar.prot  = AXI_PROT;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_in_ready;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_req_valid_held_until_ready :
  assert property (@(posedge clk_i) (req_valid_i && !req_ready_o) |=> req_valid_i);
  assert_req_stable_until_ready :
  assert property (@(posedge clk_i) (req_valid_i && !req_ready_o) |=> $stable(req_i));
  assert_req_kind_is_read :
  assert property (@(posedge clk_i)
    req_valid_i |-> (req_i.kind == DMA_DESC_RD || req_i.kind == DMA_H2B));
  assert_desc_fetch_not_empty_and_aligned :
  assert property (@(posedge clk_i)
    (req_valid_i && req_is_desc) |->
    (req_i.count != '0 && req_i.addr[GRAN_SHIFT-1:0] == '0));
  assert_h2b_fits_one_slot :
  assert property (@(posedge clk_i)
    (req_valid_i && !req_is_desc) |-> (32'(req_i.len) <= SLOT_GRANS && req_i.len != '0));
  assert_h2b_meta_fits_slot :
  assert property (@(posedge clk_i)
    (req_valid_i && !req_is_desc && req_i.meta) |-> (32'(req_i.len) < SLOT_GRANS));
  assert_r_id_outstanding :
  assert property (@(posedge clk_i) r_beat_valid |-> id_busy[rid]);
  assert_id_wait_end_only_while_waiting :
  assert property (@(posedge clk_i) id_wait_end |-> id_wait);
  assert_late_beat_never_written :
  assert property (@(posedge clk_i) rob_wr_en |-> (!r_quar && r_is_desc));
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
`endif

endmodule
