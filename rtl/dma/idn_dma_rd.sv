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
// Time-out: each burst is timed from its AR handshake to its last R beat (idn_dma_tmo).
// An H2B burst past the time-out ends its job (one response, SLVERR, timeout set) and
// quarantines the job's outstanding IDs, whose late beats are dropped; the job's bursts
// not yet issued are dropped without an AR. A descriptor burst past it marks its
// descriptors not yet written as timed out in the reorder buffer.
// Handshakes: valid/ready everywhere; r_ready follows the buffer port for H2B beats.
module idn_dma_rd #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   axi_req_t    = logic,
    parameter  type                   dma_rd_req_t = logic,
    parameter  type                   dma_rd_rsp_t = logic,
    parameter  type                   buf_req_t    = logic,
    // Prescaler ticks per time-out (idn_dma_tmo)
    parameter  int unsigned           TMO_TICKS    = 8,
    localparam int unsigned           ID_BITS      = CFG.axi_id_bits,
    localparam int unsigned           DATA_BITS    = CFG.axi_data_bits
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Time-out prescaler tick (idn_dma) and a pulse per transaction that timed out
    input  logic                        tmo_tick_i,
    output logic                        tmo_o,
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
  if ($bits(
          axi_req_t
      ) <= 1 || $bits(
          dma_rd_req_t
      ) <= 1 || $bits(
          dma_rd_rsp_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1) begin : gen_type_check
    $error("idn_dma_rd: every struct type parameter must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ADDR_BITS = CFG.axi_addr_bits;
  localparam int unsigned BEAT_BYTES = DATA_BITS / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;  // AXI bursts never cross this boundary
  localparam int unsigned GRAN_SHIFT = $clog2(GRANULE_BYTES);
  localparam int unsigned NUM_IDS = CFG.axi_max_reads;
  localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS);
  localparam int unsigned CNT_BITS = $clog2(NUM_IDS + 1);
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

  typedef struct packed {
    logic [ID_BITS-1:0]   id;
    logic [DATA_BITS-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } r_beat_t;

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Job acceptance and walker
  // ---------------------------------------------------------------------------------------
  logic                                 req_is_desc;
  logic                                 res_ok;
  logic                                 req_fire;
  sg_seg_t     [       SG_SEGMENTS-1:0] walk_sg;
  logic        [          OFF_BITS-1:0] walk_off;
  logic        [          OFF_BITS-1:0] walk_len;
  logic                                 walk_job_valid;
  logic                                 walk_job_ready;
  logic                                 burst_valid;
  logic                                 burst_ready;
  logic        [        GADDR_BITS-1:0] burst_gaddr;
  logic        [         BEAT_BITS-1:0] burst_beats;
  logic                                 burst_first;
  logic                                 burst_last;
  logic                                 burst_fire;
  logic                                 walk_meta;

  // Job table (H2B).
  logic        [          NUM_JOBS-1:0] job_busy_q;
  logic        [          NUM_JOBS-1:0] job_free;
  logic        [          NUM_JOBS-1:0] job_lowest;
  logic        [          JOB_BITS-1:0] job_new;
  logic        [          CNT_BITS-1:0] job_cnt_q       [NUM_JOBS];
  logic        [          NUM_JOBS-1:0] job_issued_q;
  logic        [          NUM_JOBS-1:0] job_alloc;
  logic        [          NUM_JOBS-1:0] job_inc;
  logic        [          NUM_JOBS-1:0] job_dec;
  logic        [                   1:0] job_resp_q      [NUM_JOBS];
  logic        [          NUM_JOBS-1:0] job_tmo_q;
  logic        [  $bits(req_i.tag)-1:0] job_tag_q       [NUM_JOBS];
  logic        [                   1:0] job_ring_q      [NUM_JOBS];
  logic        [         SLOT_BITS-1:0] job_slot_q      [NUM_JOBS];

  // Job being walked.
  logic                                 cur_desc_q;
  logic        [          JOB_BITS-1:0] cur_job_q;
  logic        [         SLOT_BITS-1:0] cur_slot_q;
  logic        [          DST_BITS-1:0] cur_base_q;
  logic        [          DST_BITS-1:0] dst_q;
  logic        [          DST_BITS-1:0] dst_start;
  logic        [          DST_BITS-1:0] dst_end;
  logic                                 cur_dead_q;
  logic                                 burst_take;

  // AR register and IDs.
  logic                                 ar_valid_q;
  logic        [           ID_BITS-1:0] ar_id_q;
  logic        [         ADDR_BITS-1:0] ar_addr_q;
  logic        [          LEN_BITS-1:0] ar_len_q;
  logic                                 ar_fire;
  logic                                 id_avail;
  logic        [          IDX_BITS-1:0] id_new;
  logic        [           NUM_IDS-1:0] id_busy;

  // Per-ID context, written when the burst is issued.
  logic                                 ctx_desc_q      [ NUM_IDS];
  logic        [          JOB_BITS-1:0] ctx_job_q       [ NUM_IDS];
  logic        [         SLOT_BITS-1:0] ctx_slot_q      [ NUM_IDS];
  logic        [          DST_BITS-1:0] ctx_dst_q       [ NUM_IDS];
  logic        [             DBITS-1:0] ctx_end_q       [ NUM_IDS];

  // Time-outs and quarantined IDs.
  logic                                 exp_valid;
  logic        [          IDX_BITS-1:0] exp_id;
  logic        [           NUM_IDS-1:0] quar;
  logic        [           NUM_IDS-1:0] quar_set;
  logic                                 tmo_take;
  logic                                 tmo_h2b;
  logic                                 tmo_desc;
  logic        [          JOB_BITS-1:0] tmo_job;
  logic                                 r_quar;
  logic                                 r_drop;
  logic                                 bufw_wait_q;

  // R path.
  logic                                 r_in_ready;
  r_beat_t                              r_in;
  logic                                 r_beat_valid;
  logic                                 r_beat_ready;
  r_beat_t                              r_beat;
  logic        [          IDX_BITS-1:0] rid;
  logic                                 r_is_desc;
  logic        [          JOB_BITS-1:0] r_job;
  logic        [          DST_BITS-1:0] r_dst;
  logic                                 r_fire;
  logic                                 r_done;
  logic                                 job_done;

  // H2B completions.
  logic                                 done_in_ready;
  logic                                 done_valid;
  logic                                 done_ready;
  logic        [          JOB_BITS-1:0] done_job;
  logic        [$clog2(NUM_JOBS+1)-1:0] done_count;

  // Descriptor reorder buffer.
  logic                                 rob_alloc_ready;
  logic        [         ROB_ABITS-1:0] rob_base;
  logic                                 rob_wr_en;
  logic                                 rob_tmo;
  logic                                 desc_valid;
  logic                                 desc_ready;

  // Response merge.
  logic                                 rsp_sel;
  logic                                 rsp_fire;
  logic                                 hold_q;
  logic                                 hold_sel_q;
  logic                                 prio_h2b_q;
  dma_rd_rsp_t                          desc_rsp;
  dma_rd_rsp_t                          h2b_rsp;
  logic                                 h2b_rsp_fire;

  assign req_is_desc = (req_i.kind == DMA_DESC_RD);
  assign job_free    = ~job_busy_q;
  assign job_lowest  = job_free & (~job_free + 1'b1);

  always_comb begin
    job_new = '0;
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      if (job_lowest[j]) begin
        job_new = JOB_BITS'(j);
      end
    end
  end

  // A descriptor fetch needs reorder space for all its descriptors; an H2B job needs a
  // job-table entry. The walker takes one job at a time.
  always_comb begin
    if (req_is_desc) begin
      res_ok = rob_alloc_ready;
    end else begin
      res_ok = (job_free != '0);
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
    end
  end

  // ---------------------------------------------------------------------------------------
  // Burst issue: one ID per burst; the AR register takes a burst when empty or draining.
  // ---------------------------------------------------------------------------------------
  // The bursts of a job that timed out are taken from the walker without an AR.
  assign ar_fire     = ar_valid_q && ar_ready_i;
  assign burst_ready = cur_dead_q || (id_avail && (!ar_valid_q || ar_ready_i));
  assign burst_take  = burst_valid && burst_ready;
  assign burst_fire  = burst_take && !cur_dead_q;
  assign dst_start   = burst_first ? cur_base_q : dst_q;
  assign dst_end     = dst_start + DST_BITS'(burst_beats - 1'b1);

  idn_dma_id_alloc #(
      .NUM_IDS(NUM_IDS)
  ) u_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_o(id_avail),
      .alloc_id_o   (id_new),
      .alloc_i      (burst_fire),
      .free_i       (r_done),
      .free_id_i    (rid),
      .busy_o       (id_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (burst_fire) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      ar_id_q   <= ID_BITS'(id_new);
      ar_addr_q <= ADDR_BITS'({burst_gaddr, GRAN_SHIFT'(0)});
      ar_len_q  <= LEN_BITS'(burst_beats - 1'b1);
      dst_q     <= dst_start + DST_BITS'(burst_beats);
    end
  end

  // Per-ID context: written for the new ID at issue; the next word advances per R beat
  // (the R beat's ID is busy, so it is never the ID being issued).
  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      ctx_desc_q[id_new] <= cur_desc_q;
      ctx_job_q[id_new]  <= cur_job_q;
      ctx_slot_q[id_new] <= cur_slot_q;
      ctx_dst_q[id_new]  <= dst_start;
      ctx_end_q[id_new]  <= DBITS'(dst_end >> DESC_SHIFT);
    end
    if (r_fire) begin
      ctx_dst_q[rid] <= r_dst + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // R path: a register slice, then the per-ID context selects the destination.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    r_in.id   = r_id_i;
    r_in.data = r_data_i;
    r_in.resp = r_resp_i;
    r_in.last = r_last_i;
  end

  idn_stream_reg #(
      .T(r_beat_t)
  ) u_r_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_valid_i),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_beat_valid),
      .out_ready_i(r_beat_ready),
      .out_data_o (r_beat)
  );

  assign rid = IDX_BITS'(r_beat.id);
  assign r_is_desc = ctx_desc_q[rid];
  assign r_job = ctx_job_q[rid];
  assign r_dst = ctx_dst_q[rid];
  assign r_quar = quar[rid];
  // Descriptor beats always go into the reorder RAM; H2B beats wait for the buffer port.
  // Late beats of a quarantined ID are dropped: they reach neither the buffer, nor the
  // reorder buffer, nor the job table. A beat already offered to the buffer port when its
  // ID is quarantined is still written (a request is held until accepted), without
  // touching the job table.
  assign r_drop = r_quar && !bufw_wait_q;
  assign r_beat_ready = r_drop || r_is_desc || bufw_req_ready_i;
  assign r_fire = r_beat_valid && r_beat_ready;
  assign r_done = r_fire && r_beat.last;
  assign job_done  = r_done && !r_quar && !r_is_desc && job_issued_q[r_job] &&
                     (job_cnt_q[r_job] == CNT_BITS'(1));

  assign bufw_req_valid_o = r_beat_valid && !r_is_desc && !r_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bufw_wait_q <= 1'b0;
    end else begin
      bufw_wait_q <= bufw_req_valid_o && !bufw_req_ready_i;
    end
  end

  always_comb begin
    bufw_req_o       = '0;
    bufw_req_o.we    = 1'b1;
    bufw_req_o.slot  = ctx_slot_q[rid];
    bufw_req_o.word  = WORD_BITS'(r_dst);
    bufw_req_o.wdata = r_beat.data;
  end

  // ---------------------------------------------------------------------------------------
  // Time-out: the lowest expired ID is taken unless its own beat is in the R register (the
  // beat goes first; a last beat frees the ID) or, for an H2B burst, another job finishes
  // in this cycle (one entry into the done FIFO per cycle). An H2B time-out ends the job:
  // the job's outstanding IDs, the ID loaded into the AR register now included, are
  // quarantined. A descriptor time-out ends its own burst only.
  // ---------------------------------------------------------------------------------------
  idn_dma_tmo #(
      .NUM_IDS(NUM_IDS),
      .TICKS  (TMO_TICKS)
  ) u_tmo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tmo_tick_i),
      .start_i    (ar_fire),
      .start_id_i (IDX_BITS'(ar_id_q)),
      .end_i      (r_done),
      .end_id_i   (rid),
      .quar_i     (quar_set),
      .exp_valid_o(exp_valid),
      .exp_id_o   (exp_id),
      .quar_o     (quar)
  );

  assign tmo_desc = ctx_desc_q[exp_id];
  assign tmo_job  = ctx_job_q[exp_id];
  assign tmo_take = exp_valid && !(r_beat_valid && (rid == exp_id)) && !(job_done && !tmo_desc);
  assign tmo_h2b  = tmo_take && !tmo_desc;
  assign rob_tmo  = tmo_take && tmo_desc;
  assign tmo_o    = tmo_take;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      quar_set[i] = (tmo_take && (exp_id == IDX_BITS'(i))) ||
                    (tmo_h2b && id_busy[i] && !ctx_desc_q[i] && (ctx_job_q[i] == tmo_job)) ||
                    (tmo_h2b && burst_fire && !cur_desc_q && (cur_job_q == tmo_job) &&
                     (id_new == IDX_BITS'(i)));
    end
  end

  // The job being walked timed out: its remaining bursts are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_dead_q <= 1'b0;
    end else if (req_fire) begin
      cur_dead_q <= 1'b0;
    end else if (tmo_h2b && !cur_desc_q && (cur_job_q == tmo_job)) begin
      cur_dead_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job table: outstanding bursts per job (issued minus finished), all-issued flag and the
  // worst response. A job is done when its last outstanding burst finishes after all its
  // bursts were issued; only one burst finishes per cycle, so one job at most.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      job_alloc[j] = req_fire && !req_is_desc && (job_new == JOB_BITS'(j));
      job_inc[j]   = burst_fire && !cur_desc_q && (cur_job_q == JOB_BITS'(j));
      job_dec[j]   = r_done && !r_quar && !r_is_desc && (r_job == JOB_BITS'(j));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q   <= '0;
      job_issued_q <= '0;
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        job_cnt_q[j]  <= '0;
        job_resp_q[j] <= AXI_RESP_OKAY;
      end
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (job_alloc[j]) begin
          job_busy_q[j]   <= 1'b1;
          job_issued_q[j] <= 1'b0;
          job_cnt_q[j]    <= '0;
          job_resp_q[j]   <= AXI_RESP_OKAY;
        end else begin
          if (h2b_rsp_fire && (done_job == JOB_BITS'(j))) begin
            job_busy_q[j] <= 1'b0;
          end
          if (job_inc[j] && burst_last) begin
            job_issued_q[j] <= 1'b1;
          end
          if (job_inc[j] && !job_dec[j]) begin
            job_cnt_q[j] <= job_cnt_q[j] + 1'b1;
          end else if (job_dec[j] && !job_inc[j]) begin
            job_cnt_q[j] <= job_cnt_q[j] - 1'b1;
          end
          if (r_fire && !r_quar && !r_is_desc && (r_job == JOB_BITS'(j))) begin
            job_resp_q[j] <= worst(job_resp_q[j], r_beat.resp);
          end
        end
      end
    end
  end

  // A job that timed out: its response carries the time-out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_tmo_q <= '0;
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (job_alloc[j]) begin
          job_tmo_q[j] <= 1'b0;
        end else if (tmo_h2b && (tmo_job == JOB_BITS'(j))) begin
          job_tmo_q[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire && !req_is_desc) begin
      job_tag_q[job_new]  <= req_i.tag;
      job_ring_q[job_new] <= req_i.ring;
      job_slot_q[job_new] <= req_i.slot;
    end
  end

  // Finished H2B jobs, by their last burst or by a time-out, one entry per job: never full.
  idn_fifo_sync #(
      .T    (logic [JOB_BITS-1:0]),
      .DEPTH(NUM_JOBS)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_done || tmo_h2b),
      .in_ready_o (done_in_ready),
      .in_data_i  (job_done ? r_job : tmo_job),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready),
      .out_data_o (done_job),
      .count_o    (done_count)
  );

  always_comb begin
    h2b_rsp = '0;
    h2b_rsp.kind = DMA_H2B;
    h2b_rsp.tag = job_tag_q[done_job];
    h2b_rsp.ring = job_ring_q[done_job];
    h2b_rsp.slot = job_slot_q[done_job];
    h2b_rsp.resp = job_tmo_q[done_job] ? worst(job_resp_q[done_job], AXI_RESP_SLVERR) :
        job_resp_q[done_job];
    h2b_rsp.timeout = job_tmo_q[done_job];
    h2b_rsp.last = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Descriptor reorder buffer: descriptors leave in job order whatever the R order.
  // ---------------------------------------------------------------------------------------
  assign rob_wr_en = r_fire && r_is_desc && !r_quar;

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
      .wr_data_i    (r_beat.data),
      .wr_resp_i    (r_beat.resp),
      .tmo_valid_i  (rob_tmo),
      .tmo_first_i  (DBITS'(ctx_dst_q[exp_id] >> DESC_SHIFT)),
      .tmo_last_i   (ctx_end_q[exp_id]),
      .rsp_valid_o  (desc_valid),
      .rsp_ready_i  (desc_ready),
      .rsp_o        (desc_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Response merge: alternate when both wait; an offered response stays selected until it
  // is taken, so the output is stable while valid.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (hold_q) begin
      rsp_sel = hold_sel_q;
    end else if (desc_valid && done_valid) begin
      rsp_sel = prio_h2b_q;
    end else begin
      rsp_sel = done_valid;
    end
  end

  assign rsp_valid_o  = desc_valid || done_valid;
  assign rsp_o        = rsp_sel ? h2b_rsp : desc_rsp;
  assign rsp_fire     = rsp_valid_o && rsp_ready_i;
  assign desc_ready   = rsp_ready_i && !rsp_sel;
  assign h2b_rsp_fire = rsp_fire && rsp_sel;
  assign done_ready   = h2b_rsp_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_sel_q <= 1'b0;
      prio_h2b_q <= 1'b0;
    end else begin
      hold_q     <= rsp_valid_o && !rsp_ready_i;
      hold_sel_q <= rsp_sel;
      if (rsp_fire) begin
        prio_h2b_q <= !rsp_sel;
      end
    end
  end

  // The write-channel fields stay zero; idn_dma merges the two engines' requests by OR.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = ar_id_q;
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = ar_len_q;
    axi_req_o.ar.size  = 3'(BEAT_SIZE);
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.ar.cache = AXI_CACHE;
    axi_req_o.ar.prot  = AXI_PROT;
    axi_req_o.ar_valid = ar_valid_q;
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
  assert_ar_held_until_ready :
  assert property (@(posedge clk_i) (ar_valid_q && !ar_ready_i) |=> (ar_valid_q && $stable(
      ar_id_q
  ) && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  )));
  assert_ar_id_below_limit :
  assert property (@(posedge clk_i) ar_valid_q |-> (32'(ar_id_q) < NUM_IDS));
  assert_ar_inside_4k_page :
  assert property (@(posedge clk_i)
    ar_valid_q |->
    ((32'(ar_addr_q) % PAGE_BYTES) + (32'(ar_len_q) + 1) * BEAT_BYTES <= PAGE_BYTES));
  assert_r_id_outstanding :
  assert property (@(posedge clk_i) r_beat_valid |-> ((32'(r_beat.id) < NUM_IDS) && id_busy[rid]));
  assert_bufw_held_until_ready :
  assert property (@(posedge clk_i)
    (bufw_req_valid_o && !bufw_req_ready_i) |=> (bufw_req_valid_o && $stable(
      bufw_req_o
  )));
  assert_completions_within_busy_jobs :
  assert property (@(posedge clk_i) 32'(done_count) <= 32'($countones(job_busy_q)));
  assert_done_fifo_no_overflow :
  assert property (@(posedge clk_i) (job_done || tmo_h2b) |-> done_in_ready);
  assert_job_done_once :
  assert property (@(posedge clk_i) !(job_done && tmo_h2b));
  assert_timed_out_job_live_and_once :
  assert property (@(posedge clk_i) tmo_h2b |-> (job_busy_q[tmo_job] && !job_tmo_q[tmo_job]));
  assert_finished_job_not_timed_out :
  assert property (@(posedge clk_i) job_done |-> !job_tmo_q[r_job]);
  assert_late_beat_never_written :
  assert property (@(posedge clk_i) ((bufw_req_valid_o && !bufw_wait_q) || rob_wr_en) |-> !r_quar);
  assert_rsp_select_held :
  assert property (@(posedge clk_i) hold_q |-> (rsp_valid_o && (rsp_sel == hold_sel_q)));
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
`endif

endmodule
