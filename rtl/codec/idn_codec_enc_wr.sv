// idn_codec_enc_wr: write assembly of an encode sector in the codec lane controller. The
// buffer words from byte sector_bytes to the slot end are filled lane word by lane word:
// first the metadata and CRC words (taken as they enter the lane), then PAR_WORDS(t) parity
// words from the lane, then zeros. A completed buffer word moves to the write register,
// which the controller sends on its buffer port; the accumulator stalls while that register
// is occupied. Sectors are handled in the order they are queued (4 entries).
// Latency: a buffer word is offered (wr_valid_o) the cycle after its last lane word.
// Throughput: one lane word per cycle.
// Handshakes: valid/ready on sec, par and wr; the metadata and CRC words are taken with
// tail_take_i, which the controller raises only while tail_ready_o is high.
module idn_codec_enc_wr #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned PW_W = $clog2(
        (idn_cfg_pkg::parity_bits(CFG.t_max, CFG.gf_m) + CFG.lane_bits - 1) / CFG.lane_bits + 1
    )
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Encode sectors in job order
    input  logic                                   sec_valid_i,
    output logic                                   sec_ready_o,
    input  logic [idn_cfg_pkg::slot_bits(CFG)-1:0] sec_slot_i,
    input  logic [idn_cfg_pkg::CODEC_CTX_BITS-1:0] sec_ctx_i,
    input  logic [                       PW_W-1:0] sec_par_words_i,
    // Metadata and CRC lane words
    output logic                                   tail_ready_o,
    input  logic                                   tail_take_i,
    input  logic [              CFG.lane_bits-1:0] tail_data_i,
    // Parity words from the lane
    input  logic                                   par_valid_i,
    output logic                                   par_ready_o,
    input  logic [              CFG.lane_bits-1:0] par_data_i,
    input  logic                                   par_last_i,
    // Buffer write words
    output logic                                   wr_valid_o,
    input  logic                                   wr_ready_i,
    output logic [idn_cfg_pkg::slot_bits(CFG)-1:0] wr_slot_o,
    output logic [idn_cfg_pkg::word_bits(CFG)-1:0] wr_word_o,
    output logic [          CFG.axi_data_bits-1:0] wr_data_o,
    output logic                                   wr_final_o,
    output logic [idn_cfg_pkg::CODEC_CTX_BITS-1:0] wr_ctx_o
);

  localparam int unsigned LANE = CFG.lane_bits;
  localparam int unsigned BUF_W = CFG.axi_data_bits;
  localparam int unsigned BUF_B = BUF_W / 8;
  localparam int unsigned RATIO = BUF_W / LANE;  // lane words per buffer word
  localparam int unsigned RATIO_LOG = $clog2(RATIO);
  localparam int unsigned K_W = idn_cfg_pkg::clog2_min1(RATIO);
  localparam int unsigned CTX_BITS = idn_cfg_pkg::CODEC_CTX_BITS;
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned WORD_W = idn_cfg_pkg::word_bits(CFG);
  localparam int unsigned TAIL_LW = (8 * (CFG.meta_bytes + idn_cfg_pkg::CRC_BYTES)) / LANE;
  localparam int unsigned DATA_BW = CFG.sector_bytes / BUF_B;  // data buffer words
  localparam int unsigned SLOT_BW = idn_cfg_pkg::slot_words(CFG);
  localparam int unsigned WR_LW = (SLOT_BW - DATA_BW) * RATIO;  // lane slots written
  localparam int unsigned WP_W = $clog2(WR_LW + 1);
  localparam int unsigned SEC_DEPTH = 4;
  localparam int unsigned SEC_CNT_W = $clog2(SEC_DEPTH + 1);
  localparam int unsigned PW_MAX = (idn_cfg_pkg::parity_bits(
      CFG.t_max, CFG.gf_m
  ) + LANE - 1) / LANE;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_codec_enc_wr: invalid configuration");
  end
  if ((BUF_W % LANE) != 0 || WR_LW < TAIL_LW + PW_MAX) begin : gen_layout_check
    $error("idn_codec_enc_wr: metadata, CRC and parity do not fit the slot");
  end

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [CTX_BITS-1:0] ctx;
    logic [PW_W-1:0]     par_words;
  } sec_info_t;

  sec_info_t                 sec_in;
  sec_info_t                 sec;
  logic                      sec_valid;
  logic                      sec_pop;
  logic      [SEC_CNT_W-1:0] sec_count;
  logic      [     WP_W-1:0] acc_pos_q;
  logic      [    BUF_W-1:0] acc_q;
  logic      [    BUF_W-1:0] acc_next;
  logic      [      K_W-1:0] acc_k;
  logic                      acc_completes;
  logic                      acc_can_take;
  logic                      acc_in_tail;
  logic                      acc_in_par;
  logic                      acc_take;
  logic      [     LANE-1:0] acc_word;
  logic                      acc_final;
  logic                      wr_valid_q;
  logic                      wr_final_q;
  logic      [   SLOT_W-1:0] wr_slot_q;
  logic      [   WORD_W-1:0] wr_word_q;
  logic      [    BUF_W-1:0] wr_data_q;
  logic      [ CTX_BITS-1:0] wr_ctx_q;
  logic                      wr_fire;

  assign sec_in.slot      = sec_slot_i;
  assign sec_in.ctx       = sec_ctx_i;
  assign sec_in.par_words = sec_par_words_i;

  idn_fifo_sync #(
      .T    (sec_info_t),
      .DEPTH(SEC_DEPTH)
  ) u_sec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sec_valid_i),
      .in_ready_o (sec_ready_o),
      .in_data_i  (sec_in),
      .out_valid_o(sec_valid),
      .out_ready_i(sec_pop),
      .out_data_o (sec),
      .count_o    (sec_count)
  );

  // ---------------------------------------------------------------------------------------
  // Accumulator: lane slot acc_pos_q of the words after the data.
  // ---------------------------------------------------------------------------------------
  assign wr_fire       = wr_valid_q && wr_ready_i;
  assign acc_k         = acc_pos_q[K_W-1:0];
  assign acc_completes = (acc_k == K_W'(RATIO - 1));
  assign acc_final     = (acc_pos_q == WP_W'(WR_LW - 1));
  // A completing lane word needs the write register free, or freed in this cycle.
  assign acc_can_take  = sec_valid && (!acc_completes || !wr_valid_q || wr_fire);
  assign acc_in_tail   = (acc_pos_q < WP_W'(TAIL_LW));
  assign acc_in_par    = !acc_in_tail && (acc_pos_q < WP_W'(TAIL_LW) + WP_W'(sec.par_words));
  assign tail_ready_o  = acc_can_take && acc_in_tail;
  assign par_ready_o   = acc_can_take && acc_in_par;
  assign sec_pop       = acc_take && acc_final;

  always_comb begin
    acc_take = 1'b0;
    acc_word = '0;
    if (acc_in_tail) begin
      acc_take = tail_take_i;
      acc_word = tail_data_i;
    end else if (acc_in_par) begin
      acc_take = par_valid_i && par_ready_o;
      acc_word = par_data_i;
    end else begin
      acc_take = acc_can_take;
    end
  end

  always_comb begin
    acc_next                   = acc_q;
    acc_next[acc_k*LANE+:LANE] = acc_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_pos_q <= '0;
    end else if (acc_take) begin
      acc_pos_q <= acc_final ? '0 : acc_pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_take) begin
      acc_q <= acc_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_final_q <= 1'b0;
    end else if (acc_take && acc_completes) begin
      wr_valid_q <= 1'b1;
      wr_final_q <= acc_final;
    end else if (wr_fire) begin
      wr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_take && acc_completes) begin
      wr_data_q <= acc_next;
      wr_slot_q <= sec.slot;
      wr_word_q <= WORD_W'(DATA_BW) + WORD_W'(acc_pos_q >> RATIO_LOG);
      wr_ctx_q  <= sec.ctx;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_slot_o  = wr_slot_q;
  assign wr_word_o  = wr_word_q;
  assign wr_data_o  = wr_data_q;
  assign wr_final_o = wr_final_q;
  assign wr_ctx_o   = wr_ctx_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes and ordering
  assert_wr_held_until_ready :
  assert property (wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_data_o
  ) && $stable(
      wr_word_o
  ) && $stable(
      wr_slot_o
  ) && $stable(
      wr_final_o
  ));
  assert_tail_taken_only_when_ready :
  assert property (tail_take_i |-> tail_ready_o);
  assert_parity_last_matches_count :
  assert property (par_valid_i && par_ready_o |->
    par_last_i == (acc_pos_q == WP_W'(TAIL_LW) + WP_W'(sec.par_words) - 1'b1));
  assert_sector_queue_bounded :
  assert property (32'(sec_count) <= SEC_DEPTH);
`endif

endmodule
