// idn_dma_wr_aw: AW stage of the DMA write engine. Loads the AW register (idn_dma_ax_reg)
// with one burst per cycle and pushes the same burst to the data stage (wq_*, and for a
// completion its bytes on cq_o). Order of service: a dword-0 burst, a completion's first
// burst, a B2H burst from the walker. The first two need a free ID, the AW register and
// room in the W and completion queues; a B2H burst needs in addition W queue room and an ID
// below the B2H limit (B2H_IDS, counted here), so a B2H burst waiting for a data ID never
// holds a completion. The B2H job being walked (job_start_i to its last burst) keeps its
// entry, slot, metadata flag and next slot word here; once it is killed its remaining
// bursts are taken from the walker without an AW.
// Latency: AW valid the cycle after the load. Throughput: one AW per cycle.
// Handshakes: valid/ready with the walker and on AW; tail and completion heads are taken
// with tail_fire_o and cpl_fire_o; the data-stage push is made only with room.
module idn_dma_wr_aw #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type w_burst_t = logic,
    parameter type w_cpl_t = logic,
    parameter type cpl_job_t = logic,
    localparam int unsigned NUM_IDS = CFG.axi_max_writes,
    localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS),
    localparam int unsigned JOB_BITS = $clog2(
        idn_cfg_pkg::dma_b2h_jobs(CFG) + idn_cfg_pkg::dma_cpl_jobs(CFG)
    ),
    localparam int unsigned SLOT_BITS = idn_cfg_pkg::slot_bits(CFG),
    localparam int unsigned GADDR_BITS = idn_cfg_pkg::HOST_ADDR_BITS - $clog2(
        idn_cfg_pkg::GRANULE_BYTES
    ),
    localparam int unsigned ADDR_BITS = CFG.axi_addr_bits,
    localparam int unsigned ID_BITS = CFG.axi_id_bits,
    localparam int unsigned BEAT_BITS = 9,
    localparam int unsigned LEN_BITS = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // B2H job taken by the engine (only while idle_o); the stage walks one at a time
    output logic                      idle_o,
    input  logic                      job_start_i,
    input  logic     [  JOB_BITS-1:0] job_i,
    input  logic     [ SLOT_BITS-1:0] job_slot_i,
    input  logic                      job_meta_i,
    // Walker bursts of that job
    input  logic                      burst_valid_i,
    output logic                      burst_ready_o,
    input  logic     [GADDR_BITS-1:0] burst_gaddr_i,
    input  logic     [ BEAT_BITS-1:0] burst_beats_i,
    input  logic                      burst_first_i,
    input  logic                      burst_last_i,
    // Completion job queue head and dword-0 burst head, taken when loaded
    input  logic                      cpl_valid_i,
    input  cpl_job_t                  cpl_i,
    output logic                      cpl_fire_o,
    input  logic                      tail_valid_i,
    input  cpl_job_t                  tail_i,
    output logic                      tail_fire_o,
    // IDs (idn_dma_jobs) and the B register (an ID of a B2H burst freed)
    input  logic     [  IDX_BITS-1:0] id_i,
    input  logic                      id_avail_i,
    input  logic     [  IDX_BITS-1:0] b_id_i,
    input  logic                      b_valid_i,
    // A job ended by a time-out or its ID wait
    input  logic     [  JOB_BITS-1:0] kill_job_i,
    input  logic                      kill_i,
    // Burst loaded: its job and whether it is the job's last; the B2H job waiting for an ID
    output logic     [  JOB_BITS-1:0] load_job_o,
    output logic                      load_o,
    output logic                      load_last_o,
    output logic     [  JOB_BITS-1:0] cur_job_o,
    output logic                      b2h_wait_o,
    // Push into the data stage
    output logic                      wq_valid_o,
    input  logic                      wq_ready_i,
    input  logic                      wq_cpl_ready_i,
    output w_burst_t                  wq_o,
    output w_cpl_t                    cq_o,
    // AXI4 AW channel
    output logic                      aw_valid_o,
    input  logic                      aw_ready_i,
    output logic     [   ID_BITS-1:0] aw_id_o,
    output logic     [ ADDR_BITS-1:0] aw_addr_o,
    output logic     [  LEN_BITS-1:0] aw_len_o,
    output logic                      aw_fire_o
);

  import idn_cfg_pkg::*;

  if (!cfg_valid(
          CFG
      ) || $bits(
          w_burst_t
      ) <= 1 || $bits(
          w_cpl_t
      ) <= 1 || $bits(
          cpl_job_t
      ) <= 1) begin : gen_cfg_check
    $error("idn_dma_wr_aw: invalid configuration, or a struct type parameter not overridden");
  end

  localparam int unsigned GRAN_SHIFT = $clog2(GRANULE_BYTES);
  localparam int unsigned BEAT_BYTES = CFG.axi_data_bits / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned WORD_BITS = word_bits(CFG);
  localparam int unsigned CNT_BITS = $clog2(NUM_IDS + 1);
  localparam int unsigned B2H_IDS = NUM_IDS - DMA_CPL_IDS;
  // A completion of several beats: dword 0 in a burst of its own after the others' B.
  localparam int unsigned CPL_BEATS = (BEAT_BYTES >= CPL_BYTES) ? 1 : CPL_BYTES / BEAT_BYTES;
  localparam bit CPL_SPLIT = (CPL_BEATS > 1);
  localparam int unsigned CPL_HEAD_BEATS = CPL_SPLIT ? CPL_BEATS - 1 : CPL_BEATS;
  localparam int unsigned CPL_HEAD_OFF = CPL_SPLIT ? BEAT_BYTES : 0;

  typedef enum logic {
    E_IDLE = 1'b0,  // take a B2H job
    E_WALK = 1'b1   // take the job's bursts from the walker, load AW, queue them
  } eng_state_e;

  eng_state_e                 state_q;
  logic                       aw_free;
  logic                       b2h_id_ok;
  logic                       burst_take;
  logic                       burst_fire;
  logic                       cur_dead_q;
  logic       [ JOB_BITS-1:0] cur_job_q;
  logic       [SLOT_BITS-1:0] cur_slot_q;
  logic                       cur_meta_q;
  logic       [WORD_BITS-1:0] next_word_q;
  logic       [WORD_BITS-1:0] burst_word;
  logic       [  NUM_IDS-1:0] ctx_cpl_q;
  logic       [ CNT_BITS-1:0] b2h_ids_q;
  logic       [  ID_BITS-1:0] load_id;
  logic       [ADDR_BITS-1:0] load_addr;
  logic       [ LEN_BITS-1:0] load_len;

  // ---------------------------------------------------------------------------------------
  // Service order. Completions are few (one per command) and each needs a B round trip
  // before its entry is used again, so B2H bursts get the AW register in the other cycles.
  // ---------------------------------------------------------------------------------------
  assign b2h_id_ok = (b2h_ids_q < CNT_BITS'(B2H_IDS));
  assign tail_fire_o = tail_valid_i && id_avail_i && aw_free && wq_cpl_ready_i;
  assign cpl_fire_o = cpl_valid_i && !tail_valid_i && id_avail_i && aw_free && wq_cpl_ready_i;
  assign burst_ready_o = (state_q == E_WALK) &&
                         (cur_dead_q || (id_avail_i && b2h_id_ok && aw_free && wq_ready_i &&
                                         !tail_fire_o && !cpl_fire_o));
  assign burst_take = burst_valid_i && burst_ready_o;
  assign burst_fire = burst_take && !cur_dead_q;
  assign load_o = burst_fire || cpl_fire_o || tail_fire_o;
  assign load_last_o = tail_fire_o || (cpl_fire_o && !CPL_SPLIT) || (burst_fire && burst_last_i);
  assign b2h_wait_o    = (state_q == E_WALK) && burst_valid_i && !cur_dead_q &&
                         !(id_avail_i && b2h_id_ok);
  assign idle_o = (state_q == E_IDLE);
  assign cur_job_o = cur_job_q;

  always_comb begin
    if (tail_fire_o) begin
      load_job_o = tail_i.job;
      load_addr  = ADDR_BITS'(tail_i.addr);
      load_len   = '0;
    end else if (cpl_fire_o) begin
      load_job_o = cpl_i.job;
      load_addr  = ADDR_BITS'(cpl_i.addr + HOST_ADDR_BITS'(CPL_HEAD_OFF));
      load_len   = LEN_BITS'(CPL_HEAD_BEATS - 1);
    end else begin
      load_job_o = cur_job_q;
      load_addr  = ADDR_BITS'({burst_gaddr_i, GRAN_SHIFT'(0)});
      load_len   = LEN_BITS'(burst_beats_i - 1'b1);
    end
  end

  assign load_id = ID_BITS'(id_i);

  // ---------------------------------------------------------------------------------------
  // B2H job being walked: the state, its registers, and the slot word of its next burst (a
  // metadata granule follows the data in the slot: the walker's next burst).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= E_IDLE;
    end else if (job_start_i) begin
      state_q <= E_WALK;
    end else if (burst_take && burst_last_i) begin
      state_q <= E_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_dead_q <= 1'b0;
    end else if (job_start_i) begin
      cur_dead_q <= 1'b0;
    end else if (kill_i && (state_q == E_WALK) && (cur_job_q == kill_job_i)) begin
      cur_dead_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      cur_job_q  <= job_i;
      cur_slot_q <= job_slot_i;
      cur_meta_q <= job_meta_i;
    end
    if (burst_fire) begin
      next_word_q <= burst_word + WORD_BITS'(burst_beats_i);
    end
  end

  assign burst_word = burst_first_i ? '0 : next_word_q;

  // IDs held by B2H bursts, at most B2H_IDS; the kind of each ID's burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cpl_q <= '0;
      b2h_ids_q <= '0;
    end else begin
      if (load_o) begin
        ctx_cpl_q[id_i] <= !burst_fire;
      end
      if (burst_fire && !(b_valid_i && !ctx_cpl_q[b_id_i])) begin
        b2h_ids_q <= b2h_ids_q + 1'b1;
      end else if (!burst_fire && b_valid_i && !ctx_cpl_q[b_id_i]) begin
        b2h_ids_q <= b2h_ids_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // The burst into the data stage: a completion's first burst carries its beats after
  // dword 0's (all of them on a wide bus), the dword-0 burst beat 0 alone.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    wq_valid_o  = load_o;
    wq_o        = '0;
    wq_o.is_cpl = cpl_fire_o || tail_fire_o;
    wq_o.id     = id_i;
    wq_o.job    = load_job_o;
    wq_o.slot   = cur_slot_q;
    wq_o.word   = burst_word;
    wq_o.beats  = burst_beats_i;
    wq_o.meta   = cur_meta_q && burst_fire;
    cq_o        = '{data: cpl_i.data, addr_lsb: cpl_i.addr[BEAT_SIZE-1:0]};
    if (cpl_fire_o) begin
      wq_o.word  = WORD_BITS'(CPL_BEATS - CPL_HEAD_BEATS);
      wq_o.beats = BEAT_BITS'(CPL_HEAD_BEATS);
    end else if (tail_fire_o) begin
      wq_o.word  = '0;
      wq_o.beats = BEAT_BITS'(1);
      cq_o       = '{data: tail_i.data, addr_lsb: tail_i.addr[BEAT_SIZE-1:0]};
    end
  end

  idn_dma_ax_reg #(
      .ID_BITS   (ID_BITS),
      .ADDR_BITS (ADDR_BITS),
      .LEN_BITS  (LEN_BITS),
      .NUM_IDS   (NUM_IDS),
      .BEAT_BYTES(BEAT_BYTES)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_o     (aw_free),
      .load_i     (load_o),
      .load_id_i  (load_id),
      .load_addr_i(load_addr),
      .load_len_i (load_len),
      .valid_o    (aw_valid_o),
      .ready_i    (aw_ready_i),
      .id_o       (aw_id_o),
      .addr_o     (aw_addr_o),
      .len_o      (aw_len_o),
      .fire_o     (aw_fire_o)
  );

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_job_start_only_when_idle :
  assert property (@(posedge clk_i) job_start_i |-> (state_q == E_IDLE));
  assert_one_load_source :
  assert property (@(posedge clk_i) $onehot0({burst_fire, cpl_fire_o, tail_fire_o}));
  assert_push_finds_room :
  assert property (@(posedge clk_i) wq_valid_o |-> (wq_o.is_cpl ? wq_cpl_ready_i : wq_ready_i));
  assert_b2h_ids_within_limit :
  assert property (@(posedge clk_i) 32'(b2h_ids_q) <= B2H_IDS);
`endif

endmodule
