// idn_bch_encsyn: combined BCH encoder and syndrome lane. One sub-LFSR per distinct minimal
// polynomial M1, M3, .., M(2 t_max - 1); each p-step update is made of flattened XOR
// matrices (idn_bch_tables_pkg): the encode step as blocks of stages (a block's matrix gives
// its stages' next state and the p-bit cascade feedback word for the next block), pipelined
// one block per cycle in the message phase; the residue step one block-diagonal matrix.
// Stages at or beyond the sector's t are held at zero (t-select), so the cascade feedback is
// that of g_t(x) and the logic depth does not depend on t.
// Encode (in_*): message words in; the parity of x^P m(x) mod g_t(x) out in PAR_WORDS(t)
// words, first parity bit in bit 7 of byte 0, final word zero past P(t). Syndromes
// (rx_*): one state bank per channel; a round-robin select picks one bank's word per cycle
// into the replicated input register, the residue step r(x) mod M_i(x) runs on that bank,
// and at a sector's last word the basis transformers and squaring give syn_t (syn_bank_o
// names the bank). Encode and syndrome matrices are separate, so both work in one cycle.
// Latency: syndromes valid 3 cycles after the cycle that takes the last word; the first
// parity word ENC_BLOCKS + 1 cycles after the last message word, then one word every 2
// cycles (last: ENC_BLOCKS + 2 PAR_WORDS(t) - 1 cycles after it; datacenter t = 72: 35).
// Throughput: one encode word and one receive word per cycle; an encode sector holds the
// input for ENC_BLOCKS + 2 PAR_WORDS(t) - 2 cycles after its last word (drain, parity).
// Handshakes: valid/ready on start, in, par, rx (ready is the bank's grant) and syn; a
// sector's start is accepted before its first word (two starts are queued).
module idn_bch_encsyn #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG    = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   syn_t  = logic,
    // Channels served by one lane, one state bank each
    localparam int unsigned           BANKS  = CFG.num_channels / CFG.codec_lanes,
    localparam int unsigned           BANK_W = idn_cfg_pkg::clog2_min1(BANKS)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Sector start
    input  logic                           start_valid_i,
    output logic                           start_ready_o,
    input  logic [idn_cfg_pkg::T_BITS-1:0] start_t_i,
    // Message words
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  logic [      CFG.lane_bits-1:0] in_data_i,
    input  logic                           in_last_i,
    // Parity words (encode)
    output logic                           par_valid_o,
    input  logic                           par_ready_i,
    output logic [      CFG.lane_bits-1:0] par_data_o,
    output logic                           par_last_o,
    // Receive streams, one per state bank (codeword words, final word zero past n)
    input  logic                           rx_valid_i   [BANKS],
    output logic                           rx_ready_o   [BANKS],
    input  logic [      CFG.lane_bits-1:0] rx_data_i    [BANKS],
    input  logic                           rx_first_i   [BANKS],
    input  logic                           rx_last_i    [BANKS],
    input  logic [idn_cfg_pkg::T_BITS-1:0] rx_t_i       [BANKS],
    // Syndromes of a received sector and its bank
    output logic                           syn_valid_o,
    input  logic                           syn_ready_i,
    output syn_t                           syn_o,
    output logic [             BANK_W-1:0] syn_bank_o
);

  import idn_bch_tables_pkg::*;

  localparam int unsigned GF_M = CFG.gf_m;
  localparam int unsigned LANE = CFG.lane_bits;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_BITS = idn_cfg_pkg::T_BITS;
  localparam int unsigned NUM_SYN = 2 * T_MAX;
  localparam int unsigned P_MAX = idn_cfg_pkg::parity_bits(T_MAX, GF_M);
  localparam int unsigned IN_W = P_MAX + LANE;
  localparam int unsigned SYN_W = GF_M + LANE;
  // Table set of the field: GF(2^14) or GF(2^13).
  localparam bit IS_M14 = (GF_M == GF_M_M14);
  localparam int unsigned TAB_LANE = IS_M14 ? LANE_M14 : LANE_M13;
  localparam int unsigned TAB_TMAX = IS_M14 ? T_MAX_M14 : T_MAX_M13;
  localparam int unsigned TAB_POLY = IS_M14 ? GF_POLY_M14 : GF_POLY_M13;
  // Encode blocks: consecutive stage groups chained in one cycle by their feedback words.
  localparam int unsigned ENC_BLOCKS = IS_M14 ? ENC_BLOCKS_M14 : ENC_BLOCKS_M13;
  localparam int unsigned BLK_W = IS_M14 ? ENC_BLK_W_M14 : ENC_BLK_W_M13;
  localparam int unsigned BLK_ST = BLK_W - LANE;  // state bits of the widest block
  localparam int unsigned WCNT_W = $clog2(P_MAX / LANE + 2);  // parity word count
  localparam int unsigned LBIT_W = $clog2(LANE + 1);  // bits of the final word
  localparam int unsigned SEC_DEP = 2;  // sector starts queued
  localparam int unsigned SEC_CNT_W = $clog2(SEC_DEP + 1);
  // Copies of the receive input register: each feeds at most about REPL_ROWS matrix rows.
  localparam int unsigned REPL_ROWS = 256;
  localparam int unsigned IN_REPL = (P_MAX > REPL_ROWS) ? P_MAX / REPL_ROWS : 1;

  // ---------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------
  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_bch_encsyn: invalid configuration");
  end
  if ($bits(syn_t) <= 1) begin : gen_syn_t_check
    $error("idn_bch_encsyn: syn_t must be overridden");
  end
  if (BANKS < 1 || BANKS * CFG.codec_lanes != CFG.num_channels) begin : gen_bank_check
    $error("idn_bch_encsyn: the channels must divide evenly among the lanes");
  end
  if (LANE != TAB_LANE || CFG.gf_poly != TAB_POLY || T_MAX > TAB_TMAX) begin : gen_tab_check
    $error("idn_bch_encsyn: no table set in idn_bch_tables_pkg for this field and lane");
  end
  // The table set matches the field: M1 is the primitive polynomial, the syndrome rows and
  // the squaring table cover this lane and 2 t_max.
  if ((IS_M14 ? 32'(MINPOLY_M14[0]) : 32'(MINPOLY_M13[0])) != CFG.gf_poly ||
      (IS_M14 ? GF_M_M14 : GF_M_M13) != GF_M ||
      (IS_M14 ? SYN_IN_W_M14 : SYN_IN_W_M13) != SYN_W ||
      (IS_M14 ? FROB_N_M14 : FROB_N_M13) < $clog2(
          NUM_SYN + 1
      )) begin : gen_tab_field_check
    $error("idn_bch_encsyn: table set of idn_bch_tables_pkg does not match the field");
  end
  if (P_MAX != (IS_M14 ? PAR_BITS_M14[T_MAX] : PAR_BITS_M13[T_MAX]) ||
      P_MAX != (IS_M14 ? P_MAX_M14 : P_MAX_M13)) begin : gen_p_check
    $error("idn_bch_encsyn: parity length differs from idn_cfg_pkg::parity_bits");
  end
  // The table set's encode blocks cover the state of t_max stages exactly.
  if (T_MAX != TAB_TMAX) begin : gen_blk_check
    $error("idn_bch_encsyn: the encode blocks of the table set are built for its t_max only");
  end
  if (ENC_BLOCKS < 2) begin : gen_blk_count_check
    $error("idn_bch_encsyn: the encode pipeline needs at least two blocks");
  end

  // Serial position (0 = first, highest degree) of lane-word bit b: byte b/8, bit 7 - b%8.
  function automatic int unsigned serial_pos(input int unsigned b);
    return 8 * (b / 8) + 7 - (b % 8);
  endfunction

  // Offset and degree of stage j in the lane state (generated tables).
  function automatic int unsigned stage_off(input int unsigned j);
    return IS_M14 ? STAGE_OFF_M14[j] : STAGE_OFF_M13[(j<T_MAX_M13)?j : 0];
  endfunction

  function automatic int unsigned stage_deg(input int unsigned j);
    return IS_M14 ? STAGE_DEG_M14[j] : STAGE_DEG_M13[(j<T_MAX_M13)?j : 0];
  endfunction

  // Parity word count and bits used in the final word, per t (constant tables).
  function automatic logic [T_MAX:0][WCNT_W-1:0] words_table();
    logic [T_MAX:0][WCNT_W-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = WCNT_W'(IS_M14 ? PAR_WORDS_M14[t] : PAR_WORDS_M13[(t<=T_MAX_M13)?t : 0]);
    end
    return tab;
  endfunction

  function automatic logic [T_MAX:0][LBIT_W-1:0] last_table();
    logic [T_MAX:0][LBIT_W-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = LBIT_W'(IS_M14 ? PAR_LAST_M14[t] : PAR_LAST_M13[(t<=T_MAX_M13)?t : 0]);
    end
    return tab;
  endfunction

  localparam logic [T_MAX:0][WCNT_W-1:0] WORDS_TAB = words_table();
  localparam logic [T_MAX:0][LBIT_W-1:0] LAST_TAB = last_table();

  // ---------------------------------------------------------------------------------------
  // Sector queue: the head is the sector whose words are in flight.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {logic [T_BITS-1:0] t;} sector_t;

  // The parity phase alternates two steps per parity word: PH_PAR_A forms the word from
  // the whole state and steps block 0 with it; PH_PAR_B steps blocks 1 .. ENC_BLOCKS - 1
  // as one chain from block 0's feedback word.
  typedef enum logic [1:0] {
    PH_MSG   = 2'd0,  // accepting words of the head sector
    PH_PAR_A = 2'd1,  // waiting for the block pipeline to drain, then parity word and block 0
    PH_PAR_B = 2'd2   // blocks 1 .. ENC_BLOCKS - 1 driven by block 0's feedback word
  } phase_e;

  sector_t                 sec_in;
  sector_t                 sec;
  logic                    sec_valid;
  logic                    sec_pop;
  logic    [SEC_CNT_W-1:0] sec_count;
  phase_e                  phase_q;
  phase_e                  phase_d;
  logic                    first_q;
  logic                    first_d;
  logic    [   WCNT_W-1:0] pcnt_q;
  logic    [   WCNT_W-1:0] pcnt_d;
  logic    [   WCNT_W-1:0] sec_words;
  logic    [   LBIT_W-1:0] sec_last_bits;
  logic                    in_fire;
  logic                    drained;
  logic                    par_a_step;
  logic                    par_b_step;
  logic                    par_final;

  assign sec_in.t = start_t_i;

  idn_fifo_sync #(
      .T    (sector_t),
      .DEPTH(SEC_DEP)
  ) u_sector_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (start_valid_i),
      .in_ready_o (start_ready_o),
      .in_data_i  (sec_in),
      .out_valid_o(sec_valid),
      .out_ready_i(sec_pop),
      .out_data_o (sec),
      .count_o    (sec_count)
  );

  // Parity word count and bits used in the final word of the head sector (table lookup).
  always_comb begin
    sec_words     = '0;
    sec_last_bits = '0;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      if (sec.t == T_BITS'(t)) begin
        sec_words     = WORDS_TAB[t];
        sec_last_bits = LAST_TAB[t];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // t-select: stage j runs only when j < t; the others are held at zero. Every word in the
  // block pipeline belongs to the head sector (the next sector's words enter only after the
  // head's parity phase), so one mask serves every block.
  // ---------------------------------------------------------------------------------------
  logic [P_MAX-1:0] state_mask;

  for (genvar j = 0; j < T_MAX; j++) begin : gen_stage_mask
    assign state_mask[stage_off(j)+:stage_deg(j)] = {stage_deg(j) {sec.t > T_BITS'(j)}};
  end

  // ---------------------------------------------------------------------------------------
  // p-step matrices and the block pipeline. In the message phase block i steps on word
  // w one cycle after block i - 1 did, from the registered feedback word of block i - 1
  // (one block matrix per cycle). A block's state is zero at the first word of a sector.
  // In the parity phase the lane input of block 0 is the parity word of the registered
  // state (the cascade driven by its own output), after the pipeline has drained.
  // ---------------------------------------------------------------------------------------
  logic [     P_MAX-1:0]           state_q;
  logic [     P_MAX-1:0]           step_enc;
  logic [ENC_BLOCKS-1:0]           blk_step;
  logic [ENC_BLOCKS-1:0]           blk_first;
  // Message word waiting for block i (i >= 1) and its first-word flag.
  logic [ENC_BLOCKS-1:1]           msg_valid_q;
  logic [ENC_BLOCKS-1:1]           msg_first_q;
  // Feedback word of block i for block i + 1, registered; the last block's is not built.
  // In the parity step B block i's word feeds block i + 1 in the same cycle, a chain
  // through the blocks with no loop; fb_out is split per block for the simulator, which
  // would otherwise see the array feeding itself.
  logic [ENC_BLOCKS-2:0][LANE-1:0] fb_q;
  logic [ENC_BLOCKS-2:0][LANE-1:0] fb_out  /* verilator split_var */;
  logic [      LANE-1:0]           par_q;
  logic [      LANE-1:0]           par_from_state;
  logic [      LANE-1:0]           par_word;
  logic [      LANE-1:0]           final_mask;

  typedef int unsigned off_tab_t[T_MAX];

  function automatic off_tab_t off_table();
    off_tab_t tab;
    for (int unsigned j = 0; j < T_MAX; j++) begin
      tab[j] = stage_off(j);
    end
    return tab;
  endfunction


  function automatic off_tab_t deg_table();
    off_tab_t tab;
    for (int unsigned j = 0; j < T_MAX; j++) begin
      tab[j] = stage_deg(j);
    end
    return tab;
  endfunction

  localparam off_tab_t STAGE_OFF = off_table();
  localparam off_tab_t STAGE_DEG = deg_table();

  // Matrix rows taken from the table set of the field. The syndrome rows place each
  // stage's block at its state offset (block diagonal).
  typedef logic [IN_W-1:0] in_row_t;
  typedef logic [P_MAX-1:0] st_row_t;
  typedef logic [BLK_W-1:0] blk_row_t;
  typedef in_row_t state_rows_t[P_MAX];
  typedef st_row_t par0_rows_t[LANE];
  typedef blk_row_t blk_rows_t[ENC_BLOCKS*BLK_W];  // block i at rows i BLK_W ..
  typedef int unsigned blk_tab_t[ENC_BLOCKS];

  function automatic blk_rows_t enc_blk_rows();
    blk_rows_t rows;
    for (int unsigned r = 0; r < ENC_BLOCKS * BLK_W; r++) begin
      rows[r] = IS_M14 ? blk_row_t'(ENC_BLK_M14[r]) :
                         blk_row_t'(ENC_BLK_M13[(r<ENC_BLOCKS_M13*ENC_BLK_W_M13)?r : 0]);
    end
    return rows;
  endfunction

  function automatic blk_tab_t blk_off_table();
    blk_tab_t tab;
    for (int unsigned i = 0; i < ENC_BLOCKS; i++) begin
      tab[i] = IS_M14 ? ENC_BLK_OFF_M14[i] : ENC_BLK_OFF_M13[(i<ENC_BLOCKS_M13)?i : 0];
    end
    return tab;
  endfunction

  function automatic blk_tab_t blk_bits_table();
    blk_tab_t tab;
    for (int unsigned i = 0; i < ENC_BLOCKS; i++) begin
      tab[i] = IS_M14 ? ENC_BLK_BITS_M14[i] : ENC_BLK_BITS_M13[(i<ENC_BLOCKS_M13)?i : 0];
    end
    return tab;
  endfunction

  function automatic state_rows_t syn_step_rows();
    state_rows_t             rows;
    logic        [SYN_W-1:0] row;
    int unsigned             r;
    r = 0;
    for (int unsigned j = 0; j < T_MAX; j++) begin
      for (int unsigned k = 0; k < STAGE_DEG[j]; k++) begin
        row = IS_M14 ? SYN_W'(SYN_STEP_M14[r]) : SYN_W'(SYN_STEP_M13[(r<P_MAX_M13)?r : 0]);
        rows[r] = (in_row_t'(row[GF_M+:LANE]) << P_MAX) |
                  (in_row_t'(row[GF_M-1:0]) << STAGE_OFF[j]);
        r++;
      end
    end
    return rows;
  endfunction

  function automatic par0_rows_t enc_par0_rows();
    par0_rows_t rows;
    for (int unsigned b = 0; b < LANE; b++) begin
      rows[b] = IS_M14 ? st_row_t'(ENC_PAR0_M14[b]) : st_row_t'(ENC_PAR0_M13[(b<LANE_M13)?b : 0]);
    end
    return rows;
  endfunction

  localparam blk_rows_t ENC_BLK_ROWS = enc_blk_rows();
  localparam blk_tab_t BLK_OFF = blk_off_table();
  localparam blk_tab_t BLK_BITS = blk_bits_table();
  localparam state_rows_t SYN_STEP_ROWS = syn_step_rows();
  localparam par0_rows_t ENC_PAR0_ROWS = enc_par0_rows();

  // Block control: block 0 steps on a message word or in a PH_PAR_A step; block i >= 1 on
  // the message word waiting for it, or in a PH_PAR_B step. The pipeline holds message
  // words only; it is empty in both parity steps.
  assign blk_step[0]  = in_fire || par_a_step;
  assign blk_first[0] = first_q && (phase_q == PH_MSG);
  for (genvar i = 1; i < ENC_BLOCKS; i++) begin : gen_blk_ctrl
    assign blk_step[i]  = msg_valid_q[i] || par_b_step;
    assign blk_first[i] = msg_valid_q[i] && msg_first_q[i];
  end

  assign drained = (msg_valid_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= '0;
      msg_first_q <= '0;
    end else begin
      msg_valid_q[1] <= in_fire;
      msg_first_q[1] <= blk_first[0];
      for (int unsigned i = 2; i < ENC_BLOCKS; i++) begin
        msg_valid_q[i] <= msg_valid_q[i-1];
        msg_first_q[i] <= blk_first[i-1];
      end
    end
  end

  // Block i's matrix over {its stages' state, feedback word in}: its stages' next state and
  // its own feedback word. Feedback word in: block 0 the lane word (message) or the parity
  // word of the state (PH_PAR_A); block 1 the registered word of block 0; a later block the
  // registered word of the block before it (message) or that block's word of this cycle
  // (PH_PAR_B, the chain of blocks 1 .. ENC_BLOCKS - 1). One XOR tree per row.
  for (genvar i = 0; i < ENC_BLOCKS; i++) begin : gen_enc_blk
    localparam int unsigned OFF = BLK_OFF[i];
    localparam int unsigned BITS = BLK_BITS[i];
    logic [ LANE-1:0] fb_in;
    logic [BLK_W-1:0] blk_vec;
    logic [ BITS-1:0] st_q;

    if (i == 0) begin : gen_first
      assign fb_in = (phase_q == PH_MSG) ? in_data_i : par_from_state;
    end else if (i == 1) begin : gen_second
      assign fb_in = fb_q[0];
    end else begin : gen_next
      assign fb_in = par_b_step ? fb_out[i-1] : fb_q[i-1];
    end

    assign blk_vec = {BLK_ST'(blk_first[i] ? '0 : st_q), fb_in};

    if (i + 1 < ENC_BLOCKS) begin : gen_fb_out
      for (genvar r = 0; r < LANE; r++) begin : gen_fb
        assign fb_out[i][r] = ^(blk_vec & ENC_BLK_ROWS[i*BLK_W+r]);
      end

      always_ff @(posedge clk_i) begin
        if (blk_step[i]) begin
          fb_q[i] <= fb_out[i];
        end
      end
    end

    for (genvar r = 0; r < BITS; r++) begin : gen_state
      assign step_enc[OFF+r] = ^(blk_vec & ENC_BLK_ROWS[i*BLK_W+LANE+r]);
    end

    // State register of the block's stages, t-masked.
    always_ff @(posedge clk_i) begin
      if (blk_step[i]) begin
        st_q <= state_mask[OFF+:BITS] & step_enc[OFF+:BITS];
      end
    end

    assign state_q[OFF+:BITS] = st_q;
  end

  // Parity word k is the parity matrix of the registered state S_k: S_0 is the state after
  // the message (all blocks drained), and each parity word both leaves as word k and drives
  // the step S_(k+1) = step(S_k, word k) (t-masked) over PH_PAR_A and PH_PAR_B. Stages at
  // or beyond t never feed stages below t in the cascade, so reading the masked state gives
  // the words of the unmasked step output.
  always_comb begin
    for (int unsigned b = 0; b < LANE; b++) begin
      par_from_state[b] = ^(state_q & ENC_PAR0_ROWS[b]);
    end
  end

  for (genvar b = 0; b < LANE; b++) begin : gen_final_mask
    assign final_mask[b] = !par_final || (sec_last_bits > LBIT_W'(serial_pos(b)));
  end

  assign par_word = final_mask & par_from_state;

  // ---------------------------------------------------------------------------------------
  // Sector control
  // ---------------------------------------------------------------------------------------
  logic par_valid_q;
  logic par_last_q;
  logic par_free;
  logic res_valid_q;
  logic res_adv;
  logic syn_valid_q;
  logic syn_free;

  assign par_free   = !par_valid_q || par_ready_i;
  assign syn_free   = !syn_valid_q || syn_ready_i;
  assign res_adv    = res_valid_q && syn_free;
  assign par_a_step = (phase_q == PH_PAR_A) && drained && par_free;
  assign par_b_step = (phase_q == PH_PAR_B);
  assign par_final  = (pcnt_q == sec_words - 1'b1);

  assign in_ready_o = sec_valid && (phase_q == PH_MSG);
  assign in_fire    = in_valid_i && in_ready_o;
  assign sec_pop    = par_a_step && par_final;

  always_comb begin
    phase_d = phase_q;
    if (in_fire && in_last_i) begin
      phase_d = PH_PAR_A;
    end else if (par_a_step) begin
      phase_d = par_final ? PH_MSG : PH_PAR_B;
    end else if (par_b_step) begin
      phase_d = PH_PAR_A;
    end
  end

  always_comb begin
    pcnt_d = pcnt_q;
    if (in_fire && in_last_i) begin
      pcnt_d = '0;
    end else if (par_a_step) begin
      pcnt_d = pcnt_q + 1'b1;
    end
  end

  always_comb begin
    first_d = first_q;
    if (in_fire) begin
      first_d = 1'b0;
    end else if (sec_pop) begin
      first_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_MSG;
      pcnt_q  <= '0;
      first_q <= 1'b1;
    end else begin
      phase_q <= phase_d;
      pcnt_q  <= pcnt_d;
      first_q <= first_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Parity output register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_valid_q <= 1'b0;
      par_last_q  <= 1'b0;
    end else if (par_a_step) begin
      par_valid_q <= 1'b1;
      par_last_q  <= par_final;
    end else if (par_ready_i) begin
      par_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_a_step) begin
      par_q <= par_word;
    end
  end

  assign par_valid_o = par_valid_q;
  assign par_data_o  = par_q;
  assign par_last_o  = par_last_q;
  // ---------------------------------------------------------------------------------------
  // Receive banks. The round-robin select loads the granted bank's word into the input
  // register (replicated, each copy feeding a slice of the matrix rows) and the select
  // flop; the next cycle the residue step runs on that bank's state. A bank's last word is
  // granted only when the residue register will be free for it.
  // ---------------------------------------------------------------------------------------
  logic [ BANKS-1:0] rx_req;
  logic [ BANKS-1:0] rx_gnt;
  logic [BANK_W-1:0] rx_gnt_idx;
  logic              rx_any;
  logic              last_ok;
  logic              rx_step_q;
  logic [ BANKS-1:0] rx_sel_q;
  logic [BANK_W-1:0] rx_idx_q;
  logic              rx_first_q;
  logic              rx_last_q;
  logic [T_BITS-1:0] rx_t_q;
  logic [  LANE-1:0] rx_word_q  [IN_REPL];
  logic [ P_MAX-1:0] bank_q     [  BANKS];
  logic [ P_MAX-1:0] rx_state;
  logic [ P_MAX-1:0] rx_mask;
  logic [ P_MAX-1:0] step_syn;
  logic [ P_MAX-1:0] syn_next;

  assign last_ok = !(rx_step_q && rx_last_q) && (!res_valid_q || res_adv);

  for (genvar b = 0; b < BANKS; b++) begin : gen_rx_req
    assign rx_req[b]     = rx_valid_i[b] && (!rx_last_i[b] || last_ok);
    assign rx_ready_o[b] = rx_gnt[b];
  end

  idn_rr_arb #(
      .N(BANKS)
  ) u_rx_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rx_req),
      .ack_i  (1'b1),
      .gnt_o  (rx_gnt),
      .idx_o  (rx_gnt_idx),
      .valid_o(rx_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_step_q <= 1'b0;
    end else begin
      rx_step_q <= rx_any;
    end
  end

  // Granted word, its bank and its sector fields (one-hot AND-OR select).
  always_ff @(posedge clk_i) begin
    if (rx_any) begin
      rx_sel_q   <= rx_gnt;
      rx_idx_q   <= rx_gnt_idx;
      rx_first_q <= 1'b0;
      rx_last_q  <= 1'b0;
      rx_t_q     <= '0;
      for (int unsigned c = 0; c < IN_REPL; c++) begin
        rx_word_q[c] <= '0;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (rx_gnt[b]) begin
          rx_first_q <= rx_first_i[b];
          rx_last_q  <= rx_last_i[b];
          rx_t_q     <= rx_t_i[b];
          for (int unsigned c = 0; c < IN_REPL; c++) begin
            rx_word_q[c] <= rx_data_i[b];
          end
        end
      end
    end
  end

  always_comb begin
    rx_state = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      rx_state = rx_state | (bank_q[b] & {P_MAX{rx_sel_q[b] && !rx_first_q}});
    end
  end

  for (genvar j = 0; j < T_MAX; j++) begin : gen_rx_mask
    assign rx_mask[stage_off(j)+:stage_deg(j)] = {stage_deg(j) {rx_t_q > T_BITS'(j)}};
  end

  // Residue step: block diagonal rows over {lane word, bank state}; row r reads copy
  // r % IN_REPL of the input register.
  always_comb begin
    for (int unsigned r = 0; r < P_MAX; r++) begin
      step_syn[r] = ^({rx_word_q[r%IN_REPL], rx_state} & SYN_STEP_ROWS[r]);
    end
  end

  assign syn_next = rx_mask & step_syn;

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    always_ff @(posedge clk_i) begin
      if (rx_step_q && rx_sel_q[b]) begin
        bank_q[b] <= syn_next;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Residue register, basis transformers and squaring
  // ---------------------------------------------------------------------------------------
  logic                         res_load;
  logic [  P_MAX-1:0]           res_q;
  logic [ T_BITS-1:0]           res_t_q;
  logic [ BANK_W-1:0]           res_bank_q;
  logic [ BANK_W-1:0]           syn_bank_q;
  logic [  T_MAX-1:0][GF_M-1:0] odd_syn;
  logic [NUM_SYN-1:0][GF_M-1:0] all_syn;
  syn_t                         syn_d;
  syn_t                         syn_q;

  assign res_load = rx_step_q && rx_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (res_load) begin
      res_valid_q <= 1'b1;
    end else if (res_adv) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_load) begin
      res_q      <= syn_next;
      res_t_q    <= rx_t_q;
      res_bank_q <= rx_idx_q;
    end
  end

  // Basis transformer and squaring tables of the field, and the source of each syndrome.
  typedef logic [GF_M*GF_M-1:0] gf_mat_t;
  typedef gf_mat_t bt_tab_t[T_MAX];
  typedef gf_mat_t frob_tab_t[NUM_SYN];

  function automatic bt_tab_t bt_table();
    bt_tab_t tab;
    for (int unsigned j = 0; j < T_MAX; j++) begin
      tab[j] = IS_M14 ? gf_mat_t'(BT_M14[j]) : gf_mat_t'(BT_M13[(j<T_MAX_M13)?j : 0]);
    end
    return tab;
  endfunction

  // Odd part o = 2 j + 1 and power a of e = o 2^a; FROB_BY_SYN[e - 1] is x -> x^(2^a).
  function automatic int unsigned pow2_of(input int unsigned e);
    int unsigned a;
    a = 0;
    while (((e >> a) & 1) == 0) begin
      a++;
    end
    return a;
  endfunction

  function automatic frob_tab_t frob_table();
    frob_tab_t   tab;
    int unsigned a;
    for (int unsigned e = 1; e <= NUM_SYN; e++) begin
      a = pow2_of(e);
      tab[e-1] = IS_M14 ? gf_mat_t'(FROB_M14[a]) : gf_mat_t'(FROB_M13[(a<FROB_N_M13)?a : 0]);
    end
    return tab;
  endfunction

  typedef int unsigned idx_tab_t[NUM_SYN];

  function automatic idx_tab_t src_table();
    idx_tab_t tab;
    for (int unsigned e = 1; e <= NUM_SYN; e++) begin
      tab[e-1] = ((e >> pow2_of(e)) - 1) / 2;
    end
    return tab;
  endfunction

  localparam bt_tab_t BT_TAB = bt_table();
  localparam frob_tab_t FROB_BY_SYN = frob_table();
  localparam idx_tab_t SRC_STAGE = src_table();  // stage of the odd part of e

  // S(2j+1) = b_j(alpha^(2j+1)): basis transformer of stage j over its residue bits (the
  // table has zero columns at and above the stage degree).
  always_comb begin
    for (int unsigned j = 0; j < T_MAX; j++) begin
      for (int unsigned r = 0; r < GF_M; r++) begin
        odd_syn[j][r] = ^(GF_M'(res_q >> STAGE_OFF[j]) & BT_TAB[j][r*GF_M+:GF_M]);
      end
    end
  end

  // S(e) = S(o)^(2^a) for e = o 2^a: squaring applied a times as one constant matrix.
  // Entries above 2t are zero.
  always_comb begin
    for (int unsigned e = 1; e <= NUM_SYN; e++) begin
      for (int unsigned r = 0; r < GF_M; r++) begin
        all_syn[e-1][r] = ^(odd_syn[SRC_STAGE[e-1]] & FROB_BY_SYN[e-1][r*GF_M+:GF_M]);
      end
      if (res_t_q < T_BITS'((e + 1) / 2)) begin
        all_syn[e-1] = '0;
      end
    end
  end

  always_comb begin
    syn_d      = '0;
    syn_d.ctx  = '0;  // the codec names the context when it pairs the sector with its job
    syn_d.t    = res_t_q;
    syn_d.zero = ~|res_q;  // residues of stages at or beyond t are zero by the t-select
    syn_d.syn  = all_syn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_q <= 1'b0;
    end else if (res_adv) begin
      syn_valid_q <= 1'b1;
    end else if (syn_ready_i) begin
      syn_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_adv) begin
      syn_q      <= syn_d;
      syn_bank_q <= res_bank_q;
    end
  end

  assign syn_valid_o = syn_valid_q;
  assign syn_o       = syn_q;
  assign syn_bank_o  = syn_bank_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes and sector control
  assert_par_held_until_ready :
  assert property (par_valid_o && !par_ready_i |=> par_valid_o && $stable(
      par_data_o
  ) && $stable(
      par_last_o
  ));
  assert_syn_held_until_ready :
  assert property (syn_valid_o && !syn_ready_i |=> syn_valid_o && $stable(
      syn_o
  ) && $stable(
      syn_bank_o
  ));
  assert_start_held_until_ready :
  assert property (start_valid_i && !start_ready_o |=> start_valid_i && $stable(start_t_i));
  assert_in_last_only_with_valid :
  assert property (in_valid_i && in_ready_o && in_last_i |-> phase_q == PH_MSG);
  assert_sector_queue_bounded :
  assert property (32'(sec_count) <= SEC_DEP);
  assert_words_only_with_a_start :
  assert property (in_valid_i && in_ready_o |-> sec_valid);
  assert_t_in_range :
  assert property (sec_valid |-> sec.t >= T_BITS'(CFG.t_min) && sec.t <= T_BITS'(T_MAX));
  assert_parity_count_in_range :
  assert property (phase_q != PH_MSG |-> pcnt_q < sec_words);
  // Both parity steps need the block pipeline empty (every block holds S_k).
  assert_parity_b_only_drained :
  assert property (phase_q == PH_PAR_B |-> drained);
  assert_block_pipeline_only_in_message :
  assert property (phase_q == PH_PAR_B |=> phase_q == PH_PAR_A);
  assert_message_block_only_with_a_sector :
  assert property (!drained |-> sec_valid);
  assert_residue_not_overwritten :
  assert property (res_load |-> !res_valid_q || res_adv);
  assert_rx_select_onehot :
  assert property (rx_step_q |-> $onehot(rx_sel_q));
  assert_rx_grant_only_on_request :
  assert property ((rx_gnt & ~rx_req) == '0);
  // The valid/ready rule of each receive bank is asserted at its source
  // (idn_codec_rx_chan, assert_lw_held_until_ready).
  assert_rx_t_in_range :
  assert property (rx_step_q |-> rx_t_q >= T_BITS'(CFG.t_min) && rx_t_q <= T_BITS'(T_MAX));
`endif

endmodule
