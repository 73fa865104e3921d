// idn_phy_rx: receive side of the PHY adapter. Takes the read beats of a POP_DOUT or
// POP_STATUS from phy_rx_t (valid per beat, the valid beats carry consecutive bytes, beat
// 0 first), aligns them into groups of DQ_BEATS bytes, counts the zero bits of the
// codeword bytes (len is the sector's pitch on the packed page; the pad past
// codeword_bytes(t) is not counted, a raw sector counts all), descrambles, and packs the
// groups into buffer words for slot words 0.. (the last word whole). idn_phy_rx_wr writes
// the words, fences them, then sends PEV_DOUT_END and the sector's codec job (CODEC_RAW or
// CODEC_DEC). The same descrambled groups leave on the receive stream to the codec's
// syndrome lanes (strm_o, first and last group of each sector marked, with t and decode flag).
// Pipeline: input register, aligner, group register (descramble, zero count, packer),
// then the write side and the stream queue. The receive path never stalls: the transmit
// side issues read strobes for a new word only while reserve_ok_o (space in the write
// queue and in the stream queue), and starts a sector while dout_space_o: a receive
// context is free (two: the sector being received and the next one, whose strobes may
// follow the previous sector's without a gap) and the end-of-sector queue has room for
// every started sector. The aligner splits a cycle's bytes at a sector boundary.
// Ordering: events and jobs leave in sector order; port_idle_o: nothing left to receive,
// write or report. A kill in a decode sector whose stream has passed its codeword's last
// lane word (the codec has closed it) ends that sector: with its event and job for a
// time-out (kill_close_i), with a CODEC_DISCARD job for a flush. Decode sectors are
// numbered from zero (reset, seq_clear_i) on every group and on the job.
module idn_phy_rx #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   phy_op_t    = logic,
    parameter  type                   phy_evt_t   = logic,
    parameter  type                   phy_rx_t    = logic,
    parameter  type                   buf_req_t   = logic,
    parameter  type                   codec_job_t = logic,
    parameter  type                   rx_strm_t   = logic,
    localparam int unsigned           NB_BITS     = $clog2(CFG.dq_beats + 1),
    localparam int unsigned           CTX_DIE_W   = idn_cfg_pkg::ldie_bits(CFG),
    localparam int unsigned           CTX_TAG_W   = idn_cfg_pkg::tag_bits(CFG)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Control from the transmit side
    input  logic                       scramble_en_i,
    // Guard: kill ends the receive context and drops every byte (stop or flush)
    input  logic                       kill_i,
    // Kill by a time-out (not a flush): a decode sector the codec has closed ends here too
    input  logic                       kill_close_i,
    // Flush: number from zero again; drop the stream queue (never the jobs of reported
    // sectors: the codec answers them)
    input  logic                       seq_clear_i,
    input  logic                       queue_drop_i,
    output logic       [  NB_BITS-1:0] rx_bytes_o,
    output logic                       ctx_dout_o,
    output logic       [CTX_DIE_W-1:0] ctx_die_o,
    output logic       [CTX_TAG_W-1:0] ctx_tag_o,
    input  logic                       start_dout_i,
    input  logic                       start_status_i,
    input  phy_op_t                    op_i,
    output logic                       dout_space_o,
    output logic                       port_idle_o,
    input  logic                       reserve_i,
    output logic                       reserve_ok_o,
    output logic                       status_valid_o,
    output logic       [          7:0] status_byte_o,
    // PHY receive beats
    input  phy_rx_t                    phy_rx_i,
    // Buffer port (writes and fence reads)
    output logic                       buf_req_valid_o,
    input  logic                       buf_req_ready_i,
    output buf_req_t                   buf_req_o,
    input  logic                       buf_rsp_valid_i,
    // Events and codec jobs
    output logic                       evt_valid_o,
    output phy_evt_t                   evt_o,
    output logic                       job_valid_o,
    input  logic                       job_ready_i,
    output codec_job_t                 job_o,
    // Receive stream to the codec's syndrome lanes
    output logic                       strm_valid_o,
    input  logic                       strm_ready_i,
    output rx_strm_t                   strm_o
);

  localparam int unsigned BEATS = CFG.dq_beats;
  localparam int unsigned BYTE_BITS = idn_cfg_pkg::DQ_BITS;
  localparam int unsigned GROUP_BITS = BEATS * BYTE_BITS;
  localparam int unsigned DATA_BITS = CFG.axi_data_bits;
  localparam int unsigned WORD_BYTES = idn_cfg_pkg::buf_word_bytes(CFG);
  localparam int unsigned GROUPS = WORD_BYTES / BEATS;
  localparam int unsigned GIDX_BITS = (GROUPS <= 2) ? 1 : $clog2(GROUPS);
  localparam int unsigned WORD_W = idn_cfg_pkg::word_bits(CFG);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned LDIE_W = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  // The hold keeps a partial group and, at a sector boundary, the next sector's first bytes.
  localparam int unsigned HOLD_BYTES = 2 * BEATS - 1;
  localparam int unsigned COMB_BYTES = HOLD_BYTES + BEATS;
  // Receive contexts: the sector being received and the next one, whose strobes may start
  // as soon as the previous sector's strobes have all been written.
  localparam int unsigned CTX_DEPTH = 2;
  localparam int unsigned CTX_CNT_W = $clog2(CTX_DEPTH + 1);
  // End-of-sector queue of idn_phy_rx_wr (sectors between their last word and their job).
  localparam int unsigned END_DEPTH = 2;
  localparam int unsigned END_CNT_W = $clog2(END_DEPTH + 1);
  localparam int unsigned CNT_BITS = $clog2(COMB_BYTES + 1);
  localparam int unsigned BEAT_IDX_W = (BEATS <= 2) ? 1 : $clog2(BEATS);
  localparam int unsigned LEN_BITS = 16;
  localparam int unsigned ZC_BITS = 16;
  // Stream queue in buffer words: the strobe-to-group round trip (PHY transmit FIFO, PHY
  // and this pipeline, STRM_LAT_BUDGET cycles) at one group per cycle, plus two words, so
  // a codec lane that keeps pace does not throttle the bus.
  localparam int unsigned STRM_LAT_BUDGET = 24;
  localparam int unsigned STRM_CALC = (STRM_LAT_BUDGET + GROUPS - 1) / GROUPS + 2;
  localparam int unsigned STRM_WORDS = (STRM_CALC < 4) ? 4 : STRM_CALC;
  localparam int unsigned STRM_DEPTH = STRM_WORDS * GROUPS;
  localparam int unsigned STRM_RSV_BITS = $clog2(STRM_WORDS + 1);
  localparam int unsigned STRM_CNT_BITS = $clog2(STRM_DEPTH + 1);
  // The codec closes a decode sector with the lane word that holds its codeword's last
  // byte (groups and lane words both start at the sector's first byte).
  localparam int unsigned LANE_BYTES = CFG.lane_bits / BYTE_BITS;
  localparam int unsigned CLOSE_ALIGN = (LANE_BYTES > BEATS) ? LANE_BYTES : BEATS;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_W = idn_cfg_pkg::T_BITS;
  localparam int unsigned SEQ_W = idn_cfg_pkg::RX_SEQ_BITS;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_phy_rx: invalid configuration");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_op_type_check
    $error("idn_phy_rx: phy_op_t must be overridden");
  end
  if ($bits(phy_evt_t) <= 1) begin : gen_evt_type_check
    $error("idn_phy_rx: phy_evt_t must be overridden");
  end
  if ($bits(phy_rx_t) <= 1) begin : gen_rx_type_check
    $error("idn_phy_rx: phy_rx_t must be overridden");
  end
  if ($bits(buf_req_t) <= 1) begin : gen_req_type_check
    $error("idn_phy_rx: buf_req_t must be overridden");
  end
  if ($bits(codec_job_t) <= 1) begin : gen_job_type_check
    $error("idn_phy_rx: codec_job_t must be overridden");
  end
  if ($bits(rx_strm_t) <= 1) begin : gen_strm_type_check
    $error("idn_phy_rx: rx_strm_t must be overridden");
  end
  if ((WORD_BYTES % BEATS) != 0) begin : gen_group_check
    $error("idn_phy_rx: the buffer word must hold whole beat groups");
  end

  typedef logic [BYTE_BITS-1:0] byte_t;

  // Codeword bytes of a decode sector at capability t.
  function automatic logic [T_MAX:0][LEN_BITS-1:0] cw_table();
    logic [T_MAX:0][LEN_BITS-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = LEN_BITS'(idn_cfg_pkg::codeword_bytes(CFG, t));
    end
    return tab;
  endfunction
  localparam logic [T_MAX:0][LEN_BITS-1:0] CW_BYTES = cw_table();

  // A sector being received, from the start of its strobes to its last group.
  typedef struct packed {
    logic [LEN_BITS-1:0]            len;
    logic                           scr_on;
    logic [15:0]                    seed;
    logic [LDIE_W-1:0]              die;
    logic [TAG_W-1:0]               tag;
    logic [SEC_W-1:0]               sector;
    logic [SLOT_W-1:0]              slot;
    logic [idn_cfg_pkg::T_BITS-1:0] t;
    logic                           raw;
  } ctx_t;

  logic  [  LDIE_W-1:0] status_die_q;
  logic  [   TAG_W-1:0] status_tag_q;

  // ---------------------------------------------------------------------------------------
  // Input register and compaction of the valid beats.
  // ---------------------------------------------------------------------------------------
  logic  [   BEATS-1:0] in_valid_q;
  byte_t                in_byte_q    [BEATS];
  byte_t                in_byte      [BEATS];
  logic  [CNT_BITS-1:0] in_cnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= phy_rx_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phy_rx_i.valid != '0) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        in_byte_q[b] <= phy_rx_i.dq[b];
      end
    end
  end

  always_comb begin
    in_cnt = '0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      in_byte[b] = '0;
    end
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (in_valid_q[b]) begin
        in_byte[in_cnt[BEAT_IDX_W-1:0]] = in_byte_q[b];
        in_cnt                          = in_cnt + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Receive contexts: one per POP_DOUT whose strobes have started, in order. The head is
  // the sector being aligned; it leaves with its last group.
  // ---------------------------------------------------------------------------------------
  logic                 status_q;
  ctx_t                 ctx_in;
  ctx_t                 head;
  logic                 head_valid;
  logic                 ctx_in_ready;
  logic                 ctx_pop;
  logic [CTX_CNT_W-1:0] ctx_count;
  logic [ LEN_BITS-1:0] fired_q;
  logic                 grp_fire;
  logic                 grp_last;
  logic [END_CNT_W-1:0] end_count;
  logic                 g_end;

  always_comb begin
    ctx_in        = '0;
    ctx_in.len    = op_i.len;
    ctx_in.scr_on = op_i.scramble && scramble_en_i && !op_i.raw;
    ctx_in.seed   = op_i.seed;
    ctx_in.die    = op_i.die;
    ctx_in.tag    = op_i.tag;
    ctx_in.sector = op_i.sector;
    ctx_in.slot   = op_i.slot;
    ctx_in.t      = op_i.t;
    ctx_in.raw    = op_i.raw;
  end

  idn_fifo_sync #(
      .T    (ctx_t),
      .DEPTH(CTX_DEPTH)
  ) u_ctx_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i),
      .in_valid_i (start_dout_i),
      .in_ready_o (ctx_in_ready),
      .in_data_i  (ctx_in),
      .out_valid_o(head_valid),
      .out_ready_i(ctx_pop),
      .out_data_o (head),
      .count_o    (ctx_count)
  );

  assign ctx_pop = grp_fire && grp_last;

  // A new sector may start while a context is free and, counting the sectors already
  // started (in a context, in the group register with their last group, or in the
  // end-of-sector queue), the end-of-sector queue will have room for it.
  assign dout_space_o = ctx_in_ready && !kill_i &&
                        ((32'(ctx_count) + 32'(g_end) + 32'(end_count)) < END_DEPTH);

  // A status read starts only when the receive side is idle (events stay in order).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= 1'b0;
    end else if (kill_i) begin
      status_q <= 1'b0;
    end else if (start_status_i) begin
      status_q <= 1'b1;
    end else if (in_cnt != '0) begin
      status_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_status_i) begin
      status_die_q <= op_i.die;
      status_tag_q <= op_i.tag;
    end
  end

  assign status_valid_o = status_q && (in_cnt != '0) && !kill_i;
  assign status_byte_o  = in_byte[0];
  assign rx_bytes_o     = NB_BITS'(in_cnt);
  assign ctx_dout_o     = head_valid;
  assign ctx_die_o      = head_valid ? head.die : status_die_q;
  assign ctx_tag_o      = head_valid ? head.tag : status_tag_q;

  // ---------------------------------------------------------------------------------------
  // Aligner: the hold keeps up to HOLD_BYTES bytes that wait for the rest of their group,
  // and the first bytes of the next sector when they arrive in the cycle of, or before, the
  // head's last group (a group never mixes sectors: the head's last group may be short).
  // ---------------------------------------------------------------------------------------
  byte_t                hold_q     [HOLD_BYTES];
  logic  [CNT_BITS-1:0] hold_cnt_q;
  byte_t                comb       [COMB_BYTES];
  logic  [CNT_BITS-1:0] total;
  logic  [CNT_BITS-1:0] grp_cnt;
  logic  [CNT_BITS-1:0] avail;
  logic  [LEN_BITS-1:0] left;

  always_comb begin
    for (int unsigned k = 0; k < COMB_BYTES; k++) begin
      comb[k] = '0;
      if (k < 32'(hold_cnt_q)) begin
        comb[k] = hold_q[(k<HOLD_BYTES)?k : 0];
      end else if (k - 32'(hold_cnt_q) < BEATS) begin
        comb[k] = in_byte[k-32'(hold_cnt_q)];
      end
    end
  end

  // Bytes of the head sector not yet in a group, and those of them present this cycle.
  assign left = head.len - fired_q;
  assign total = hold_cnt_q + in_cnt;
  assign avail = (32'(total) < 32'(left)) ? total : CNT_BITS'(left);
  assign grp_fire = head_valid && !kill_i &&
                    ((32'(avail) >= BEATS) || ((32'(avail) == 32'(left)) && (avail != '0)));
  assign grp_cnt = (32'(avail) >= BEATS) ? CNT_BITS'(BEATS) : avail;
  assign grp_last = (32'(grp_cnt) == 32'(left));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= '0;
    end else if (kill_i || ctx_pop) begin
      fired_q <= '0;
    end else if (grp_fire) begin
      fired_q <= fired_q + LEN_BITS'(grp_cnt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cnt_q <= '0;
    end else if (kill_i || !head_valid) begin
      // Bytes with no data-out context are status bytes: they do not enter the hold.
      hold_cnt_q <= '0;
    end else if (grp_fire) begin
      hold_cnt_q <= total - grp_cnt;
    end else begin
      hold_cnt_q <= total;
    end
  end

  always_ff @(posedge clk_i) begin
    if (total != '0) begin
      for (int unsigned k = 0; k < HOLD_BYTES; k++) begin
        hold_q[k] <= grp_fire ? comb[k+32'(grp_cnt)] : comb[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Group register: zero count, descramble, pack into the word. The sector fields of the
  // group register come from the head with the sector's first group.
  // ---------------------------------------------------------------------------------------
  logic                  g_valid_q;
  logic                  g_valid;
  logic                  g_last_q;
  logic                  g_first_q;
  logic [  CNT_BITS-1:0] g_cnt_q;
  logic [GROUP_BITS-1:0] g_data_q;
  ctx_t                  g_ctx_q;
  logic                  grp_first;
  logic [GROUP_BITS-1:0] g_mask;
  logic [GROUP_BITS-1:0] keystream;
  logic [GROUP_BITS-1:0] g_plain;
  logic [   ZC_BITS-1:0] g_zeros;
  logic [   ZC_BITS-1:0] zc_q;
  logic [   ZC_BITS-1:0] zc_base;
  logic [ GIDX_BITS-1:0] gidx_q;
  logic [ GIDX_BITS-1:0] gidx;
  logic [    WORD_W-1:0] word_idx_q;
  logic [    WORD_W-1:0] word_idx;
  logic [ DATA_BITS-1:0] word_q;
  logic [ DATA_BITS-1:0] word_next;
  logic                  word_done;

  assign grp_first = grp_fire && (fired_q == '0);

  // A group in the register when the context is killed is dropped with the rest.
  assign g_valid   = g_valid_q && !kill_i;
  assign g_end     = g_valid_q && g_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
      g_last_q  <= 1'b0;
      g_first_q <= 1'b0;
      g_cnt_q   <= '0;
    end else begin
      g_valid_q <= grp_fire;
      g_last_q  <= grp_fire && grp_last;
      g_first_q <= grp_first;
      g_cnt_q   <= grp_cnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_fire) begin
      for (int unsigned k = 0; k < BEATS; k++) begin
        g_data_q[k*BYTE_BITS+:BYTE_BITS] <= comb[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_first) begin
      g_ctx_q <= head;
    end
  end

  // Sequence number of the sector in the group register, and of the next decode sector.
  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] g_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      g_seq_q    <= '0;
    end else if (seq_clear_i) begin
      next_seq_q <= '0;
      g_seq_q    <= '0;
    end else if (grp_first) begin
      g_seq_q <= next_seq_q;
      if (!head.raw) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  // Reseeded with the sector's first group (load wins over the previous sector's last
  // advance in the same cycle).
  idn_scrambler #(
      .STEPS(GROUP_BITS)
  ) u_descrambler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (grp_first),
      .seed_i     (head.seed),
      .advance_i  (g_valid),
      .keystream_o(keystream)
  );

  // Zero bits of the received codeword bytes of the group, before descrambling (g_pos:
  // the group's first byte in the sector; zc_end: the codeword's end, from a table).
  logic [LEN_BITS-1:0] g_bytes_q;  // bytes of the open sector sent (see the close below)
  logic [LEN_BITS-1:0] g_pos;
  logic [LEN_BITS-1:0] zc_end;

  assign g_pos = g_first_q ? '0 : g_bytes_q;
  assign zc_end = g_ctx_q.raw ? g_ctx_q.len :
                  CW_BYTES[(32'(g_ctx_q.t)<=T_MAX)?g_ctx_q.t : T_W'(T_MAX)];

  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      g_mask[k*BYTE_BITS+:BYTE_BITS] =
          ((k < 32'(g_cnt_q)) && ((32'(g_pos) + k) < 32'(zc_end))) ? '1 : '0;
    end
  end

  always_comb begin
    g_zeros = '0;
    for (int unsigned i = 0; i < GROUP_BITS; i++) begin
      g_zeros = g_zeros + ZC_BITS'(g_mask[i] && !g_data_q[i]);
    end
  end

  assign g_plain  = g_ctx_q.scr_on ? (g_data_q ^ keystream) : g_data_q;

  // Counts restart with the sector's first group.
  assign zc_base  = g_first_q ? '0 : zc_q;
  assign gidx     = g_first_q ? '0 : gidx_q;
  assign word_idx = g_first_q ? '0 : word_idx_q;

  always_comb begin
    word_next = word_q;
    word_next[gidx*GROUP_BITS+:GROUP_BITS] = g_plain;
  end

  assign word_done = g_valid && ((32'(gidx) == GROUPS - 1) || g_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zc_q       <= '0;
      gidx_q     <= '0;
      word_idx_q <= '0;
    end else if (g_valid) begin
      zc_q       <= zc_base + g_zeros;
      gidx_q     <= word_done ? '0 : gidx + 1'b1;
      word_idx_q <= word_done ? word_idx + 1'b1 : word_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_valid) begin
      word_q <= word_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Close at a time-out. A sector's read goes on past the codeword into the pitch's pad
  // (in boot, where a lane word is shorter than the packing unit), but the codec closes a
  // decode sector at the lane word that holds the codeword's last byte; a die that stops
  // after it leaves the sector's syndromes and check data in the
  // codec, waiting for a job. The kill of a time-out then ends the sector here as well:
  // its word in progress (or its last whole word again) is written as its last word, with
  // the sector's event and job, in the kill's first cycle (before the flush, which lets no
  // event out). That word's write queue space is reserved: a byte of it was strobed, since
  // the die stopped inside the sector.
  // ---------------------------------------------------------------------------------------
  function automatic logic [T_MAX:0][LEN_BITS-1:0] close_table();
    logic [T_MAX:0][LEN_BITS-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = LEN_BITS
          '((idn_cfg_pkg::codeword_bytes(CFG, t) + CLOSE_ALIGN - 1) / CLOSE_ALIGN * CLOSE_ALIGN);
    end
    return tab;
  endfunction
  localparam logic [T_MAX:0][LEN_BITS-1:0] CLOSE_BYTES = close_table();

  logic                kill_q;
  logic                g_open_q;
  logic [LEN_BITS-1:0] close_at;
  logic                closed_in_codec;
  logic                close_end;
  logic                close_discard;
  logic [  WORD_W-1:0] close_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_i;
    end
  end

  // A sector is open in the group register from its first group to its last.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_open_q <= 1'b0;
    end else if (kill_i) begin
      g_open_q <= 1'b0;
    end else if (g_valid) begin
      g_open_q <= !g_last_q;
    end
  end

  // Bytes of the open sector sent on the receive stream.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_bytes_q <= '0;
    end else if (g_valid) begin
      g_bytes_q <= (g_first_q ? '0 : g_bytes_q) + LEN_BITS'(g_cnt_q);
    end
  end

  assign close_at = CLOSE_BYTES[(32'(g_ctx_q.t)<=T_MAX)?g_ctx_q.t : T_W'(T_MAX)];
  // A flush ends such a sector with a discard instead: its operation is flushed, and the
  // discard drops the records the codec holds for it (ahead of the codec's flush).
  assign closed_in_codec = kill_i && !kill_q && g_open_q && !g_ctx_q.raw && (g_bytes_q >= close_at);
  assign close_end = closed_in_codec && kill_close_i;
  assign close_discard = closed_in_codec && !kill_close_i;
  assign close_idx = (gidx_q == '0) ? word_idx_q - 1'b1 : word_idx_q;

  // ---------------------------------------------------------------------------------------
  // Receive stream: every descrambled group of a sector, in order, to the codec. A word's
  // stream space is reserved with the word's first strobe (as its write queue space) and
  // returned when the word's last group leaves the queue, so the queue never overflows.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    rx_strm_t strm;
    logic     word_last;  // last group of a buffer word (or of the sector)
  } strm_entry_t;

  strm_entry_t                     strm_in;
  strm_entry_t                     strm_head;
  logic                            strm_in_ready;
  logic                            strm_pop;
  logic        [STRM_RSV_BITS-1:0] strm_rsv_q;
  logic        [STRM_CNT_BITS-1:0] strm_count;
  logic                            wr_reserve_ok;

  always_comb begin
    strm_in            = '0;
    strm_in.strm.data  = g_plain;
    strm_in.strm.first = g_first_q;
    strm_in.strm.last  = g_last_q;
    strm_in.strm.dec   = !g_ctx_q.raw;
    strm_in.strm.t     = g_ctx_q.t;
    strm_in.strm.seq   = g_seq_q;
    strm_in.word_last  = word_done;
  end

  idn_fifo_sync #(
      .T    (strm_entry_t),
      .DEPTH(STRM_DEPTH)
  ) u_strm_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (queue_drop_i),
      .in_valid_i (g_valid),
      .in_ready_o (strm_in_ready),
      .in_data_i  (strm_in),
      .out_valid_o(strm_valid_o),
      .out_ready_i(strm_ready_i),
      .out_data_o (strm_head),
      .count_o    (strm_count)
  );

  assign strm_o   = strm_head.strm;
  assign strm_pop = strm_valid_o && strm_ready_i && strm_head.word_last;

  // A killed context leaves reservations of words that will never be received: once the
  // queue is empty the count restarts from zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strm_rsv_q <= '0;
    end else if (kill_i && !strm_valid_o) begin
      strm_rsv_q <= '0;
    end else if (reserve_i && !strm_pop) begin
      strm_rsv_q <= strm_rsv_q + 1'b1;
    end else if (strm_pop && !reserve_i) begin
      strm_rsv_q <= strm_rsv_q - 1'b1;
    end
  end

  assign reserve_ok_o = wr_reserve_ok && (32'(strm_rsv_q) < STRM_WORDS);

  // ---------------------------------------------------------------------------------------
  // Write side: words, fence, event and job of each sector.
  // ---------------------------------------------------------------------------------------
  buf_req_t   word;
  codec_job_t end_job;
  phy_evt_t   end_evt;
  logic       wr_idle;

  always_comb begin
    word       = '0;
    word.we    = 1'b1;
    word.slot  = g_ctx_q.slot;
    word.word  = close_end ? close_idx : word_idx;
    word.wdata = close_end ? word_q : word_next;
  end

  always_comb begin
    end_job = '0;
    if (close_discard) begin
      end_job.mode = idn_enc_pkg::CODEC_DISCARD;
    end else begin
      end_job.mode = g_ctx_q.raw ? idn_enc_pkg::CODEC_RAW : idn_enc_pkg::CODEC_DEC;
    end
    end_job.seq        = g_seq_q;
    end_job.tag        = g_ctx_q.tag;
    end_job.slot       = g_ctx_q.slot;
    end_job.sector     = g_ctx_q.sector;
    end_job.t          = g_ctx_q.t;
    end_job.zero_count = close_end ? zc_q : zc_base + g_zeros;
  end

  always_comb begin
    end_evt        = '0;
    end_evt.kind   = idn_enc_pkg::PEV_DOUT_END;
    end_evt.die    = g_ctx_q.die;
    end_evt.tag    = g_ctx_q.tag;
    end_evt.sector = g_ctx_q.sector;
  end

  idn_phy_rx_wr #(
      .CFG        (CFG),
      .END_DEPTH  (END_DEPTH),
      .phy_evt_t  (phy_evt_t),
      .buf_req_t  (buf_req_t),
      .codec_job_t(codec_job_t)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .word_valid_i   (word_done || close_end),
      .word_i         (word),
      .word_last_i    (g_last_q || close_end),
      .kill_i         (kill_i),
      .discard_i      (close_discard),
      .end_job_i      (end_job),
      .end_evt_i      (end_evt),
      .end_count_o    (end_count),
      .reserve_i      (reserve_i),
      .reserve_ok_o   (wr_reserve_ok),
      .idle_o         (wr_idle),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_req_o      (buf_req_o),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .evt_valid_o    (evt_valid_o),
      .evt_o          (evt_o),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job_o)
  );

  assign port_idle_o = !head_valid && !status_q && (hold_cnt_q == '0) && !g_valid_q && wr_idle;

  // Context fields that only the aligner and the descrambler seed use.
  logic unused_g_ctx;
  assign unused_g_ctx = ^{g_ctx_q.seed};

  // Op fields that only the transmit side uses.
  logic unused_fields;
  assign unused_fields = ^op_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_bytes_only_when_expected :
  assert property (@(posedge clk_i) (in_cnt != '0 && !kill_i) |-> (head_valid || status_q));
  assert_hold_never_overflows :
  assert property (@(posedge clk_i)
    !kill_i |-> (32'(total) - (grp_fire ? 32'(grp_cnt) : 0)) <= HOLD_BYTES);
  assert_status_one_byte :
  assert property (@(posedge clk_i) status_q |-> (in_cnt <= 1));
  assert_status_start_only_when_idle :
  assert property (@(posedge clk_i) start_status_i |-> port_idle_o);
  assert_dout_start_has_space :
  assert property (@(posedge clk_i) start_dout_i |-> dout_space_o);
  assert_dout_len_nonzero :
  assert property (@(posedge clk_i) start_dout_i |-> (op_i.len != '0));
  assert_strm_queue_never_overflows :
  assert property (@(posedge clk_i) g_valid |-> strm_in_ready);
  assert_strm_space_accounted :
  assert property (@(posedge clk_i) 32'(strm_count) <= 32'(strm_rsv_q) * GROUPS);
  assert_strm_valid_held_until_ready :
  assert property (@(posedge clk_i)
    (strm_valid_o && !strm_ready_i && !queue_drop_i) |=> strm_valid_o);
  assert_close_not_with_a_word :
  assert property (@(posedge clk_i) closed_in_codec |-> !word_done);
  assert_strm_seq_constant_in_sector :
  assert property (@(posedge clk_i) (g_valid && !g_first_q) |-> $stable(g_seq_q));
  assert_strm_payload_stable :
  assert property (@(posedge clk_i) (strm_valid_o && !strm_ready_i && !queue_drop_i) |=> $stable(
      strm_o
  ));
`endif

endmodule
