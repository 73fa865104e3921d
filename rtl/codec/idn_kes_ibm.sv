// idn_kes_ibm: one folded t-iteration inversionless Berlekamp-Massey solver for binary BCH
// codes. Binary syndromes make every even-step discrepancy zero, so iteration k (0..t-1)
// covers steps 2k+1 and 2k+2:
//   delta  = sum_i Lambda_i S(2k+1-i)                 (cycle 1: t_max+1 multipliers)
//   Lambda = gamma Lambda + delta x B                 (cycle 2: the same multipliers on
//   if delta != 0 and L <= k: B = x Lambda, L = 2k+1-L, gamma = delta    gamma, plus
//   else:                     B = x^2 B                                  t_max+1 on B)
// No cycle chains two multipliers. The output is the reversed error locator
// sigma~(x) = x^L Lambda(1/x): sigma[k] = Lambda[L-k], degree L; fail when L > t or
// Lambda[L] = 0 (fewer than L roots possible).
// Latency: load_i to out_valid_o = 2 t + 2 cycles; the solver is free again one cycle
// after the result enters the output register. Handshakes: load_i only while free_o;
// out_valid_o/out_ready_i valid/ready, payload held until taken.
module idn_kes_ibm #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type syn_t = logic,
    parameter type loc_t = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Syndrome load
    input  logic load_i,
    input  syn_t load_syn_i,
    output logic free_o,
    // Locator result
    output logic out_valid_o,
    input  logic out_ready_i,
    output loc_t out_o
);

  localparam int unsigned M = CFG.gf_m;
  localparam int unsigned POLY = CFG.gf_poly;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned NUM_COEF = T_MAX + 1;  // locator coefficients
  localparam int unsigned NUM_B = T_MAX;  // B coefficients that reach Lambda
  localparam int unsigned NUM_SYN = 2 * T_MAX;  // syndromes S1..S(2 t_max)
  localparam int unsigned WIN_LEN = NUM_SYN + T_MAX;  // syndrome window register length
  localparam int unsigned WIN_BASE = NUM_SYN - 1;  // window entry i sits at WIN_BASE + i
  localparam int unsigned T_W = idn_cfg_pkg::T_BITS;
  localparam int unsigned LEN_W = 8;  // loc_t.degree
  localparam int unsigned CTX_W = idn_cfg_pkg::CODEC_CTX_BITS;
  localparam int unsigned SH_W = $clog2(NUM_COEF + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_kes_ibm: invalid configuration");
  end
  if ($bits(syn_t) <= 1 || $bits(loc_t) <= 1) begin : gen_type_check
    $error("idn_kes_ibm: syn_t and loc_t must be overridden");
  end
  if (T_MAX < 3) begin : gen_t_check
    $error("idn_kes_ibm: t_max must be at least 3");
  end

  typedef logic [M-1:0] elem_t;

  typedef enum logic [1:0] {
    S_IDLE,  // waiting for a load
    S_DISC,  // discrepancy of iteration k
    S_UPD,   // locator and correction polynomial update of iteration k
    S_FIN    // reversal into the output register
  } state_e;

  state_e                state_q;
  state_e                state_d;
  logic   [     T_W-1:0] k_q;
  logic   [     T_W-1:0] t_q;
  logic   [   CTX_W-1:0] ctx_q;
  logic   [   LEN_W-1:0] len_q;
  elem_t  [ WIN_LEN-1:0] syn_win_q;
  elem_t  [NUM_COEF-1:0] lambda_q;
  elem_t  [   NUM_B-1:0] b_q;
  elem_t                 gamma_q;
  elem_t                 delta_q;
  logic                  out_valid_q;
  loc_t                  out_q;

  // ---------------------------------------------------------------------------------------
  // Multipliers. Bank A: Lambda_i times the syndrome window (S_DISC) or gamma (S_UPD).
  // Bank B: delta times B_(i-1), the coefficients of x B.
  // ---------------------------------------------------------------------------------------
  elem_t  [NUM_COEF-1:0] prod_a;
  elem_t  [NUM_COEF-1:0] prod_b;
  elem_t                 delta_d;
  logic                  last_iter;
  logic                  take_b;

  for (genvar i = 0; i < NUM_COEF; i++) begin : gen_mul
    elem_t op_a;
    elem_t op_b;
    assign op_a = (state_q == S_DISC) ? syn_win_q[WIN_BASE+i] : gamma_q;
    assign prod_a[i] = elem_t'(idn_gf_pkg::gf_mul(
        idn_gf_pkg::GF_BITS'(lambda_q[i]), idn_gf_pkg::GF_BITS'(op_a), M, POLY
    ));
    if (i == 0) begin : gen_b0
      assign op_b = '0;
    end else begin : gen_bi
      assign op_b = b_q[i-1];
    end
    assign prod_b[i] = elem_t'(idn_gf_pkg::gf_mul(
        idn_gf_pkg::GF_BITS'(delta_q), idn_gf_pkg::GF_BITS'(op_b), M, POLY
    ));
  end

  always_comb begin
    delta_d = '0;
    for (int unsigned i = 0; i < NUM_COEF; i++) begin
      delta_d = delta_d ^ prod_a[i];
    end
  end

  assign last_iter = (32'(k_q) + 1 >= 32'(t_q));
  assign take_b    = (delta_q != '0) && (32'(len_q) <= 32'(k_q));

  // ---------------------------------------------------------------------------------------
  // Reversal: sigma[k] = Lambda[L-k] = reversed Lambda shifted down by t_max - L.
  // ---------------------------------------------------------------------------------------
  elem_t [NUM_COEF-1:0] lambda_rev;
  elem_t [NUM_COEF-1:0] sigma;
  logic  [    SH_W-1:0] rev_shift;
  logic                 len_over;
  loc_t                 out_d;

  for (genvar i = 0; i < NUM_COEF; i++) begin : gen_rev
    assign lambda_rev[i] = lambda_q[T_MAX-i];
  end

  assign len_over  = (32'(len_q) > 32'(t_q)) || (32'(len_q) > T_MAX);
  assign rev_shift = len_over ? '0 : SH_W'(T_MAX - 32'(len_q));
  assign sigma     = lambda_rev >> (M * 32'(rev_shift));

  always_comb begin
    out_d        = '0;
    out_d.ctx    = ctx_q;
    out_d.t      = t_q;
    out_d.degree = len_q;
    out_d.fail   = len_over || (sigma[0] == '0);
    out_d.sigma  = sigma;
  end

  // ---------------------------------------------------------------------------------------
  // Control.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (load_i) begin
          state_d = S_DISC;
        end
      end
      S_DISC: begin
        state_d = S_UPD;
      end
      S_UPD: begin
        state_d = last_iter ? S_FIN : S_DISC;
      end
      S_FIN: begin
        if (!out_valid_q || out_ready_i) begin
          state_d = S_IDLE;
        end
      end
      default: begin
        state_d = S_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= S_IDLE;
      out_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == S_FIN && (!out_valid_q || out_ready_i)) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers.
  // ---------------------------------------------------------------------------------------
  // Syndrome window: entry c holds S(2k + 2 t_max - c); entries WIN_BASE.. are S(2k+1-i).
  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && load_i) begin
      for (int unsigned c = 0; c < WIN_LEN; c++) begin
        syn_win_q[c] <= (c < NUM_SYN) ? load_syn_i.syn[NUM_SYN-1-c] : '0;
      end
    end else if (state_q == S_UPD) begin
      syn_win_q <= {syn_win_q[WIN_LEN-3:0], elem_t'(0), elem_t'(0)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && load_i) begin
      lambda_q <= (NUM_COEF * M)'(1);
      b_q <= (NUM_B * M)'(1);
      gamma_q <= elem_t'(1);
      len_q <= '0;
      k_q <= '0;
      t_q <= (32'(load_syn_i.t) > T_MAX) ? T_W'(T_MAX) : load_syn_i.t;
      ctx_q <= load_syn_i.ctx;
    end else if (state_q == S_DISC) begin
      delta_q <= delta_d;
    end else if (state_q == S_UPD) begin
      for (int unsigned i = 0; i < NUM_COEF; i++) begin
        lambda_q[i] <= prod_a[i] ^ prod_b[i];
      end
      if (take_b) begin
        b_q <= {lambda_q[NUM_B-2:0], elem_t'(0)};
        len_q <= LEN_W'(2 * 32'(k_q) + 1 - 32'(len_q));
        gamma_q <= delta_q;
      end else begin
        b_q <= {b_q[NUM_B-3:0], elem_t'(0), elem_t'(0)};
      end
      k_q <= k_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_FIN && (!out_valid_q || out_ready_i)) begin
      out_q <= out_d;
    end
  end

  assign free_o      = (state_q == S_IDLE);
  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // Zero-syndrome sectors never reach a solver.
  logic unused_inputs;
  assign unused_inputs = load_syn_i.zero;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, selects and internal invariants
  assert_load_only_when_free :
  assert property (@(posedge clk_i) load_i |-> free_o);
  assert_out_valid_held_until_ready :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> out_valid_o);
  assert_out_payload_stable :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> $stable(out_o));
  assert_out_held_until_taken :
  assert property (@(posedge clk_i) (state_q == S_FIN && out_valid_q && !out_ready_i) |=> (state_q == S_FIN));
  assert_iterations_within_t :
  assert property (@(posedge clk_i) (state_q == S_UPD) |-> (32'(k_q) < T_MAX));
`endif

endmodule
