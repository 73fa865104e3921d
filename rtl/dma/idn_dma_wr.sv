// idn_dma_wr: write engine of the AXI DMA master. B2H jobs copy slot words 0.. to the
// scatter list from sg_off for len granules (with meta, the next slot granule then to
// meta_off); CPL_WR jobs write a 16-byte completion at addr: one beat with its 16 byte
// strobes on a wide bus; on a narrow bus the beats after dword 0's, then, after their B,
// the dword-0 beat (phase bit) in a burst of its own, so the phase is never visible
// before the rest. B2H and CPL_WR jobs have job entries of their own (dma_b2h_jobs,
// dma_cpl_jobs) and B2H bursts leave DMA_CPL_IDS IDs to completions, so data writes whose
// responses wait for the front end never hold what a completion needs. One response per
// job after all its B responses (B2H on rsp, CPL_WR on cpl_rsp), resp = worst, buf_ecc
// set on a double-bit buffer error; an error on a completion's first burst ends it.
// Flow: B2H job -> idn_dma_walk (bursts), CPL_WR job -> completion job queue; either ->
// AW register with an ID from idn_dma_id_alloc, the burst into idn_dma_wr_data's W queue
// (buffer reads in AW order within the W FIFO's free space -> W FIFO -> W channel). The
// AW register serves dword-0 bursts, then completions, then B2H bursts, so a completion
// never waits behind a B2H burst waiting for a data ID; completion jobs are taken while a
// B2H job is walked. The AW stage runs up to axi_max_writes bursts ahead of the data. B
// responses (any order) find their job through the per-ID job index in the job table.
// Time-out: each burst is timed from its AW handshake to its B (idn_dma_tmo); past it the
// job ends (one response, SLVERR, timeout set), its outstanding IDs are quarantined (late
// B dropped, their W beats not yet sent go out with no strobe and no buffer read) and its
// bursts not yet issued are dropped.
// Latency: AW valid five cycles after a B2H job handshake, two after a CPL_WR one; W data
// follows the buffer read latency. Throughput: one AW and one W beat per cycle.
// Ordering: W beats follow their AW (no write interleaving); no order between jobs, but
// a narrow completion's dword-0 burst follows its first burst's B.
// Handshakes: valid/ready everywhere; b_ready is always high.
module idn_dma_wr #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   axi_req_t    = logic,
    parameter  type                   dma_wr_req_t = logic,
    parameter  type                   dma_wr_rsp_t = logic,
    parameter  type                   buf_req_t    = logic,
    parameter  type                   buf_rsp_t    = logic,
    // Prescaler ticks per time-out (idn_dma_tmo)
    parameter  int unsigned           TMO_TICKS    = 8,
    localparam int unsigned           ID_BITS      = CFG.axi_id_bits
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Time-out prescaler tick (idn_dma) and a pulse per transaction that timed out
    input  logic                      tmo_tick_i,
    output logic                      tmo_o,
    // Jobs from the front end
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  dma_wr_req_t               req_i,
    // B2H job responses
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output dma_wr_rsp_t               rsp_o,
    // CPL_WR job responses, apart from the B2H ones so that they never wait behind them
    output logic                      cpl_rsp_valid_o,
    input  logic                      cpl_rsp_ready_i,
    output dma_wr_rsp_t               cpl_rsp_o,
    // Buffer read port (B2H data)
    output logic                      bufr_req_valid_o,
    input  logic                      bufr_req_ready_i,
    output buf_req_t                  bufr_req_o,
    input  logic                      bufr_rsp_valid_i,
    input  buf_rsp_t                  bufr_rsp_i,
    // AXI4 write channels: AW, W and b_ready in axi_req_o (its read-channel fields are
    // zero), AW and W ready and B from the bus
    output axi_req_t                  axi_req_o,
    input  logic                      aw_ready_i,
    input  logic                      w_ready_i,
    input  logic                      b_valid_i,
    input  logic        [ID_BITS-1:0] b_id_i,
    input  logic        [        1:0] b_resp_i
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_wr: invalid configuration");
  end
  if ($bits(
          axi_req_t
      ) <= 1 || $bits(
          dma_wr_req_t
      ) <= 1 || $bits(
          dma_wr_rsp_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1) begin : gen_type_check
    $error("idn_dma_wr: every struct type parameter must be overridden");
  end
  if (CFG.axi_max_writes <= DMA_CPL_IDS) begin : gen_ids_check
    $error("idn_dma_wr: no write ID left for data bursts");
  end

  // ---------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DATA_BITS = CFG.axi_data_bits;
  localparam int unsigned STRB_BITS = DATA_BITS / 8;
  localparam int unsigned ADDR_BITS = CFG.axi_addr_bits;
  localparam int unsigned BEAT_BYTES = DATA_BITS / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;  // AXI bursts never cross this boundary
  localparam int unsigned GRAN_SHIFT = $clog2(GRANULE_BYTES);
  localparam int unsigned NUM_IDS = CFG.axi_max_writes;
  localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS);
  localparam int unsigned CNT_BITS = $clog2(NUM_IDS + 1);
  // IDs that B2H bursts may hold at once; the others are kept for completion bursts.
  localparam int unsigned B2H_IDS = NUM_IDS - DMA_CPL_IDS;
  // B2H and CPL_WR jobs in flight: each holds a job-table entry until its response leaves,
  // entries 0 .. NUM_B2H-1 for B2H jobs, the next NUM_CJ for CPL_WR jobs.
  localparam int unsigned NUM_B2H = dma_b2h_jobs(CFG);
  localparam int unsigned NUM_CJ = dma_cpl_jobs(CFG);
  localparam int unsigned NUM_JOBS = NUM_B2H + NUM_CJ;
  localparam int unsigned JOB_BITS = $clog2(NUM_JOBS);
  localparam int unsigned SLOT_BITS = slot_bits(CFG);
  localparam int unsigned WORD_BITS = word_bits(CFG);
  localparam int unsigned SLOT_GRANS = slot_bytes(CFG) / GRANULE_BYTES;
  // Completion write: 16 bytes, at a 16-byte aligned address.
  localparam int unsigned CPL_BITS = 8 * CPL_BYTES;
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned CPL_BEATS = (BEAT_BYTES >= CPL_BYTES) ? 1 : CPL_BYTES / BEAT_BYTES;
  // A completion of several beats: dword 0 in a burst of its own after the others' B.
  localparam bit CPL_SPLIT = (CPL_BEATS > 1);
  localparam int unsigned CPL_HEAD_BEATS = CPL_SPLIT ? CPL_BEATS - 1 : CPL_BEATS;
  localparam int unsigned CPL_HEAD_OFF = CPL_SPLIT ? BEAT_BYTES : 0;
  localparam logic [NUM_JOBS-1:0] CPL_JOBS = {{NUM_CJ{1'b1}}, {NUM_B2H{1'b0}}};
  // Walker output widths.
  localparam int unsigned GADDR_BITS = HOST_ADDR_BITS - GRAN_SHIFT;
  localparam int unsigned BEAT_BITS = 9;
  localparam int unsigned LEN_BITS = 8;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

  typedef enum logic {
    E_IDLE = 1'b0,  // take a B2H job
    E_WALK = 1'b1   // take the job's bursts from the walker, load AW, queue them
  } eng_state_e;

  // A burst whose AW is loaded, for the data stage.
  typedef struct packed {
    logic                 is_cpl;  // a completion (its data in the completion queue)
    logic [IDX_BITS-1:0]  id;      // AXI ID of the burst (quarantined: no data)
    logic [JOB_BITS-1:0]  job;     // job-table entry of the burst
    logic [SLOT_BITS-1:0] slot;
    logic [WORD_BITS-1:0] word;    // first slot word, or first completion beat, of the burst
    logic [BEAT_BITS-1:0] beats;
    logic                 meta;    // a burst of a job that moves host metadata
  } w_burst_t;

  // A completion's data and its place in the bus word.
  typedef struct packed {
    logic [CPL_BITS-1:0]  data;
    logic [BEAT_SIZE-1:0] addr_lsb;
  } w_cpl_t;

  // A completion job waiting for the AW register.
  typedef struct packed {
    logic [JOB_BITS-1:0]       job;
    logic [HOST_ADDR_BITS-1:0] addr;
    logic [CPL_BITS-1:0]       data;
  } cpl_job_t;

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  eng_state_e                         state_q;
  eng_state_e                         state_d;

  // Job acceptance and walker.
  logic                               req_is_cpl;
  logic                               req_fire;
  logic                               walk_job_valid;
  logic                               walk_job_ready;
  logic                               burst_valid;
  logic                               burst_ready;
  logic       [       GADDR_BITS-1:0] burst_gaddr;
  logic       [        BEAT_BITS-1:0] burst_beats;
  logic                               burst_first;
  logic                               burst_last;
  logic                               burst_fire;
  logic                               burst_take;
  logic                               cur_dead_q;
  logic                               cpl_aw_fire;
  logic                               cjq_in_ready;
  logic                               cjq_valid;
  cpl_job_t                           cjq_in;
  cpl_job_t                           cjq_head;
  logic       [                  1:0] cjq_count;
  logic                               aw_load;
  logic                               aw_free;
  logic       [         NUM_JOBS-1:0] job_busy_q;
  logic       [         NUM_JOBS-1:0] job_free;
  logic       [         NUM_JOBS-1:0] job_cand;
  logic       [         NUM_JOBS-1:0] job_lowest;
  logic       [         JOB_BITS-1:0] job_new;
  logic       [         CNT_BITS-1:0] job_cnt_q      [NUM_JOBS];
  logic       [         NUM_JOBS-1:0] job_issued_q;
  logic       [         NUM_JOBS-1:0] job_alloc;
  logic       [         NUM_JOBS-1:0] job_inc;
  logic       [         NUM_JOBS-1:0] job_dec;
  logic       [                  1:0] job_resp_q     [NUM_JOBS];
  dma_kind_e                          job_kind_q     [NUM_JOBS];
  logic       [ $bits(req_i.tag)-1:0] job_tag_q      [NUM_JOBS];
  logic       [        SLOT_BITS-1:0] job_slot_q     [NUM_JOBS];
  logic       [         NUM_JOBS-1:0] job_ecc_q;
  logic       [         NUM_JOBS-1:0] job_tmo_q;
  // Narrow completions: first burst issued, dword-0 burst not yet.
  logic       [         NUM_JOBS-1:0] job_head_q;
  logic                               head_b_last;
  logic       [                  1:0] head_resp;
  logic                               head_err;
  logic                               tail_push;
  logic                               tail_in_ready;
  logic                               tail_valid;
  logic       [         JOB_BITS-1:0] tail_job;
  logic       [ $clog2(NUM_CJ+1)-1:0] tail_count;
  logic                               tail_fire;
  logic       [   HOST_ADDR_BITS-1:0] tail_addr;
  logic       [         CPL_BITS-1:0] tail_data;
  logic       [         JOB_BITS-1:0] load_job;

  // Job being issued (AW stage).
  logic       [         JOB_BITS-1:0] cur_job_q;
  logic       [        SLOT_BITS-1:0] cur_slot_q;
  logic                               cur_meta_q;
  logic       [        WORD_BITS-1:0] next_word_q;
  logic       [        WORD_BITS-1:0] burst_word;

  // Bursts to the data stage.
  logic                               wq_in_valid;
  logic                               wq_in_ready;
  logic                               wq_cpl_ready;
  w_burst_t                           wq_in;
  w_cpl_t                             cq_in;

  // AW register and IDs.
  logic                               aw_valid_q;
  logic       [          ID_BITS-1:0] aw_id_q;
  logic       [        ADDR_BITS-1:0] aw_addr_q;
  logic       [         LEN_BITS-1:0] aw_len_q;
  logic                               aw_fire;
  logic                               id_avail;
  logic       [         IDX_BITS-1:0] id_new;
  logic       [          NUM_IDS-1:0] id_busy;
  logic       [         JOB_BITS-1:0] ctx_job_q      [ NUM_IDS];
  logic       [          NUM_IDS-1:0] ctx_cpl_q;
  logic       [         CNT_BITS-1:0] b2h_ids_q;
  logic                               b2h_id_ok;

  // Time-outs and quarantined IDs.
  logic                               exp_valid;
  logic       [         IDX_BITS-1:0] exp_id;
  logic       [          NUM_IDS-1:0] quar;
  logic       [          NUM_IDS-1:0] quar_set;
  logic                               tmo_take;
  logic       [         JOB_BITS-1:0] tmo_job;
  logic                               tmo_is_cpl;
  logic                               b_drop;

  // Buffer ECC events and W channel from the data stage.
  logic                               ecc_err;
  logic       [         JOB_BITS-1:0] ecc_job;
  logic                               w_valid;
  logic       [        DATA_BITS-1:0] w_data;
  logic       [        STRB_BITS-1:0] w_strb;
  logic                               w_last;

  // B path and responses.
  logic                               b_valid_q;
  logic       [          ID_BITS-1:0] b_id_q;
  logic       [                  1:0] b_resp_q;
  logic       [         IDX_BITS-1:0] bid;
  logic       [         JOB_BITS-1:0] b_job;
  logic                               job_done;
  logic                               done_is_cpl;
  logic                               done_in_ready;
  logic                               done_valid;
  logic       [         JOB_BITS-1:0] done_job;
  logic       [$clog2(NUM_B2H+1)-1:0] done_count;
  logic                               rsp_fire;
  logic                               cdone_in_ready;
  logic                               cdone_valid;
  logic       [         JOB_BITS-1:0] cdone_job;
  logic       [ $clog2(NUM_CJ+1)-1:0] cdone_count;
  logic                               cpl_rsp_fire;

  assign req_is_cpl = (req_i.kind == DMA_CPL_WR);
  assign job_free   = ~job_busy_q;
  // Free entries of the job's own kind.
  assign job_cand   = job_free & (req_is_cpl ? CPL_JOBS : ~CPL_JOBS);
  assign job_lowest = job_cand & (~job_cand + 1'b1);

  always_comb begin
    job_new = '0;
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      if (job_lowest[j]) begin
        job_new = JOB_BITS'(j);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job acceptance: a B2H job is taken as soon as the walker has handed over the previous
  // B2H job's last burst; earlier jobs finish their data and wait for their B responses in
  // the job table meanwhile. A CPL_WR job is taken into the completion job queue whatever
  // the B2H side does. A job waits only for an entry of its own kind.
  // ---------------------------------------------------------------------------------------
  assign walk_job_valid = req_valid_i && (state_q == E_IDLE) && (job_cand != '0) && !req_is_cpl;
  assign req_ready_o    = (job_cand != '0) &&
                          (req_is_cpl ? cjq_in_ready : ((state_q == E_IDLE) && walk_job_ready));
  assign req_fire = req_valid_i && req_ready_o;

  // Completion jobs in acceptance order; two places, so one is taken while the other
  // waits for the AW register.
  assign cjq_in = '{job: job_new, addr: req_i.addr, data: req_i.data};

  idn_fifo_sync #(
      .T    (cpl_job_t),
      .DEPTH(2)
  ) u_cpl_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire && req_is_cpl),
      .in_ready_o (cjq_in_ready),
      .in_data_i  (cjq_in),
      .out_valid_o(cjq_valid),
      .out_ready_i(cpl_aw_fire),
      .out_data_o (cjq_head),
      .count_o    (cjq_count)
  );

  idn_dma_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (walk_job_valid),
      .job_ready_o   (walk_job_ready),
      .job_sg_i      (req_i.sg),
      .job_off_i     (req_i.sg_off),
      .job_len_i     (req_i.len),
      .job_meta_i    (req_i.meta),
      .job_meta_off_i(req_i.meta_off),
      .burst_valid_o (burst_valid),
      .burst_ready_i (burst_ready),
      .burst_gaddr_o (burst_gaddr),
      .burst_beats_o (burst_beats),
      .burst_first_o (burst_first),
      .burst_last_o  (burst_last)
  );

  // ---------------------------------------------------------------------------------------
  // AW stage: one AW per burst, each burst also queued for the data stage. A completion
  // needs room in the completion queue as well. Order of service: a dword-0 burst, a
  // completion's first burst, a B2H burst; the first two need only an ID (DMA_CPL_IDS are
  // kept from B2H bursts) and the AW register, so a B2H burst waiting for a data ID or W
  // queue room never holds them. Completions are few (one per command), so B2H bursts
  // get the AW register in the other cycles. The bursts of a B2H job that timed out are
  // taken from the walker without an AW.
  // ---------------------------------------------------------------------------------------
  assign aw_fire = aw_valid_q && aw_ready_i;
  assign aw_free = !aw_valid_q || aw_ready_i;
  assign b2h_id_ok = (b2h_ids_q < CNT_BITS'(B2H_IDS));
  assign tail_fire = tail_valid && id_avail && aw_free && wq_cpl_ready;
  assign cpl_aw_fire = cjq_valid && !tail_valid && id_avail && aw_free && wq_cpl_ready;
  assign burst_ready = (state_q == E_WALK) &&
                       (cur_dead_q || (id_avail && b2h_id_ok && aw_free && wq_in_ready &&
                                       !tail_fire && !cpl_aw_fire));
  assign burst_take = burst_valid && burst_ready;
  assign burst_fire = burst_take && !cur_dead_q;
  assign aw_load = burst_fire || cpl_aw_fire || tail_fire;

  always_comb begin
    if (tail_fire) begin
      load_job = tail_job;
    end else if (cpl_aw_fire) begin
      load_job = cjq_head.job;
    end else begin
      load_job = cur_job_q;
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      E_IDLE: begin
        if (req_fire && !req_is_cpl) begin
          state_d = E_WALK;
        end
      end
      E_WALK: begin
        if (burst_take && burst_last) begin
          state_d = E_IDLE;
        end
      end
      default: state_d = E_IDLE;
    endcase
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= E_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Current-job registers of the B2H job being walked; the slot word of its next burst.
  always_ff @(posedge clk_i) begin
    if (req_fire && !req_is_cpl) begin
      cur_job_q  <= job_new;
      cur_slot_q <= req_i.slot;
      cur_meta_q <= req_i.meta;
    end
    if (burst_fire) begin
      next_word_q <= burst_word + WORD_BITS'(burst_beats);
    end
  end

  // A metadata granule follows the data in the slot (the walker's next burst).
  assign burst_word = burst_first ? '0 : next_word_q;

  // A completion's first burst: its beats after dword 0's (all of them on a wide bus); the
  // dword-0 burst: beat 0 alone.
  always_comb begin
    wq_in_valid  = aw_load;
    wq_in        = '0;
    wq_in.is_cpl = cpl_aw_fire || tail_fire;
    wq_in.id     = id_new;
    wq_in.job    = load_job;
    wq_in.slot   = cur_slot_q;
    wq_in.word   = burst_word;
    wq_in.beats  = burst_beats;
    wq_in.meta   = cur_meta_q && burst_fire;
    cq_in        = '{data: cjq_head.data, addr_lsb: cjq_head.addr[BEAT_SIZE-1:0]};
    if (cpl_aw_fire) begin
      wq_in.word  = WORD_BITS'(CPL_BEATS - CPL_HEAD_BEATS);
      wq_in.beats = BEAT_BITS'(CPL_HEAD_BEATS);
    end else if (tail_fire) begin
      wq_in.word  = '0;
      wq_in.beats = BEAT_BITS'(1);
      cq_in       = '{data: tail_data, addr_lsb: tail_addr[BEAT_SIZE-1:0]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Data stage: buffer reads and completion beats of the queued bursts, W FIFO, W channel.
  // ---------------------------------------------------------------------------------------
  idn_dma_wr_data #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .w_burst_t(w_burst_t),
      .w_cpl_t  (w_cpl_t)
  ) u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (wq_in_valid),
      .in_ready_o      (wq_in_ready),
      .in_cpl_ready_o  (wq_cpl_ready),
      .in_i            (wq_in),
      .in_cpl_i        (cq_in),
      .quar_i          (quar),
      .aw_valid_i      (aw_valid_q),
      .aw_ready_i      (aw_ready_i),
      .bufr_req_valid_o(bufr_req_valid_o),
      .bufr_req_ready_i(bufr_req_ready_i),
      .bufr_req_o      (bufr_req_o),
      .bufr_rsp_valid_i(bufr_rsp_valid_i),
      .bufr_rsp_i      (bufr_rsp_i),
      .ecc_err_o       (ecc_err),
      .ecc_job_o       (ecc_job),
      .w_valid_o       (w_valid),
      .w_ready_i       (w_ready_i),
      .w_data_o        (w_data),
      .w_strb_o        (w_strb),
      .w_last_o        (w_last)
  );

  // ---------------------------------------------------------------------------------------
  // AW register and IDs.
  // ---------------------------------------------------------------------------------------
  idn_dma_id_alloc #(
      .NUM_IDS(NUM_IDS)
  ) u_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_o(id_avail),
      .alloc_id_o   (id_new),
      .alloc_i      (aw_load),
      .free_i       (b_valid_q),
      .free_id_i    (bid),
      .busy_o       (id_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      aw_id_q   <= ID_BITS'(id_new);
      aw_addr_q <= ADDR_BITS'({burst_gaddr, GRAN_SHIFT'(0)});
      aw_len_q  <= LEN_BITS'(burst_beats - 1'b1);
    end else if (cpl_aw_fire) begin
      aw_id_q   <= ID_BITS'(id_new);
      aw_addr_q <= ADDR_BITS'(cjq_head.addr + HOST_ADDR_BITS'(CPL_HEAD_OFF));
      aw_len_q  <= LEN_BITS'(CPL_HEAD_BEATS - 1);
    end else if (tail_fire) begin
      aw_id_q   <= ID_BITS'(id_new);
      aw_addr_q <= ADDR_BITS'(tail_addr);
      aw_len_q  <= '0;
    end
    if (aw_load) begin
      ctx_job_q[id_new] <= load_job;
    end
  end

  // IDs held by B2H bursts, at most B2H_IDS; the kind of each ID's burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cpl_q <= '0;
      b2h_ids_q <= '0;
    end else begin
      if (aw_load) begin
        ctx_cpl_q[id_new] <= !burst_fire;
      end
      if (burst_fire && !(b_valid_q && !ctx_cpl_q[bid])) begin
        b2h_ids_q <= b2h_ids_q + 1'b1;
      end else if (!burst_fire && b_valid_q && !ctx_cpl_q[bid]) begin
        b2h_ids_q <= b2h_ids_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // B path: registered (b_ready is always high: the done FIFO holds every job).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      b_id_q   <= b_id_i;
      b_resp_q <= b_resp_i;
    end
  end

  assign bid = IDX_BITS'(b_id_q);
  assign b_job = ctx_job_q[bid];
  // The late B of a quarantined ID frees the ID only.
  assign b_drop = b_valid_q && quar[bid];
  // The last B of a narrow completion's first burst: its dword-0 burst follows, unless the
  // response was an error (then the job ends: the entry is not made visible).
  assign head_b_last = b_valid_q && !b_drop && job_head_q[b_job] &&
                       (job_cnt_q[b_job] == CNT_BITS'(1));
  assign head_resp = worst(job_resp_q[b_job], b_resp_q);
  assign head_err = (head_resp == AXI_RESP_SLVERR) || (head_resp == AXI_RESP_DECERR);
  assign tail_push = head_b_last && !head_err;
  assign job_done    = b_valid_q && !b_drop && (job_cnt_q[b_job] == CNT_BITS'(1)) &&
                       (job_issued_q[b_job] || (job_head_q[b_job] && head_err));

  // ---------------------------------------------------------------------------------------
  // Time-out: the lowest expired ID is taken unless its own B is in the B register (the B
  // goes first and frees the ID) or another job finishes in this cycle (one entry into the
  // done FIFOs per cycle). The job ends: its outstanding IDs, the ID loaded into the AW
  // register now included, are quarantined.
  // ---------------------------------------------------------------------------------------
  idn_dma_tmo #(
      .NUM_IDS(NUM_IDS),
      .TICKS  (TMO_TICKS)
  ) u_tmo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tmo_tick_i),
      .start_i    (aw_fire),
      .start_id_i (IDX_BITS'(aw_id_q)),
      .end_i      (b_valid_q),
      .end_id_i   (bid),
      .quar_i     (quar_set),
      .exp_valid_o(exp_valid),
      .exp_id_o   (exp_id),
      .quar_o     (quar)
  );

  assign tmo_job    = ctx_job_q[exp_id];
  assign tmo_is_cpl = CPL_JOBS[tmo_job];
  assign tmo_take   = exp_valid && !(b_valid_q && (bid == exp_id)) && !job_done;
  assign tmo_o      = tmo_take;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      quar_set[i] = tmo_take && ((id_busy[i] && (ctx_job_q[i] == tmo_job)) ||
                                 (aw_load && (load_job == tmo_job) && (id_new == IDX_BITS'(i))));
    end
  end

  // The B2H job being walked timed out: its remaining bursts are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_dead_q <= 1'b0;
    end else if (req_fire && !req_is_cpl) begin
      cur_dead_q <= 1'b0;
    end else if (tmo_take && (state_q == E_WALK) && (cur_job_q == tmo_job)) begin
      cur_dead_q <= 1'b1;
    end
  end

  // Job table: outstanding bursts (AW issued minus B received), all-issued flag, worst
  // response. One B per cycle, so one job finishes per cycle at most.
  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      job_alloc[j] = req_fire && (job_new == JOB_BITS'(j));
      job_inc[j]   = aw_load && (load_job == JOB_BITS'(j));
      job_dec[j]   = b_valid_q && !b_drop && (b_job == JOB_BITS'(j));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q   <= '0;
      job_issued_q <= '0;
      job_head_q   <= '0;
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        job_cnt_q[j]  <= '0;
        job_resp_q[j] <= AXI_RESP_OKAY;
      end
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (job_alloc[j]) begin
          job_busy_q[j]   <= 1'b1;
          job_issued_q[j] <= 1'b0;
          job_head_q[j]   <= 1'b0;
          job_cnt_q[j]    <= '0;
          job_resp_q[j]   <= AXI_RESP_OKAY;
        end else begin
          if ((rsp_fire && (done_job == JOB_BITS'(j))) ||
              (cpl_rsp_fire && (cdone_job == JOB_BITS'(j)))) begin
            job_busy_q[j] <= 1'b0;
          end
          if (job_inc[j] && (tail_fire || (cpl_aw_fire && !CPL_SPLIT) ||
                             (burst_fire && burst_last))) begin
            job_issued_q[j] <= 1'b1;
          end
          if (job_inc[j] && cpl_aw_fire && CPL_SPLIT) begin
            job_head_q[j] <= 1'b1;
          end else if (head_b_last && (b_job == JOB_BITS'(j))) begin
            job_head_q[j] <= 1'b0;
          end
          if (job_inc[j] && !job_dec[j]) begin
            job_cnt_q[j] <= job_cnt_q[j] + 1'b1;
          end else if (job_dec[j] && !job_inc[j]) begin
            job_cnt_q[j] <= job_cnt_q[j] - 1'b1;
          end
          if (job_dec[j]) begin
            job_resp_q[j] <= worst(job_resp_q[j], b_resp_q);
          end
        end
      end
    end
  end

  // Buffer ECC: a double-bit error in any word the job read marks the job; its response
  // leaves after all of its B responses, so after all of its buffer responses (a job that
  // timed out reads no more words once its IDs are quarantined). Time-out: the job's
  // response carries it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ecc_q <= '0;
      job_tmo_q <= '0;
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (job_alloc[j]) begin
          job_ecc_q[j] <= 1'b0;
          job_tmo_q[j] <= 1'b0;
        end else begin
          if (ecc_err && (ecc_job == JOB_BITS'(j))) begin
            job_ecc_q[j] <= 1'b1;
          end
          if (tmo_take && (tmo_job == JOB_BITS'(j))) begin
            job_tmo_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      job_kind_q[job_new] <= req_i.kind;
      job_tag_q[job_new]  <= req_i.tag;
      job_slot_q[job_new] <= req_i.slot;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dword-0 bursts of narrow completions: the address and entry of each completion job,
  // and the jobs whose first burst has answered OKAY, in answer order.
  // ---------------------------------------------------------------------------------------
  if (CPL_SPLIT) begin : gen_cpl_tail
    localparam int unsigned CJ_BITS = (NUM_CJ <= 2) ? 1 : $clog2(NUM_CJ);

    logic [HOST_ADDR_BITS-1:0] cj_addr_q[NUM_CJ];
    logic [      CPL_BITS-1:0] cj_data_q[NUM_CJ];
    logic [       CJ_BITS-1:0] new_cj;
    logic [       CJ_BITS-1:0] head_cj;

    assign new_cj  = CJ_BITS'(job_new - JOB_BITS'(NUM_B2H));
    assign head_cj = CJ_BITS'(tail_job - JOB_BITS'(NUM_B2H));

    always_ff @(posedge clk_i) begin
      for (int unsigned c = 0; c < NUM_CJ; c++) begin
        if (req_fire && req_is_cpl && (new_cj == CJ_BITS'(c))) begin
          cj_addr_q[c] <= req_i.addr;
          cj_data_q[c] <= req_i.data;
        end
      end
    end

    // The FIFO holds one entry per completion job at most (asserted at the push).
    logic unused_tail_count;
    assign unused_tail_count = ^tail_count;

    assign tail_addr = cj_addr_q[head_cj];
    assign tail_data = cj_data_q[head_cj];

    idn_fifo_sync #(
        .T    (logic [JOB_BITS-1:0]),
        .DEPTH(NUM_CJ)
    ) u_tail_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (tail_push),
        .in_ready_o (tail_in_ready),
        .in_data_i  (b_job),
        .out_valid_o(tail_valid),
        .out_ready_i(tail_fire),
        .out_data_o (tail_job),
        .count_o    (tail_count)
    );
  end else begin : gen_cpl_whole_job
    assign tail_addr     = '0;
    assign tail_data     = '0;
    assign tail_valid    = 1'b0;
    assign tail_job      = '0;
    assign tail_in_ready = 1'b1;
    assign tail_count    = '0;
    logic unused_tail;
    assign unused_tail = ^{tail_count, tail_in_ready, job_head_q};
  end

  // Finished jobs, one queue per kind: the front end may hold off B2H responses, never
  // completion responses.
  assign done_is_cpl = (job_kind_q[b_job] == DMA_CPL_WR);

  idn_fifo_sync #(
      .T    (logic [JOB_BITS-1:0]),
      .DEPTH(NUM_B2H)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i ((job_done && !done_is_cpl) || (tmo_take && !tmo_is_cpl)),
      .in_ready_o (done_in_ready),
      .in_data_i  (job_done ? b_job : tmo_job),
      .out_valid_o(done_valid),
      .out_ready_i(rsp_ready_i),
      .out_data_o (done_job),
      .count_o    (done_count)
  );

  idn_fifo_sync #(
      .T    (logic [JOB_BITS-1:0]),
      .DEPTH(NUM_CJ)
  ) u_cpl_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i ((job_done && done_is_cpl) || (tmo_take && tmo_is_cpl)),
      .in_ready_o (cdone_in_ready),
      .in_data_i  (job_done ? b_job : tmo_job),
      .out_valid_o(cdone_valid),
      .out_ready_i(cpl_rsp_ready_i),
      .out_data_o (cdone_job),
      .count_o    (cdone_count)
  );

  // The completion job queue is read through its valid only.
  logic unused_cjq_count;
  assign unused_cjq_count = ^cjq_count;

  assign rsp_valid_o      = done_valid;
  assign rsp_fire         = done_valid && rsp_ready_i;
  assign cpl_rsp_valid_o  = cdone_valid;
  assign cpl_rsp_fire     = cdone_valid && cpl_rsp_ready_i;

  always_comb begin
    rsp_o = '0;
    rsp_o.kind = job_kind_q[done_job];
    rsp_o.tag = job_tag_q[done_job];
    rsp_o.slot = job_slot_q[done_job];
    rsp_o.resp = job_tmo_q[done_job] ? worst(job_resp_q[done_job], AXI_RESP_SLVERR) :
        job_resp_q[done_job];
    rsp_o.timeout = job_tmo_q[done_job];
    rsp_o.buf_ecc = job_ecc_q[done_job];
  end

  always_comb begin
    cpl_rsp_o = '0;
    cpl_rsp_o.kind = DMA_CPL_WR;
    cpl_rsp_o.tag = job_tag_q[cdone_job];
    cpl_rsp_o.slot = job_slot_q[cdone_job];
    cpl_rsp_o.resp = job_tmo_q[cdone_job] ? worst(job_resp_q[cdone_job], AXI_RESP_SLVERR) :
        job_resp_q[cdone_job];
    cpl_rsp_o.timeout = job_tmo_q[cdone_job];
  end

  // The read-channel fields stay zero; idn_dma merges the two engines' requests by OR.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw.id    = aw_id_q;
    axi_req_o.aw.addr  = aw_addr_q;
    axi_req_o.aw.len   = aw_len_q;
    axi_req_o.aw.size  = 3'(BEAT_SIZE);
    axi_req_o.aw.burst = AXI_BURST_INCR;
    axi_req_o.aw.cache = AXI_CACHE;
    axi_req_o.aw.prot  = AXI_PROT;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = 1'b1;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_req_valid_held_until_ready :
  assert property (@(posedge clk_i) (req_valid_i && !req_ready_o) |=> req_valid_i);
  assert_req_stable_until_ready :
  assert property (@(posedge clk_i) (req_valid_i && !req_ready_o) |=> $stable(req_i));
  assert_req_kind_is_write :
  assert property (@(posedge clk_i)
    req_valid_i |-> (req_i.kind == DMA_B2H || req_i.kind == DMA_CPL_WR));
  assert_b2h_meta_fits_slot :
  assert property (@(posedge clk_i)
    (req_valid_i && !req_is_cpl && req_i.meta) |-> (32'(req_i.len) < SLOT_GRANS));
  assert_b2h_fits_one_slot :
  assert property (@(posedge clk_i)
    (req_valid_i && !req_is_cpl) |-> (32'(req_i.len) <= SLOT_GRANS && req_i.len != '0));
  assert_cpl_addr_aligned :
  assert property (@(posedge clk_i)
    (req_valid_i && req_is_cpl) |-> (req_i.addr[CPL_SHIFT-1:0] == '0));
  assert_aw_held_until_ready :
  assert property (@(posedge clk_i) (aw_valid_q && !aw_ready_i) |=> (aw_valid_q && $stable(
      aw_id_q
  ) && $stable(
      aw_addr_q
  ) && $stable(
      aw_len_q
  )));
  assert_aw_id_below_limit :
  assert property (@(posedge clk_i) aw_valid_q |-> (32'(aw_id_q) < NUM_IDS));
  assert_aw_inside_4k_page :
  assert property (@(posedge clk_i)
    aw_valid_q |-> (((32'(aw_addr_q) % PAGE_BYTES) & ~32'(BEAT_BYTES - 1)) +
                    (32'(aw_len_q) + 1) * BEAT_BYTES <= PAGE_BYTES));
  assert_b_id_outstanding :
  assert property (@(posedge clk_i) b_valid_q |-> ((32'(b_id_q) < NUM_IDS) && id_busy[bid]));
  assert_completions_within_busy_jobs :
  assert property (@(posedge clk_i) 32'(done_count) + 32'(cdone_count) <= 32'($countones(
      job_busy_q
  )));
  assert_done_fifo_no_overflow :
  assert property (@(posedge clk_i)
    ((job_done && !done_is_cpl) || (tmo_take && !tmo_is_cpl)) |-> done_in_ready);
  assert_cpl_done_fifo_no_overflow :
  assert property (@(posedge clk_i)
    ((job_done && done_is_cpl) || (tmo_take && tmo_is_cpl)) |-> cdone_in_ready);
  assert_job_done_once :
  assert property (@(posedge clk_i) !(job_done && tmo_take));
  assert_timed_out_job_live_and_once :
  assert property (@(posedge clk_i) tmo_take |-> (job_busy_q[tmo_job] && !job_tmo_q[tmo_job]));
  assert_finished_job_not_timed_out :
  assert property (@(posedge clk_i) job_done |-> !job_tmo_q[b_job]);
  assert_cpl_job_queue_no_overflow :
  assert property (@(posedge clk_i) (req_fire && req_is_cpl) |-> cjq_in_ready);
  assert_cpl_job_of_cpl_entry :
  assert property (@(posedge clk_i) cjq_valid |-> CPL_JOBS[cjq_head.job]);
  assert_b2h_ids_within_limit :
  assert property (@(posedge clk_i) 32'(b2h_ids_q) <= B2H_IDS);
  assert_job_entry_of_its_kind :
  assert property (@(posedge clk_i) req_fire |-> (CPL_JOBS[job_new] == req_is_cpl));
  assert_tail_fifo_no_overflow :
  assert property (@(posedge clk_i) tail_push |-> tail_in_ready);
  // A completion's dword-0 beat is written only after every B of its other beats.
  assert_dword0_after_other_responses :
  assert property (@(posedge clk_i)
    tail_fire |-> (job_head_q[tail_job] == 1'b0 && job_cnt_q[tail_job] == '0 &&
                   !job_issued_q[tail_job]));
  assert_b2h_rsp_is_b2h :
  assert property (@(posedge clk_i) rsp_valid_o |-> (rsp_o.kind == DMA_B2H));
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
  assert_cpl_rsp_held_until_ready :
  assert property (@(posedge clk_i)
    (cpl_rsp_valid_o && !cpl_rsp_ready_i) |=> (cpl_rsp_valid_o && $stable(
      cpl_rsp_o
  )));
`endif

endmodule
