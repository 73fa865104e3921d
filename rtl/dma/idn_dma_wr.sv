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
// Time-out: each burst is timed from the host's taking its AW and data to its B; past
// it the job ends (one response, SLVERR, timeout set), its outstanding IDs are
// quarantined (late B dropped, their W beats not yet sent go out with no strobe and no
// buffer read) and its bursts not yet issued are dropped. A burst or completion that
// waits for a free ID past the same bound (every ID held by addresses the host accepted)
// ends its job in the same way (tmo_o not pulsed; id_stall_o instead). Job entries, IDs,
// timers and done FIFOs: idn_dma_jobs; completion job queue and dword-0: idn_dma_wr_cpl.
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
    // Prescaler ticks per time-out (idn_dma_tmo); width of the host-side handshake count
    parameter  int unsigned           TMO_TICKS    = 8,
    parameter  int unsigned           ACC_BITS     = 7,
    localparam int unsigned           ID_BITS      = CFG.axi_id_bits
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Time-out prescaler tick (idn_dma), a pulse per transaction that timed out and one per
    // job ended by its wait for an ID (AXI_STALL_WID)
    input  logic                       tmo_tick_i,
    output logic                       tmo_o,
    // Writes taken whole (AW and last W beat) at the host side of idn_axi_cdc (binary,
    // core domain): a burst's response time-out starts once it is counted there
    input  logic        [ACC_BITS-1:0] aw_acc_i,
    output logic                       id_stall_o,
    // Jobs from the front end
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  dma_wr_req_t                req_i,
    // B2H job responses
    output logic                       rsp_valid_o,
    input  logic                       rsp_ready_i,
    output dma_wr_rsp_t                rsp_o,
    // CPL_WR job responses, apart from the B2H ones so that they never wait behind them
    output logic                       cpl_rsp_valid_o,
    input  logic                       cpl_rsp_ready_i,
    output dma_wr_rsp_t                cpl_rsp_o,
    // Buffer read port (B2H data)
    output logic                       bufr_req_valid_o,
    input  logic                       bufr_req_ready_i,
    output buf_req_t                   bufr_req_o,
    input  logic                       bufr_rsp_valid_i,
    input  buf_rsp_t                   bufr_rsp_i,
    // AXI4 write channels: AW, W and b_ready in axi_req_o (its read-channel fields are
    // zero), AW and W ready and B from the bus
    output axi_req_t                   axi_req_o,
    input  logic                       aw_ready_i,
    input  logic                       w_ready_i,
    input  logic                       b_valid_i,
    input  logic        [ ID_BITS-1:0] b_id_i,
    input  logic        [         1:0] b_resp_i
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_wr: invalid configuration");
  end
  // verilog_format: off (the formatter breaks $bits of a type onto several lines)
  localparam bit TYPES_SET = ($bits(axi_req_t) > 1) && ($bits(dma_wr_req_t) > 1) &&
                             ($bits(dma_wr_rsp_t) > 1) && ($bits(buf_req_t) > 1) &&
                             ($bits(buf_rsp_t) > 1);
  // verilog_format: on
  if (!TYPES_SET) begin : gen_type_check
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
  localparam int unsigned GRAN_SHIFT = $clog2(GRANULE_BYTES);
  localparam int unsigned NUM_IDS = CFG.axi_max_writes;
  localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS);
  // Waiters for an ID, in order of service: a dword-0 burst, a completion, a B2H burst.
  localparam int unsigned W_TAIL = 0;
  localparam int unsigned W_CPL = 1;
  localparam int unsigned W_B2H = 2;
  localparam int unsigned NUM_WAITS = 3;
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
  localparam logic [NUM_JOBS-1:0] CPL_JOBS = {{NUM_CJ{1'b1}}, {NUM_B2H{1'b0}}};
  // Walker output widths.
  localparam int unsigned GADDR_BITS = HOST_ADDR_BITS - GRAN_SHIFT;
  localparam int unsigned BEAT_BITS = 9;
  localparam int unsigned LEN_BITS = 8;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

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

  // What a job's response carries from its request.
  typedef struct packed {
    dma_kind_e                   kind;
    logic [$bits(req_i.tag)-1:0] tag;
    logic [SLOT_BITS-1:0]        slot;
  } job_info_t;

  // Job acceptance and walker.
  logic                       req_is_cpl;
  logic                       req_fire;
  logic                       walk_job_valid;
  logic                       walk_job_ready;
  logic                       burst_valid;
  logic                       burst_ready;
  logic      [GADDR_BITS-1:0] burst_gaddr;
  logic      [ BEAT_BITS-1:0] burst_beats;
  logic                       burst_first;
  logic                       burst_last;
  logic                       cpl_aw_fire;
  logic                       cjq_in_ready;
  logic                       cjq_valid;
  cpl_job_t                   cjq_in;
  cpl_job_t                   cjq_head;
  logic                       aw_load;
  logic                       job_avail;
  logic      [  JOB_BITS-1:0] job_new;
  job_info_t                  job_info;
  logic      [  NUM_JOBS-1:0] job_idle;
  logic                       issue_last;
  // Narrow completions: first burst issued, dword-0 burst not yet.
  logic      [  NUM_JOBS-1:0] job_head;
  logic                       cpl_end;
  logic                       tail_valid;
  cpl_job_t                   tail;
  logic                       tail_fire;
  logic      [  JOB_BITS-1:0] load_job;

  // AW stage.
  logic                       aw_idle;
  logic                       aw_valid;
  logic                       b2h_wait;
  logic      [  JOB_BITS-1:0] cur_job;

  // Bursts to the data stage.
  logic                       wq_in_valid;
  logic                       wq_in_ready;
  logic                       wq_cpl_ready;
  w_burst_t                   wq_in;
  w_cpl_t                     cq_in;

  // AW register and IDs.
  logic      [   ID_BITS-1:0] aw_id;
  logic      [ ADDR_BITS-1:0] aw_addr;
  logic      [  LEN_BITS-1:0] aw_len;
  logic                       aw_fire;
  logic                       id_avail;
  logic      [  IDX_BITS-1:0] id_new;
  logic      [   NUM_IDS-1:0] id_busy;

  // Time-outs, ID waits and quarantined IDs.
  logic      [   NUM_IDS-1:0] quar;
  logic                       tmo_take;
  logic      [  IDX_BITS-1:0] tmo_id;
  logic                       tmo_has_job;
  logic      [ NUM_WAITS-1:0] id_wait;
  logic      [  JOB_BITS-1:0] wait_job       [NUM_WAITS];
  logic      [ NUM_WAITS-1:0] id_wait_end;
  logic                       kill;
  logic      [  JOB_BITS-1:0] kill_job;

  // Buffer ECC events and W channel from the data stage.
  logic                       ecc_err;
  logic      [  JOB_BITS-1:0] ecc_job;
  logic                       w_valid;
  logic      [ DATA_BITS-1:0] w_data;
  logic      [ STRB_BITS-1:0] w_strb;
  logic                       w_last;

  // B path and responses.
  logic                       b_valid_q;
  logic      [   ID_BITS-1:0] b_id_q;
  logic      [           1:0] b_resp_q;
  logic      [  IDX_BITS-1:0] bid;
  logic                       b_quar;
  logic                       b_has_job;
  logic      [  JOB_BITS-1:0] b_job;
  logic                       b_only;
  logic      [           1:0] b_worst;
  logic                       job_done;
  logic      [           1:0] done_valid;
  logic      [           1:0] done_ready;
  logic      [  JOB_BITS-1:0] done_job       [        2];
  job_info_t                  done_info      [        2];
  logic      [           1:0] done_resp      [        2];
  logic      [           1:0] done_tmo;
  logic      [           1:0] done_flag;

  assign req_is_cpl = (req_i.kind == DMA_CPL_WR);
  assign job_info = '{kind: req_i.kind, tag: req_i.tag, slot: req_i.slot};

  // ---------------------------------------------------------------------------------------
  // Job acceptance: a B2H job is taken as soon as the walker has handed over the previous
  // B2H job's last burst; earlier jobs finish their data and wait for their B responses in
  // the job table meanwhile. A CPL_WR job is taken into the completion job queue whatever
  // the B2H side does. A job waits only for an entry of its own kind.
  // ---------------------------------------------------------------------------------------
  assign walk_job_valid = req_valid_i && aw_idle && job_avail && !req_is_cpl;
  assign req_ready_o    = job_avail && (req_is_cpl ? cjq_in_ready : (aw_idle && walk_job_ready));
  assign req_fire = req_valid_i && req_ready_o;

  // Completion jobs in acceptance order and the dword-0 bursts of narrow completions.
  assign cjq_in = '{job: job_new, addr: req_i.addr, data: req_i.data};

  idn_dma_wr_cpl #(
      .CFG      (CFG),
      .cpl_job_t(cpl_job_t)
  ) u_cpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (req_fire && req_is_cpl),
      .job_ready_o (cjq_in_ready),
      .job_i       (cjq_in),
      .head_valid_o(cjq_valid),
      .head_o      (cjq_head),
      .pop_i       (cpl_aw_fire),
      .drop_i      (id_wait_end[W_CPL]),
      .b_last_i    (b_valid_q && !b_quar && b_only),
      .b_job_i     (b_job),
      .b_worst_i   (b_worst),
      .end_o       (cpl_end),
      .tail_valid_o(tail_valid),
      .tail_o      (tail),
      .tail_pop_i  (tail_fire),
      .tail_drop_i (id_wait_end[W_TAIL]),
      .job_head_o  (job_head)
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
  // AW stage: one AW per burst, each burst also queued for the data stage; dword-0 bursts
  // first, then completions, then B2H bursts (idn_dma_wr_aw).
  // ---------------------------------------------------------------------------------------
  idn_dma_wr_aw #(
      .CFG      (CFG),
      .w_burst_t(w_burst_t),
      .w_cpl_t  (w_cpl_t),
      .cpl_job_t(cpl_job_t)
  ) u_aw (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idle_o        (aw_idle),
      .job_start_i   (req_fire && !req_is_cpl),
      .job_i         (job_new),
      .job_slot_i    (req_i.slot),
      .job_meta_i    (req_i.meta),
      .burst_valid_i (burst_valid),
      .burst_ready_o (burst_ready),
      .burst_gaddr_i (burst_gaddr),
      .burst_beats_i (burst_beats),
      .burst_first_i (burst_first),
      .burst_last_i  (burst_last),
      .cpl_valid_i   (cjq_valid),
      .cpl_i         (cjq_head),
      .cpl_fire_o    (cpl_aw_fire),
      .tail_valid_i  (tail_valid),
      .tail_i        (tail),
      .tail_fire_o   (tail_fire),
      .id_avail_i    (id_avail),
      .id_i          (id_new),
      .b_valid_i     (b_valid_q),
      .b_id_i        (bid),
      .kill_i        (kill),
      .kill_job_i    (kill_job),
      .load_o        (aw_load),
      .load_job_o    (load_job),
      .load_last_o   (issue_last),
      .b2h_wait_o    (b2h_wait),
      .cur_job_o     (cur_job),
      .wq_valid_o    (wq_in_valid),
      .wq_ready_i    (wq_in_ready),
      .wq_cpl_ready_i(wq_cpl_ready),
      .wq_o          (wq_in),
      .cq_o          (cq_in),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready_i),
      .aw_id_o       (aw_id),
      .aw_addr_o     (aw_addr),
      .aw_len_o      (aw_len),
      .aw_fire_o     (aw_fire)
  );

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
      .aw_valid_i      (aw_valid),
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

  // ---------------------------------------------------------------------------------------
  // Job table, IDs, timers and done FIFOs (idn_dma_jobs). A time-out is taken unless the
  // expired ID's own B is in the B register (the B goes first and frees the ID) or another
  // job finishes in this cycle. The job ends: its outstanding IDs, the ID loaded into the
  // AW register now included, are quarantined; a late B frees its ID only. A dword-0
  // burst, a completion or a B2H burst that waits for an ID while none it may take is
  // free ends its job in the same way past the bound.
  // ---------------------------------------------------------------------------------------
  assign id_wait[W_TAIL] = tail_valid && !id_avail;
  assign id_wait[W_CPL] = cjq_valid && !id_avail;
  assign id_wait[W_B2H] = b2h_wait;
  assign wait_job[W_TAIL] = tail.job;
  assign wait_job[W_CPL] = cjq_head.job;
  assign wait_job[W_B2H] = cur_job;

  idn_dma_jobs #(
      .NUM_IDS  (NUM_IDS),
      .NUM_K0   (NUM_B2H),
      .NUM_K1   (NUM_CJ),
      .NUM_WAITS(NUM_WAITS),
      .TICKS    (TMO_TICKS),
      .ACC_BITS (ACC_BITS),
      .info_t   (job_info_t)
  ) u_jobs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tmo_tick_i),
      .alloc_kind_i   (req_is_cpl),
      .alloc_valid_o  (job_avail),
      .alloc_job_o    (job_new),
      .alloc_i        (req_fire),
      .alloc_info_i   (job_info),
      .id_valid_o     (id_avail),
      .id_o           (id_new),
      .id_busy_o      (id_busy),
      .issue_i        (aw_load),
      .issue_has_job_i(1'b1),
      .issue_job_i    (load_job),
      .issue_last_i   (issue_last),
      .addr_i         (aw_fire),
      .addr_id_i      (IDX_BITS'(aw_id)),
      .acc_i          (aw_acc_i),
      .rsp_valid_i    (b_valid_q),
      .rsp_id_i       (bid),
      .rsp_quar_o     (b_quar),
      .rsp_has_job_o  (b_has_job),
      .rsp_job_o      (b_job),
      .rsp_only_o     (b_only),
      .rsp_worst_o    (b_worst),
      .beat_i         (b_valid_q),
      .beat_resp_i    (b_resp_q),
      .beat_last_i    (1'b1),
      .end_i          (cpl_end),
      .job_done_o     (job_done),
      .flag_i         (ecc_err),
      .flag_job_i     (ecc_job),
      .wait_i         (id_wait),
      .wait_has_job_i ('1),
      .wait_job_i     (wait_job),
      .wait_end_o     (id_wait_end),
      .tmo_o          (tmo_take),
      .tmo_id_o       (tmo_id),
      .tmo_has_job_o  (tmo_has_job),
      .kill_o         (kill),
      .kill_job_o     (kill_job),
      .quar_o         (quar),
      .job_idle_o     (job_idle),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_job_o     (done_job),
      .done_info_o    (done_info),
      .done_resp_o    (done_resp),
      .done_tmo_o     (done_tmo),
      .done_flag_o    (done_flag)
  );

  // Every write ID has a job; a completion response carries no buffer ECC.
  logic unused_jobs;
  assign unused_jobs = ^{b_has_job, tmo_id, tmo_has_job, job_done, done_flag[1], done_job[0], done_job[1]};

  assign tmo_o = tmo_take;
  assign id_stall_o = (id_wait_end != '0);

  // Finished jobs, one queue per kind: the front end may hold off B2H responses, never
  // completion responses.
  assign rsp_valid_o = done_valid[0];
  assign done_ready[0] = rsp_ready_i;
  assign cpl_rsp_valid_o = done_valid[1];
  assign done_ready[1] = cpl_rsp_ready_i;

  always_comb begin
    rsp_o         = '0;
    rsp_o.kind    = done_info[0].kind;
    rsp_o.tag     = done_info[0].tag;
    rsp_o.slot    = done_info[0].slot;
    rsp_o.resp    = done_resp[0];
    rsp_o.timeout = done_tmo[0];
    rsp_o.buf_ecc = done_flag[0];
  end

  always_comb begin
    cpl_rsp_o         = '0;
    cpl_rsp_o.kind    = DMA_CPL_WR;
    cpl_rsp_o.tag     = done_info[1].tag;
    cpl_rsp_o.slot    = done_info[1].slot;
    cpl_rsp_o.resp    = done_resp[1];
    cpl_rsp_o.timeout = done_tmo[1];
  end

  // The read-channel fields stay zero; idn_dma merges the two engines' requests by OR.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw.id    = aw_id;
    axi_req_o.aw.addr  = aw_addr;
    axi_req_o.aw.len   = aw_len;
    axi_req_o.aw.size  = 3'(BEAT_SIZE);
    axi_req_o.aw.burst = AXI_BURST_INCR;
    axi_req_o.aw.cache = AXI_CACHE;
    axi_req_o.aw.prot  = AXI_PROT;
    axi_req_o.aw_valid = aw_valid;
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
  assert_b_id_outstanding :
  assert property (@(posedge clk_i) b_valid_q |-> ((32'(b_id_q) < NUM_IDS) && id_busy[bid]));
  assert_cpl_job_of_cpl_entry :
  assert property (@(posedge clk_i) cjq_valid |-> CPL_JOBS[cjq_head.job]);
  assert_job_entry_of_its_kind :
  assert property (@(posedge clk_i) req_fire |-> (CPL_JOBS[job_new] == req_is_cpl));
  // A completion's dword-0 beat is written only after every B of its other beats.
  assert_dword0_after_other_responses :
  assert property (@(posedge clk_i) tail_fire |-> (!job_head[tail.job] && job_idle[tail.job]));
  assert_id_wait_end_only_while_waiting :
  assert property (@(posedge clk_i) (id_wait_end & ~id_wait) == '0);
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
