// idn_chien: one MPCN-based parallel Chien search engine. Evaluates the reversed error
// locator sigma~(x) at alpha^j for j = 0 .. N-1 (N = n + z, the shortened length padded to
// whole lane words), P = chien_par positions per cycle. State: per coefficient j >= 1 the
// m bits of T_j(x) x^i mod M_j(x) (M_j the minimal polynomial of alpha^j), loaded through
// the inverse basis transformer IBT_j and advanced by x^P mod M_j each cycle. Position q of
// a cycle is sigma~_0 plus the grouped basis transformer of all shifted states, one
// flattened XOR matrix per position (the x^q shift and the basis transform merged).
// Pipeline: staging register (IBT) -> search state -> root register -> root FIFO -> output
// register. A root at j < z (pad) fails the locator.
// Latency: load to first group 1 cycle (idle engine); G = N/P cycles per locator, the next
// locator starts in the cycle after the last group. A group with roots leaves as one entry
// (pos = lowest codeword bit index of the group, mask bit k = root at bit pos + k), groups
// in descending order; then one done entry with the root count, fail when the count
// differs from the degree or a pad root was seen.
// Handshakes: load_i is accepted only while free_o (staging register empty); idle_o also
// says no search runs; out_valid_o/out_ready_i is valid/ready.
module idn_chien #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   loc_t       = logic,
    parameter type                   chien_out_t = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Locator load (degree >= 1, not failed)
    input  logic       load_i,
    input  loc_t       load_loc_i,
    output logic       free_o,
    output logic       idle_o,
    // Position and done stream
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output chien_out_t out_o
);

  localparam int unsigned M = CFG.gf_m;
  localparam int unsigned POLY = CFG.gf_poly;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned P = CFG.chien_par;
  localparam int unsigned W = CFG.lane_bits;
  localparam int unsigned MSG_BITS = idn_cfg_pkg::msg_bits(CFG);
  localparam int unsigned LP = idn_cfg_pkg::clog2_min1(P);
  localparam int unsigned POS_BITS = 16;  // chien_out_t.pos
  localparam int unsigned CNT_BITS = 8;  // chien_out_t.count, loc_t.degree
  localparam int unsigned RF_DEPTH = 4;  // root FIFO entries
  localparam int unsigned RF_CNT_W = $clog2(RF_DEPTH + 1);
  localparam int unsigned MASK_CNT_W = $clog2(P + 1);  // roots in one group
  localparam int unsigned CTX_W = idn_cfg_pkg::CODEC_CTX_BITS;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_chien: invalid configuration");
  end
  if ($bits(loc_t) <= 1 || $bits(chien_out_t) <= 1) begin : gen_type_check
    $error("idn_chien: loc_t and chien_out_t must be overridden");
  end
  // N is a multiple of the lane width; P dividing W keeps every group whole.
  if (P > W || P < 2) begin : gen_par_check
    $error("idn_chien: chien_par must divide lane_bits");
  end

  typedef logic [M-1:0] elem_t;
  typedef logic [M-1:0][M-1:0] mat_t;  // [row] = mask over the input bits
  typedef logic [T_MAX-1:0][M-1:0] state_t;  // [j-1] = state of coefficient j
  typedef logic [M-1:0][T_MAX*M-1:0] gbt_t;  // [bit] = mask over the state bits
  typedef logic [T_MAX*M-1:0] gmask_t;  // one output bit of one position
  typedef logic [T_MAX:0][POS_BITS-1:0] ttab_t;

  // ---------------------------------------------------------------------------------------
  // Constant functions (elaboration only).
  // ---------------------------------------------------------------------------------------
  // Multiplier for the mask tables, M steps (the package multiplier takes GF_BITS steps;
  // this one is called about 65,000 times at elaboration).
  function automatic elem_t cmul(input elem_t a, input elem_t b);
    elem_t acc;
    elem_t sh;
    acc = '0;
    sh  = a;
    for (int unsigned i = 0; i < M; i++) begin
      if (b[i]) begin
        acc = acc ^ sh;
      end
      sh = {sh[M-2:0], 1'b0} ^ (sh[M-1] ? elem_t'(POLY) : elem_t'(0));
    end
    return acc;
  endfunction

  function automatic elem_t cpow(input int unsigned e);
    return elem_t'(idn_gf_pkg::gf_pow_alpha(e, M, POLY));
  endfunction

  // Inverse basis transformer IBT_j: from the standard basis to {alpha^(j k)}. Zero when
  // alpha^j lies in a proper subfield (checked below).
  function automatic mat_t ibt(input int unsigned j);
    idn_gf_pkg::gf_mat_t inv;
    mat_t                r;
    inv = idn_gf_pkg::gf_ibt(j, M, POLY);
    for (int unsigned k = 0; k < M; k++) begin
      r[k] = elem_t'(inv[k]);
    end
    return r;
  endfunction

  function automatic elem_t mat_vec(input mat_t mat, input elem_t v);
    elem_t r;
    for (int unsigned i = 0; i < M; i++) begin
      r[i] = ^(mat[i] & v);
    end
    return r;
  endfunction

  // MPCN step of P positions: x^P mod M_j in the basis {alpha^(j k)}. Column k is the
  // coordinate vector of alpha^(j (k + P)).
  function automatic mat_t upd_mat(input int unsigned j);
    mat_t  inv;
    mat_t  r;
    elem_t v;
    elem_t c;
    elem_t aj;
    inv = ibt(j);
    aj  = cpow(j);
    v   = cpow(j * P);
    r   = '0;
    for (int unsigned k = 0; k < M; k++) begin
      c = mat_vec(inv, v);
      for (int unsigned b = 0; b < M; b++) begin
        r[b][k] = c[b];
      end
      v = cmul(v, aj);
    end
    return r;
  endfunction

  // Grouped basis transformer of position q: state bit (j, k) contributes alpha^(j (k + q))
  // to the value of sigma~(alpha^(i + q)). Masks are built a coefficient at a time.
  function automatic gbt_t gbt_mask(input int unsigned q);
    gbt_t                 r;
    logic  [M-1:0][M-1:0] sub;
    elem_t                aj;
    elem_t                ajq;
    elem_t                aq;
    elem_t                v;
    for (int unsigned b = 0; b < M; b++) begin
      r[b] = '0;
    end
    aq  = cpow(q);
    aj  = elem_t'(1);
    ajq = elem_t'(1);
    for (int unsigned j = 1; j <= T_MAX; j++) begin
      aj  = cmul(aj, elem_t'(2));
      ajq = cmul(ajq, aq);
      v   = ajq;
      for (int unsigned k = 0; k < M; k++) begin
        for (int unsigned b = 0; b < M; b++) begin
          sub[b][k] = v[b];
        end
        v = cmul(v, aj);
      end
      // Coefficient j lands in bits [(j-1) M +: M] once all T_MAX coefficients are in.
      for (int unsigned b = 0; b < M; b++) begin
        r[b] = (r[b] >> M) | ((T_MAX * M)'(sub[b]) << ((T_MAX - 1) * M));
      end
    end
    return r;
  endfunction

  // Per-t constants: N-1 (the codeword bit index of j = 0), the last group index and z.
  function automatic ttab_t top_tab();
    ttab_t       r;
    int unsigned n;
    int unsigned nn;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      n    = MSG_BITS + idn_cfg_pkg::parity_bits(t, M);
      nn   = ((n + W - 1) / W) * W;
      r[t] = POS_BITS'(nn - 1);
    end
    return r;
  endfunction

  function automatic ttab_t glast_tab();
    ttab_t       r;
    int unsigned n;
    int unsigned nn;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      n    = MSG_BITS + idn_cfg_pkg::parity_bits(t, M);
      nn   = ((n + W - 1) / W) * W;
      r[t] = POS_BITS'(nn / P - 1);
    end
    return r;
  endfunction

  function automatic ttab_t pad_tab();
    ttab_t       r;
    int unsigned n;
    int unsigned nn;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      n    = MSG_BITS + idn_cfg_pkg::parity_bits(t, M);
      nn   = ((n + W - 1) / W) * W;
      r[t] = POS_BITS'(nn - n);
    end
    return r;
  endfunction

  localparam ttab_t TOP_TAB = top_tab();
  localparam ttab_t GLAST_TAB = glast_tab();
  localparam ttab_t PAD_TAB = pad_tab();

  // ---------------------------------------------------------------------------------------
  // Staging register: the next locator, already in the MPCN basis.
  // ---------------------------------------------------------------------------------------
  logic                             stage_valid_q;
  logic                             stage_valid_d;
  state_t                           stage_d_q;
  elem_t                            stage_s0_q;
  logic   [              CTX_W-1:0] stage_ctx_q;
  logic   [           CNT_BITS-1:0] stage_deg_q;
  logic   [           POS_BITS-1:0] stage_top_q;
  logic   [           POS_BITS-1:0] stage_glast_q;
  logic   [           POS_BITS-1:0] stage_pad_q;
  state_t                           load_d;
  logic   [idn_cfg_pkg::T_BITS-1:0] load_t;

  for (genvar j = 1; j <= T_MAX; j++) begin : gen_ibt
    localparam mat_t IBT = ibt(j);
    if (IBT == '0) begin : gen_basis_check
      $error("idn_chien: alpha^j does not span the field; the MPCN basis does not exist");
    end
    assign load_d[j-1] = mat_vec(IBT, load_loc_i.sigma[j]);
  end

  assign load_t = (32'(load_loc_i.t) > T_MAX) ? idn_cfg_pkg::T_BITS'(T_MAX) : load_loc_i.t;

  // ---------------------------------------------------------------------------------------
  // Search state.
  // ---------------------------------------------------------------------------------------
  logic                  act_valid_q;
  logic                  act_valid_d;
  state_t                act_d_q;
  elem_t                 act_s0_q;
  logic   [   CTX_W-1:0] act_ctx_q;
  logic   [CNT_BITS-1:0] act_deg_q;
  logic   [POS_BITS-1:0] act_top_q;
  logic   [POS_BITS-1:0] act_group_q;
  logic   [POS_BITS-1:0] act_group_d;
  logic   [POS_BITS-1:0] act_glast_q;
  logic   [POS_BITS-1:0] act_pad_q;
  state_t                act_d_step;
  logic                  act_last;
  logic                  search_go;
  logic                  act_load;
  logic   [       P-1:0] root;

  assign free_o = !stage_valid_q;
  assign idle_o = !stage_valid_q && !act_valid_q;

  for (genvar j = 1; j <= T_MAX; j++) begin : gen_upd
    localparam mat_t UPD = upd_mat(j);
    assign act_d_step[j-1] = mat_vec(UPD, act_d_q[j-1]);
  end

  // Grouped basis transformer of every position: one masked XOR per output bit. The masks
  // are constant nets, one evaluation per position at elaboration; the evaluation is one
  // loop over them (synthesis unrolls it; the simulation model stays small).
  gmask_t           gbt_mask_w[P*M];
  logic   [P*M-1:0] gbt_val;

  for (genvar q = 0; q < P; q++) begin : gen_gbt
    localparam gbt_t GBT = gbt_mask(q);
    for (genvar b = 0; b < M; b++) begin : gen_bit
      assign gbt_mask_w[q*M+b] = GBT[b];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < P * M; e++) begin
      gbt_val[e] = ^(act_d_q & gbt_mask_w[e]);
    end
  end

  for (genvar q = 0; q < P; q++) begin : gen_pos
    assign root[q] = ((gbt_val[q*M+:M] ^ act_s0_q) == '0);
  end

  // ---------------------------------------------------------------------------------------
  // Root register and root FIFO.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [P-1:0]        mask;      // bit k: root at codeword bit base + k
    logic [POS_BITS-1:0] base;
    logic                last;
    logic [CTX_W-1:0]    ctx;
    logic [CNT_BITS-1:0] deg;
    logic                pad_fail;
  } rf_entry_t;

  logic                     root_valid_q;
  logic      [       P-1:0] root_flags_q;
  logic      [POS_BITS-1:0] root_group_q;
  logic      [POS_BITS-1:0] root_top_q;
  logic                     root_last_q;
  logic      [   CTX_W-1:0] root_ctx_q;
  logic      [CNT_BITS-1:0] root_deg_q;
  logic      [POS_BITS-1:0] root_pad_q;
  logic                     pad_seen_q;
  logic                     pad_seen_d;
  logic      [       P-1:0] pad_mask;
  logic      [       P-1:0] root_ok;
  logic      [       P-1:0] root_cw_mask;
  logic                     pad_hit;
  logic                     rf_push;
  rf_entry_t                rf_in;
  logic                     rf_in_ready;
  logic                     rf_out_valid;
  logic                     rf_pop;
  rf_entry_t                rf_out;
  logic      [RF_CNT_W-1:0] rf_count;

  // The search advances only while the FIFO has room for the root register and the group
  // evaluated now, so the root register never waits.
  assign search_go = act_valid_q && (32'(rf_count) + 32'(root_valid_q) + 1 <= RF_DEPTH);
  assign act_last  = (act_group_q == act_glast_q);
  assign act_load  = stage_valid_q && (!act_valid_q || (search_go && act_last));

  // Pad positions of the group in the root register: j = g P + q < z.
  always_comb begin
    logic [POS_BITS-1:0] j0;
    j0 = root_group_q << LP;
    for (int unsigned q = 0; q < P; q++) begin
      pad_mask[q] = (32'(j0) + q < 32'(root_pad_q));
    end
  end

  assign root_ok = root_flags_q & ~pad_mask;
  assign pad_hit = |(root_flags_q & pad_mask);
  assign rf_push = root_valid_q && ((root_ok != '0) || root_last_q);

  // Flag q is codeword bit i = top - q; top = N-1-gP has its low LP bits all ones, so the
  // group spans bits {top[15:LP], 0} .. top and bit k of the group is flag P-1-k.
  for (genvar k = 0; k < P; k++) begin : gen_cw_mask
    assign root_cw_mask[k] = root_ok[P-1-k];
  end

  always_comb begin
    rf_in          = '0;
    rf_in.mask     = root_cw_mask;
    rf_in.base     = {root_top_q[POS_BITS-1:LP], LP'(0)};
    rf_in.last     = root_last_q;
    rf_in.ctx      = root_ctx_q;
    rf_in.deg      = root_deg_q;
    rf_in.pad_fail = pad_seen_q || pad_hit;
  end

  idn_fifo_sync #(
      .T    (rf_entry_t),
      .DEPTH(RF_DEPTH)
  ) u_root_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rf_push),
      .in_ready_o (rf_in_ready),
      .in_data_i  (rf_in),
      .out_valid_o(rf_out_valid),
      .out_ready_i(rf_pop),
      .out_data_o (rf_out),
      .count_o    (rf_count)
  );

  // ---------------------------------------------------------------------------------------
  // Output register: one group entry per FIFO entry with roots, then the done entry of the
  // last group (a last group with roots takes two cycles: group, then done).
  // ---------------------------------------------------------------------------------------
  logic                        out_valid_q;
  logic                        out_valid_d;
  chien_out_t                  out_q;
  chien_out_t                  out_d;
  logic                        group_sent_q;
  logic                        group_sent_d;
  logic       [  CNT_BITS-1:0] root_cnt_q;
  logic       [  CNT_BITS-1:0] root_cnt_d;
  logic       [MASK_CNT_W-1:0] head_cnt;
  logic                        out_free;
  logic                        head_group;
  logic                        emit_group;
  logic                        emit_done;

  function automatic logic [MASK_CNT_W-1:0] popcount(input logic [P-1:0] v);
    logic [MASK_CNT_W-1:0] n;
    n = '0;
    for (int unsigned k = 0; k < P; k++) begin
      n = n + MASK_CNT_W'(v[k]);
    end
    return n;
  endfunction

  assign head_cnt   = popcount(rf_out.mask);
  assign out_free   = !out_valid_q || out_ready_i;
  assign head_group = rf_out_valid && (rf_out.mask != '0) && !group_sent_q;
  assign emit_group = out_free && head_group;
  assign emit_done  = out_free && rf_out_valid && rf_out.last && !head_group;
  assign rf_pop     = emit_done || (emit_group && !rf_out.last);

  always_comb begin
    out_d       = '0;
    out_d.ctx   = rf_out.ctx;
    out_d.done  = emit_done;
    out_d.fail  = emit_done && (rf_out.pad_fail || (root_cnt_q != rf_out.deg));
    out_d.count = emit_done ? root_cnt_q : CNT_BITS'(head_cnt);
    out_d.pos   = emit_done ? '0 : rf_out.base;
    out_d.mask  = emit_done ? '0 : rf_out.mask;
  end

  // ---------------------------------------------------------------------------------------
  // Next state of the control registers.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    stage_valid_d = stage_valid_q;
    if (load_i) begin
      stage_valid_d = 1'b1;
    end else if (act_load) begin
      stage_valid_d = 1'b0;
    end
  end

  always_comb begin
    act_valid_d = act_valid_q;
    act_group_d = act_group_q;
    if (act_load) begin
      act_valid_d = 1'b1;
      act_group_d = '0;
    end else if (search_go) begin
      act_valid_d = !act_last;
      act_group_d = act_group_q + 1'b1;
    end
  end

  // Pad roots seen in earlier groups of the locator in the root register.
  always_comb begin
    pad_seen_d = pad_seen_q;
    if (root_valid_q) begin
      pad_seen_d = root_last_q ? 1'b0 : (pad_seen_q || pad_hit);
    end
  end

  always_comb begin
    group_sent_d = group_sent_q;
    root_cnt_d   = root_cnt_q;
    if (emit_group) begin
      group_sent_d = rf_out.last;
      root_cnt_d   = root_cnt_q + CNT_BITS'(head_cnt);
    end else if (emit_done) begin
      group_sent_d = 1'b0;
      root_cnt_d   = '0;
    end
  end

  always_comb begin
    out_valid_d = out_valid_q;
    if (emit_group || emit_done) begin
      out_valid_d = 1'b1;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      act_valid_q   <= 1'b0;
      act_group_q   <= '0;
      root_valid_q  <= 1'b0;
      pad_seen_q    <= 1'b0;
      group_sent_q  <= 1'b0;
      root_cnt_q    <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      stage_valid_q <= stage_valid_d;
      act_valid_q   <= act_valid_d;
      act_group_q   <= act_group_d;
      root_valid_q  <= search_go;
      pad_seen_q    <= pad_seen_d;
      group_sent_q  <= group_sent_d;
      root_cnt_q    <= root_cnt_d;
      out_valid_q   <= out_valid_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      stage_d_q     <= load_d;
      stage_s0_q    <= load_loc_i.sigma[0];
      stage_ctx_q   <= load_loc_i.ctx;
      stage_deg_q   <= load_loc_i.degree;
      stage_top_q   <= TOP_TAB[load_t];
      stage_glast_q <= GLAST_TAB[load_t];
      stage_pad_q   <= PAD_TAB[load_t];
    end
  end

  // Search state: loaded from the staging register, or one group step.
  state_t                act_d_next;
  logic   [POS_BITS-1:0] act_top_next;
  logic                  act_step_en;

  assign act_step_en  = act_load || search_go;
  assign act_d_next   = act_load ? stage_d_q : act_d_step;
  assign act_top_next = act_load ? stage_top_q : act_top_q - POS_BITS'(P);

  always_ff @(posedge clk_i) begin
    if (act_step_en) begin
      act_d_q   <= act_d_next;
      act_top_q <= act_top_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_s0_q    <= stage_s0_q;
      act_ctx_q   <= stage_ctx_q;
      act_deg_q   <= stage_deg_q;
      act_glast_q <= stage_glast_q;
      act_pad_q   <= stage_pad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_go) begin
      root_flags_q <= root;
      root_group_q <= act_group_q;
      root_top_q   <= act_top_q;
      root_last_q  <= act_last;
      root_ctx_q   <= act_ctx_q;
      root_deg_q   <= act_deg_q;
      root_pad_q   <= act_pad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_group || emit_done) begin
      out_q <= out_d;
    end
  end

  // The engine only receives locators that passed the solver; the low bits of the top
  // position are implied by the group alignment.
  logic unused_inputs;
  assign unused_inputs = ^{load_loc_i.fail, root_top_q[LP-1:0]};

  assign out_valid_o   = out_valid_q;
  assign out_o         = out_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, selects and internal invariants
  assert_load_only_when_free :
  assert property (@(posedge clk_i) load_i |-> free_o);
  assert_root_fifo_never_overflows :
  assert property (@(posedge clk_i) rf_push |-> rf_in_ready);
  assert_out_valid_held_until_ready :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> out_valid_o);
  assert_out_payload_stable :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> $stable(out_o));
  assert_group_low_bits_all_ones :
  assert property (@(posedge clk_i) act_valid_q |-> (act_top_q[LP-1:0] == '1));
  assert_group_entry_has_roots :
  assert property (@(posedge clk_i) (out_valid_o && !out_o.done) |-> (out_o.mask != '0));
  assert_roots_within_degree :
  assert property (@(posedge clk_i) emit_group |-> (32'(root_cnt_q) + 32'(head_cnt) <= T_MAX));
`endif

endmodule
