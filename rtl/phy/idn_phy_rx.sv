// idn_phy_rx: receive side of the PHY adapter. Takes the read beats of a POP_DOUT or
// POP_STATUS from phy_rx_t (valid per beat, the valid beats carry consecutive bytes, beat
// 0 first), aligns them into groups of DQ_BEATS bytes, counts the zero bits of the first
// len bytes, descrambles, and packs the groups into buffer words for slot words 0.. (the
// last word whole). idn_phy_rx_wr writes the words, fences them and then sends
// PEV_DOUT_END and the codec job (CODEC_RAW or CODEC_DEC) of the sector. The same
// descrambled groups leave on the receive stream to the codec's syndrome lanes (strm_o,
// first and last group of each sector marked, with the sector's t and decode flag).
// Pipeline: input register, aligner, group register (descramble, zero count, packer),
// then the write side and the stream queue. The receive path never stalls: the transmit
// side issues read strobes for a new word only while reserve_ok_o (space in the write
// queue and in the stream queue), and starts a sector only when ctx_idle_o and end_space_o.
// Ordering: events and jobs leave in sector order; port_idle_o says nothing is left to
// receive, write or report.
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
    output logic       [  NB_BITS-1:0] rx_bytes_o,
    output logic                       ctx_dout_o,
    output logic       [CTX_DIE_W-1:0] ctx_die_o,
    output logic       [CTX_TAG_W-1:0] ctx_tag_o,
    input  logic                       start_dout_i,
    input  logic                       start_status_i,
    input  phy_op_t                    op_i,
    output logic                       ctx_idle_o,
    output logic                       end_space_o,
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
  localparam int unsigned HOLD_BYTES = BEATS - 1;
  localparam int unsigned COMB_BYTES = HOLD_BYTES + BEATS;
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

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_DOUT,
    RX_STATUS
  } rx_mode_e;

  // Sector information kept from the op until its event and job.
  typedef struct packed {
    logic [LDIE_W-1:0]              die;
    logic [TAG_W-1:0]               tag;
    logic [SEC_W-1:0]               sector;
    logic [SLOT_W-1:0]              slot;
    logic [idn_cfg_pkg::T_BITS-1:0] t;
    logic                           raw;
  } ctx_info_t;

  // ---------------------------------------------------------------------------------------
  // Input register and compaction of the valid beats.
  // ---------------------------------------------------------------------------------------
  logic  [   BEATS-1:0] in_valid_q;
  byte_t                in_byte_q  [BEATS];
  byte_t                in_byte    [BEATS];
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
  // Receive context.
  // ---------------------------------------------------------------------------------------
  rx_mode_e                 mode_q;
  logic      [LEN_BITS-1:0] len_q;
  logic      [LEN_BITS-1:0] rcv_cnt_q;
  logic                     scr_on_q;
  ctx_info_t                info_q;
  logic                     all_in;
  logic                     grp_fire;
  logic                     grp_last;

  // All bytes of the sector are in once this cycle's bytes are counted.
  assign all_in = (rcv_cnt_q + LEN_BITS'(in_cnt)) >= len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q    <= RX_IDLE;
      rcv_cnt_q <= '0;
    end else if (kill_i) begin
      mode_q <= RX_IDLE;
    end else begin
      unique case (mode_q)
        RX_IDLE: begin
          if (start_dout_i) begin
            mode_q    <= RX_DOUT;
            rcv_cnt_q <= '0;
          end else if (start_status_i) begin
            mode_q <= RX_STATUS;
          end
        end
        RX_DOUT: begin
          rcv_cnt_q <= rcv_cnt_q + LEN_BITS'(in_cnt);
          if (grp_fire && grp_last) begin
            mode_q <= RX_IDLE;
          end
        end
        RX_STATUS: begin
          if (in_cnt != '0) begin
            mode_q <= RX_IDLE;
          end
        end
        default: begin
          mode_q <= RX_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_dout_i || start_status_i) begin
      info_q.die <= op_i.die;
      info_q.tag <= op_i.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_dout_i) begin
      len_q         <= op_i.len;
      scr_on_q      <= op_i.scramble && scramble_en_i && !op_i.raw;
      info_q.sector <= op_i.sector;
      info_q.slot   <= op_i.slot;
      info_q.t      <= op_i.t;
      info_q.raw    <= op_i.raw;
    end
  end

  assign status_valid_o = (mode_q == RX_STATUS) && (in_cnt != '0) && !kill_i;
  assign status_byte_o  = in_byte[0];
  assign rx_bytes_o     = NB_BITS'(in_cnt);
  assign ctx_dout_o     = (mode_q == RX_DOUT);
  assign ctx_die_o      = info_q.die;
  assign ctx_tag_o      = info_q.tag;

  // ---------------------------------------------------------------------------------------
  // Aligner: up to HOLD_BYTES bytes wait for the rest of their group.
  // ---------------------------------------------------------------------------------------
  byte_t                hold_q     [HOLD_BYTES];
  logic  [CNT_BITS-1:0] hold_cnt_q;
  byte_t                comb       [COMB_BYTES];
  logic  [CNT_BITS-1:0] total;
  logic  [CNT_BITS-1:0] grp_cnt;

  always_comb begin
    for (int unsigned k = 0; k < COMB_BYTES; k++) begin
      comb[k] = '0;
      if (k < 32'(hold_cnt_q)) begin
        comb[k] = hold_q[k];
      end else if (k - 32'(hold_cnt_q) < BEATS) begin
        comb[k] = in_byte[k-32'(hold_cnt_q)];
      end
    end
  end

  assign total = hold_cnt_q + in_cnt;
  assign grp_fire = (mode_q == RX_DOUT) && !kill_i &&
                    ((32'(total) >= BEATS) || (all_in && (total != '0)));
  assign grp_last = all_in && (32'(total) <= BEATS);
  assign grp_cnt = (32'(total) >= BEATS) ? CNT_BITS'(BEATS) : total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cnt_q <= '0;
    end else if (mode_q != RX_DOUT || kill_i) begin
      hold_cnt_q <= '0;
    end else if (grp_fire) begin
      hold_cnt_q <= (32'(total) > BEATS) ? total - CNT_BITS'(BEATS) : '0;
    end else begin
      hold_cnt_q <= total;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mode_q == RX_DOUT) begin
      for (int unsigned k = 0; k < HOLD_BYTES; k++) begin
        hold_q[k] <= grp_fire ? comb[k+BEATS] : comb[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Group register: zero count, descramble, pack into the word.
  // ---------------------------------------------------------------------------------------
  logic                  g_valid_q;
  logic                  g_valid;
  logic                  g_last_q;
  logic [  CNT_BITS-1:0] g_cnt_q;
  logic [GROUP_BITS-1:0] g_data_q;
  logic [GROUP_BITS-1:0] g_mask;
  logic [GROUP_BITS-1:0] keystream;
  logic [GROUP_BITS-1:0] g_plain;
  logic [   ZC_BITS-1:0] g_zeros;
  logic [   ZC_BITS-1:0] zc_q;
  logic [ GIDX_BITS-1:0] gidx_q;
  logic [    WORD_W-1:0] word_idx_q;
  logic [ DATA_BITS-1:0] word_q;
  logic [ DATA_BITS-1:0] word_next;
  logic                  word_done;

  // A group in the register when the context is killed is dropped with the rest.
  assign g_valid = g_valid_q && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
      g_last_q  <= 1'b0;
      g_cnt_q   <= '0;
    end else begin
      g_valid_q <= grp_fire;
      g_last_q  <= grp_fire && grp_last;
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

  idn_scrambler #(
      .STEPS(GROUP_BITS)
  ) u_descrambler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (start_dout_i),
      .seed_i     (op_i.seed),
      .advance_i  (g_valid),
      .keystream_o(keystream)
  );

  // Zero bits of the received bytes of the group, before descrambling.
  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      g_mask[k*BYTE_BITS+:BYTE_BITS] = (k < 32'(g_cnt_q)) ? '1 : '0;
    end
  end

  always_comb begin
    g_zeros = '0;
    for (int unsigned i = 0; i < GROUP_BITS; i++) begin
      g_zeros = g_zeros + ZC_BITS'(g_mask[i] && !g_data_q[i]);
    end
  end

  assign g_plain = scr_on_q ? (g_data_q ^ keystream) : g_data_q;

  always_comb begin
    word_next = word_q;
    word_next[gidx_q*GROUP_BITS+:GROUP_BITS] = g_plain;
  end

  assign word_done = g_valid && ((32'(gidx_q) == GROUPS - 1) || g_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zc_q       <= '0;
      gidx_q     <= '0;
      word_idx_q <= '0;
    end else if (start_dout_i) begin
      zc_q       <= '0;
      gidx_q     <= '0;
      word_idx_q <= '0;
    end else if (g_valid) begin
      zc_q   <= zc_q + g_zeros;
      gidx_q <= word_done ? '0 : gidx_q + 1'b1;
      if (word_done) begin
        word_idx_q <= word_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_valid) begin
      word_q <= word_next;
    end
  end

  assign ctx_idle_o = (mode_q == RX_IDLE) && !g_valid_q;

  // ---------------------------------------------------------------------------------------
  // Receive stream: every descrambled group of a sector, in order, to the codec. A word's
  // stream space is reserved with the word's first strobe (as its write queue space) and
  // returned when the word's last group leaves the queue, so the queue never overflows.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    rx_strm_t strm;
    logic     word_last;  // last group of a buffer word (or of the sector)
  } strm_entry_t;

  logic                            g_first_q;
  strm_entry_t                     strm_in;
  strm_entry_t                     strm_head;
  logic                            strm_in_ready;
  logic                            strm_pop;
  logic        [STRM_RSV_BITS-1:0] strm_rsv_q;
  logic        [STRM_CNT_BITS-1:0] strm_count;
  logic                            wr_reserve_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_first_q <= 1'b0;
    end else if (start_dout_i) begin
      g_first_q <= 1'b1;
    end else if (g_valid) begin
      g_first_q <= 1'b0;
    end
  end

  always_comb begin
    strm_in            = '0;
    strm_in.strm.data  = g_plain;
    strm_in.strm.first = g_first_q;
    strm_in.strm.last  = g_last_q;
    strm_in.strm.dec   = !info_q.raw;
    strm_in.strm.t     = info_q.t;
    strm_in.word_last  = word_done;
  end

  idn_fifo_sync #(
      .T    (strm_entry_t),
      .DEPTH(STRM_DEPTH)
  ) u_strm_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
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
    word.slot  = info_q.slot;
    word.word  = word_idx_q;
    word.wdata = word_next;
  end

  always_comb begin
    end_job            = '0;
    end_job.mode       = info_q.raw ? idn_enc_pkg::CODEC_RAW : idn_enc_pkg::CODEC_DEC;
    end_job.tag        = info_q.tag;
    end_job.slot       = info_q.slot;
    end_job.sector     = info_q.sector;
    end_job.t          = info_q.t;
    end_job.zero_count = zc_q + g_zeros;
  end

  always_comb begin
    end_evt        = '0;
    end_evt.kind   = idn_enc_pkg::PEV_DOUT_END;
    end_evt.die    = info_q.die;
    end_evt.tag    = info_q.tag;
    end_evt.sector = info_q.sector;
  end

  idn_phy_rx_wr #(
      .CFG        (CFG),
      .phy_evt_t  (phy_evt_t),
      .buf_req_t  (buf_req_t),
      .codec_job_t(codec_job_t)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .word_valid_i   (word_done),
      .word_i         (word),
      .word_last_i    (g_last_q),
      .kill_i         (kill_i),
      .end_job_i      (end_job),
      .end_evt_i      (end_evt),
      .end_space_o    (end_space_o),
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

  assign port_idle_o = ctx_idle_o && wr_idle;

  // Op fields that only the transmit side uses.
  logic unused_fields;
  assign unused_fields = ^op_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_no_bytes_when_idle :
  assert property (@(posedge clk_i) (mode_q == RX_IDLE && !kill_i) |-> (in_cnt == '0));
  assert_no_bytes_past_len :
  assert property (@(posedge clk_i)
    (mode_q == RX_DOUT) |-> ((rcv_cnt_q + LEN_BITS'(in_cnt)) <= len_q));
  assert_status_one_byte :
  assert property (@(posedge clk_i) (mode_q == RX_STATUS) |-> (in_cnt <= 1));
  assert_start_only_when_idle :
  assert property (@(posedge clk_i) (start_dout_i || start_status_i) |-> ctx_idle_o);
  assert_dout_start_has_end_space :
  assert property (@(posedge clk_i) start_dout_i |-> end_space_o);
  assert_dout_len_nonzero :
  assert property (@(posedge clk_i) start_dout_i |-> (op_i.len != '0));
  assert_strm_queue_never_overflows :
  assert property (@(posedge clk_i) g_valid |-> strm_in_ready);
  assert_strm_space_accounted :
  assert property (@(posedge clk_i) 32'(strm_count) <= 32'(strm_rsv_q) * GROUPS);
  assert_strm_valid_held_until_ready :
  assert property (@(posedge clk_i) (strm_valid_o && !strm_ready_i) |=> strm_valid_o);
  assert_strm_payload_stable :
  assert property (@(posedge clk_i) (strm_valid_o && !strm_ready_i) |=> $stable(strm_o));
`endif

endmodule
