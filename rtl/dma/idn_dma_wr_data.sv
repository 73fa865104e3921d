// idn_dma_wr_data: data stage of the DMA write engine. Takes the bursts whose AW the AW
// stage of idn_dma_wr has loaded, in AW order, into the W queue (one entry per write ID),
// a completion's 16 bytes into the completion queue; issues each B2H burst's buffer reads
// one word per cycle while the W FIFO has room for every read in flight, and pushes a
// completion's beats into the W FIFO once no buffer read is in flight, so the W FIFO holds
// beats in AW order. The next burst is loaded in the cycle the current one issues its last
// read or beat. W beats are offered only for a burst whose AW is accepted or offered.
// A burst whose ID is quarantined (its job timed out) reads no more buffer words: its
// remaining beats enter the W FIFO behind the reads in flight with no strobe set (AXI
// needs every beat of an accepted AW; none of them writes host memory).
// Latency: buffer reads start the cycle after a burst is queued; a W beat leaves the cycle
// after its buffer response or completion push (W FIFO). Throughput: one buffer read and
// one W beat per cycle.
// Handshakes: the burst input is a push that the AW stage makes only with room
// (in_ready_o for a B2H burst, in_cpl_ready_o for a completion burst); valid/ready on the
// buffer read request and on W; buffer responses and the ECC event cannot be stalled.
module idn_dma_wr_data #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter type w_burst_t = logic,
    parameter type w_cpl_t = logic,
    localparam int unsigned JOB_BITS = $clog2(
        idn_cfg_pkg::dma_b2h_jobs(CFG) + idn_cfg_pkg::dma_cpl_jobs(CFG)
    ),
    localparam int unsigned DATA_BITS = CFG.axi_data_bits,
    localparam int unsigned STRB_BITS = DATA_BITS / 8,
    localparam int unsigned NUM_IDS = CFG.axi_max_writes,
    localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Bursts from the AW stage, in AW order; cpl_i is taken with a completion burst
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    output logic                     in_cpl_ready_o,
    input  w_burst_t                 in_i,
    input  w_cpl_t                   in_cpl_i,
    // Quarantined write IDs (the AW stage's time-out)
    input  logic     [  NUM_IDS-1:0] quar_i,
    // AW register of the AW stage (the W order)
    input  logic                     aw_valid_i,
    input  logic                     aw_ready_i,
    // Buffer read port (B2H data)
    output logic                     bufr_req_valid_o,
    input  logic                     bufr_req_ready_i,
    output buf_req_t                 bufr_req_o,
    input  logic                     bufr_rsp_valid_i,
    input  buf_rsp_t                 bufr_rsp_i,
    // Double-bit buffer error in a word that the job delivers (one cycle per response)
    output logic                     ecc_err_o,
    output logic     [ JOB_BITS-1:0] ecc_job_o,
    // AXI4 W channel
    output logic                     w_valid_o,
    input  logic                     w_ready_i,
    output logic     [DATA_BITS-1:0] w_data_o,
    output logic     [STRB_BITS-1:0] w_strb_o,
    output logic                     w_last_o
);

  import idn_cfg_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_wr_data: invalid configuration");
  end
  if ($bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1 || $bits(
          w_burst_t
      ) <= 1 || $bits(
          w_cpl_t
      ) <= 1) begin : gen_type_check
    $error("idn_dma_wr_data: every struct type parameter must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BEAT_BYTES = DATA_BITS / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  // Bursts whose AW is loaded and whose buffer reads are not all issued: one per ID.
  localparam int unsigned WQ_DEPTH = NUM_IDS;
  // Completions whose AW is loaded and whose beats are not yet in the W FIFO.
  localparam int unsigned CQ_DEPTH = (NUM_IDS < 4) ? NUM_IDS : 4;
  localparam int unsigned SLOT_BITS = slot_bits(CFG);
  localparam int unsigned WORD_BITS = word_bits(CFG);
  // W FIFO: buffer reads in flight plus W beats waiting never exceed its depth.
  localparam int unsigned WF_DEPTH = 8;
  localparam int unsigned WF_CNT_BITS = $clog2(WF_DEPTH + 1);
  // Completion write: 16 bytes, at a 16-byte aligned address.
  localparam int unsigned CPL_BITS = 8 * CPL_BYTES;
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned CPL_BEATS = (BEAT_BYTES >= CPL_BYTES) ? 1 : CPL_BYTES / BEAT_BYTES;
  localparam int unsigned CPL_LANES = (BEAT_BYTES >= CPL_BYTES) ? BEAT_BYTES / CPL_BYTES : 1;
  localparam int unsigned CPL_IDX = (CPL_BEATS <= 2) ? 1 : $clog2(CPL_BEATS);
  localparam bit CPL_SPLIT = (CPL_BEATS > 1);
  // AW-ahead-of-W counter: -1 .. NUM_IDS.
  localparam int unsigned DIFF_BITS = $clog2(NUM_IDS + 2) + 1;
  localparam int unsigned BEAT_BITS = 9;
  // Bytes of a slot word that a job with host metadata delivers: the data and metadata
  // bytes of the slot (below META_END); the rest of the metadata granule is sent as zero,
  // and its words, past the codeword or never written, are not checked for buffer ECC.
  localparam int unsigned META_END = CFG.sector_bytes + CFG.meta_bytes;

  if ($bits(
          w_burst_t
      ) != 2 + IDX_BITS + JOB_BITS + SLOT_BITS + WORD_BITS + BEAT_BITS || $bits(
          w_cpl_t
      ) != CPL_BITS + BEAT_SIZE) begin : gen_burst_type_check
    $error("idn_dma_wr_data: burst or completion type of the wrong width");
  end

  typedef struct packed {
    logic [DATA_BITS-1:0] data;
    logic [STRB_BITS-1:0] strb;
    logic                 last;
  } w_beat_t;

  // Last-beat flag, job and kept bytes of each read in flight; buffer responses return in
  // request order.
  typedef struct packed {
    logic                 last;
    logic [IDX_BITS-1:0]  id;
    logic [JOB_BITS-1:0]  job;
    logic [STRB_BITS-1:0] keep;
  } rd_meta_t;

  function automatic logic [STRB_BITS-1:0] meta_keep(input logic [WORD_BITS-1:0] word);
    logic [STRB_BITS-1:0] keep;
    for (int unsigned b = 0; b < STRB_BITS; b++) begin
      keep[b] = (32'(word) * BEAT_BYTES + b) < META_END;
    end
    return keep;
  endfunction

  // W queue and completion queue.
  logic                                 wq_in_ready;
  logic                                 wq_valid;
  logic                                 wq_pop;
  w_burst_t                             wq_head;
  logic        [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic                                 cq_in_valid;
  logic                                 cq_in_ready;
  logic                                 cq_valid;
  w_cpl_t                               cq_head;
  logic        [$clog2(CQ_DEPTH+1)-1:0] cq_count;

  // The burst whose buffer reads or completion beats are being issued.
  logic                                 act_q;
  logic                                 act_cpl_q;
  logic        [          IDX_BITS-1:0] act_id_q;
  logic                                 act_kill;
  logic                                 act_kill_q;
  logic                                 act_fill;
  logic        [          JOB_BITS-1:0] act_job_q;
  logic        [         SLOT_BITS-1:0] act_slot_q;
  logic                                 act_meta_q;
  logic        [         WORD_BITS-1:0] word_q;
  logic        [         BEAT_BITS-1:0] rd_left_q;
  logic        [           CPL_IDX-1:0] cpl_beat_q;
  logic                                 act_done;
  logic                                 act_load;

  // Buffer reads, W FIFO and W channel.
  logic                                 bufr_fire;
  logic                                 credit_ok;
  logic                                 meta_in_ready;
  logic                                 meta_valid;
  logic                                 meta_last;
  logic        [       WF_CNT_BITS-1:0] meta_count;
  rd_meta_t                             meta_in;
  rd_meta_t                             meta_out;
  logic        [         DATA_BITS-1:0] keep_bits;
  logic                                 wf_in_valid;
  logic                                 wf_in_ready;
  w_beat_t                              wf_in;
  logic                                 wf_valid;
  w_beat_t                              wf_out;
  logic        [       WF_CNT_BITS-1:0] wf_count;
  w_beat_t                              cpl_beat;
  w_beat_t                              fill_beat;
  logic                                 cpl_push;
  logic                                 cpl_beat_last;
  logic                                 aw_fire;
  logic signed [         DIFF_BITS-1:0] aw_ahead_q;
  logic                                 w_allow;
  logic                                 w_fire;
  logic                                 wlast_fire;

  // ---------------------------------------------------------------------------------------
  // W queue (every burst) and completion queue (the 16 bytes of each completion burst).
  // ---------------------------------------------------------------------------------------
  assign in_ready_o     = wq_in_ready;
  assign in_cpl_ready_o = wq_in_ready && cq_in_ready;
  assign cq_in_valid    = in_valid_i && in_i.is_cpl;

  idn_fifo_sync #(
      .T    (w_burst_t),
      .DEPTH(WQ_DEPTH)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (wq_in_ready),
      .in_data_i  (in_i),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_head),
      .count_o    (wq_count)
  );

  idn_fifo_sync #(
      .T    (w_cpl_t),
      .DEPTH(CQ_DEPTH)
  ) u_cpl_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cq_in_valid),
      .in_ready_o (cq_in_ready),
      .in_data_i  (in_cpl_i),
      .out_valid_o(cq_valid),
      .out_ready_i(act_done && act_cpl_q),
      .out_data_o (cq_head),
      .count_o    (cq_count)
  );

  // ---------------------------------------------------------------------------------------
  // Active burst: the queued bursts in AW order. The next burst is loaded in the cycle the
  // current one issues its last buffer read or completion beat, so bursts follow back to
  // back.
  // ---------------------------------------------------------------------------------------
  assign bufr_fire = bufr_req_valid_o && bufr_req_ready_i;
  // A quarantined burst's beats and the completion beats enter the W FIFO only behind
  // every buffer read in flight, so the W FIFO stays in AW order. The quarantine can begin
  // in the middle of a burst: its beats from the next cycle on are filled, once no buffer
  // read request is waiting for its ready (a request is held until accepted).
  assign act_kill = act_kill_q;
  assign act_fill = act_cpl_q || act_kill;
  assign cpl_push = act_q && act_fill && (meta_count == '0) && wf_in_ready;
  assign cpl_beat_last = (rd_left_q == BEAT_BITS'(1));
  assign act_done      = act_fill ? (cpl_push && cpl_beat_last) :
                                    (bufr_fire && (rd_left_q == BEAT_BITS'(1)));
  assign act_load = wq_valid && (!act_q || act_done);
  assign wq_pop = act_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else if (act_load) begin
      act_q <= 1'b1;
    end else if (act_done) begin
      act_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_kill_q <= 1'b0;
    end else if (act_load) begin
      act_kill_q <= quar_i[wq_head.id];
    end else if (act_q && quar_i[act_id_q] && !(bufr_req_valid_o && !bufr_req_ready_i)) begin
      act_kill_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_cpl_q  <= wq_head.is_cpl;
      act_id_q   <= wq_head.id;
      act_job_q  <= wq_head.job;
      act_slot_q <= wq_head.slot;
      act_meta_q <= wq_head.meta;
      word_q     <= wq_head.word;
      rd_left_q  <= wq_head.beats;
      cpl_beat_q <= CPL_IDX'(wq_head.word);
    end else begin
      if (bufr_fire) begin
        rd_left_q <= rd_left_q - 1'b1;
        word_q    <= word_q + 1'b1;
      end
      if (cpl_push) begin
        rd_left_q  <= rd_left_q - 1'b1;
        cpl_beat_q <= cpl_beat_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer reads: issued while the W FIFO has room for every read in flight.
  // ---------------------------------------------------------------------------------------
  assign credit_ok        = (WF_CNT_BITS + 1)'(wf_count) + (WF_CNT_BITS + 1)'(meta_count) <
                            (WF_CNT_BITS + 1)'(WF_DEPTH);
  assign bufr_req_valid_o = act_q && !act_fill && credit_ok;

  always_comb begin
    bufr_req_o      = '0;
    bufr_req_o.we   = 1'b0;
    bufr_req_o.slot = act_slot_q;
    bufr_req_o.word = word_q;
  end

  assign meta_in = '{
          last: (rd_left_q == BEAT_BITS'(1)),
          id: act_id_q,
          job: act_job_q,
          keep: act_meta_q ? meta_keep(word_q) : '1
      };

  for (genvar b = 0; b < STRB_BITS; b++) begin : gen_keep_bits
    assign keep_bits[8*b+:8] = {8{meta_out.keep[b]}};
  end
  assign meta_last = meta_out.last;

  idn_fifo_sync #(
      .T    (rd_meta_t),
      .DEPTH(WF_DEPTH)
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bufr_fire),
      .in_ready_o (meta_in_ready),
      .in_data_i  (meta_in),
      .out_valid_o(meta_valid),
      .out_ready_i(bufr_rsp_valid_i),
      .out_data_o (meta_out),
      .count_o    (meta_count)
  );

  // Buffer ECC: a double-bit error in a word that the job delivers marks the job; not once
  // the read's ID is quarantined (the job ended, its entry may be taken again).
  assign ecc_err_o = bufr_rsp_valid_i && bufr_rsp_i.ecc_err && (meta_out.keep != '0) &&
                     !quar_i[meta_out.id];
  assign ecc_job_o = meta_out.job;

  // ---------------------------------------------------------------------------------------
  // Completion beats: a 16-byte entry split over narrow beats, or placed in its lane of a
  // wide beat with the matching strobes.
  // ---------------------------------------------------------------------------------------
  if (CPL_BEATS > 1) begin : gen_cpl_split
    // The completion fills whole beats: its place in the bus word is not needed.
    logic unused_addr_lsb;
    assign unused_addr_lsb = ^cq_head.addr_lsb;
    assign cpl_beat.data   = cq_head.data[cpl_beat_q*DATA_BITS+:DATA_BITS];
    assign cpl_beat.strb   = '1;
  end else if (CPL_LANES > 1) begin : gen_cpl_lane
    logic [BEAT_SIZE-CPL_SHIFT-1:0] lane;
    assign lane          = cq_head.addr_lsb[BEAT_SIZE-1:CPL_SHIFT];
    assign cpl_beat.data = {CPL_LANES{cq_head.data}};
    assign cpl_beat.strb = STRB_BITS'({CPL_BYTES{1'b1}}) << (CPL_BYTES * lane);
  end else begin : gen_cpl_whole
    logic unused_addr_lsb;
    assign unused_addr_lsb = ^cq_head.addr_lsb;
    assign cpl_beat.data   = cq_head.data;
    assign cpl_beat.strb   = '1;
  end
  assign cpl_beat.last = cpl_beat_last;

  // A beat of a quarantined burst: no strobe.
  always_comb begin
    fill_beat = '{data: '0, strb: '0, last: cpl_beat_last};
    if (!act_kill) begin
      fill_beat = cpl_beat;
    end
  end

  always_comb begin
    wf_in_valid = bufr_rsp_valid_i || cpl_push;
    if (bufr_rsp_valid_i) begin
      wf_in.data = bufr_rsp_i.rdata & keep_bits;
      wf_in.strb = '1;
      wf_in.last = meta_last;
    end else begin
      wf_in = fill_beat;
    end
  end

  // The W FIFO is over 4,096 bits in the datacenter configuration (eight 577-bit beats),
  // so it sits in a RAM wrapper.
  idn_fifo_sync_ram #(
      .T    (w_beat_t),
      .DEPTH(WF_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wf_in_valid),
      .in_ready_o (wf_in_ready),
      .in_data_i  (wf_in),
      .out_valid_o(wf_valid),
      .out_ready_i(w_fire),
      .out_data_o (wf_out),
      .count_o    (wf_count)
  );

  // ---------------------------------------------------------------------------------------
  // W order: the next W burst is the (issued AW count - finished W bursts)-th after the
  // oldest unfinished one; it may start once its AW is offered (in the AW register) or
  // accepted. aw_ahead_q is -1 when the W burst of the AW still in the register finished.
  // ---------------------------------------------------------------------------------------
  assign aw_fire    = aw_valid_i && aw_ready_i;
  assign w_allow    = (aw_ahead_q > 0) || ((aw_ahead_q == 0) && aw_valid_i);
  assign w_valid_o  = wf_valid && w_allow;
  assign w_fire     = w_valid_o && w_ready_i;
  assign wlast_fire = w_fire && wf_out.last;
  assign w_data_o   = wf_out.data;
  assign w_strb_o   = wf_out.strb;
  assign w_last_o   = wf_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else if (aw_fire && !wlast_fire) begin
      aw_ahead_q <= aw_ahead_q + 1'b1;
    end else if (wlast_fire && !aw_fire) begin
      aw_ahead_q <= aw_ahead_q - 1'b1;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  // Boundary with the AW stage: a burst is pushed only with room for it (the push is not
  // held: the AW register is loaded in the same cycle); the AW register it follows holds
  // its valid until AWREADY.
  assert_burst_pushed_with_room :
  assert property (@(posedge clk_i) (in_valid_i && !in_i.is_cpl) |-> in_ready_o);
  assert_cpl_pushed_with_room :
  assert property (@(posedge clk_i) (in_valid_i && in_i.is_cpl) |-> in_cpl_ready_o);
  assert_aw_valid_held_until_ready :
  assert property (@(posedge clk_i) (aw_valid_i && !aw_ready_i) |=> aw_valid_i);
  assert_ecc_event_known :
  assert property (@(posedge clk_i) ecc_err_o |-> !$isunknown(ecc_job_o));
  assert_w_held_until_ready :
  assert property (@(posedge clk_i) (w_valid_o && !w_ready_i) |=> (w_valid_o && $stable(wf_out)));
  assert_w_never_ahead_of_aw :
  assert property (@(posedge clk_i) aw_ahead_q >= -1);
  assert_bufr_held_until_ready :
  assert property (@(posedge clk_i)
    (bufr_req_valid_o && !bufr_req_ready_i) |=> (bufr_req_valid_o && $stable(
      bufr_req_o
  )));
  assert_buffer_response_expected :
  assert property (@(posedge clk_i) bufr_rsp_valid_i |-> meta_valid);
  assert_w_fifo_no_overflow :
  assert property (@(posedge clk_i) wf_in_valid |-> wf_in_ready);
  assert_meta_fifo_no_overflow :
  assert property (@(posedge clk_i) bufr_fire |-> meta_in_ready);
  assert_cpl_data_queued :
  assert property (@(posedge clk_i) (act_q && act_cpl_q) |-> cq_valid);
  assert_w_queue_no_overflow :
  assert property (@(posedge clk_i) in_valid_i |-> wq_in_ready);
  assert_cpl_queue_within_w_queue :
  assert property (@(posedge clk_i) 32'(cq_count) <= 32'(wq_count) + 32'(act_q));
  assert_cpl_behind_buffer_data :
  assert property (@(posedge clk_i) cpl_push |-> !bufr_rsp_valid_i);
  // Wide bus: a completion is one beat carrying its 16 bytes whole.
  assert_wide_cpl_one_whole_beat :
  assert property (@(posedge clk_i)
    (cpl_push && act_cpl_q && !act_kill && !CPL_SPLIT) |-> (cpl_beat.last && ($countones(
      cpl_beat.strb
  ) == CPL_BYTES)));
  assert_narrow_cpl_beats_whole :
  assert property (@(posedge clk_i)
    (cpl_push && act_cpl_q && !act_kill && CPL_SPLIT) |-> (cpl_beat.strb == '1));
  assert_quarantined_burst_reads_nothing :
  assert property (@(posedge clk_i) bufr_req_valid_o |-> !act_kill);
  assert_quarantined_beat_writes_nothing :
  assert property (@(posedge clk_i) (cpl_push && act_kill) |-> (wf_in.strb == '0));
`endif

endmodule
