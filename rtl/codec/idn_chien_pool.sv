// idn_chien_pool: Chien search pool. A locator of degree 0 or marked failed takes no search
// time: its done entry (count 0, fail as given) goes straight into a short bypass FIFO, so
// it never waits behind a locator that waits for an engine. Any other locator enters an
// input register and goes to the lowest-numbered idle engine (no search running, staging
// register empty); only when no engine is idle is it staged behind a running search, in
// the lowest-numbered engine whose staging register is free. The engines' streams and the
// bypass merge round-robin into an output register. Each engine emits a context's group
// entries and then its done entry before the next context, so at most chien_engines
// contexts are open in the merged stream.
// Latency: bypass 3 cycles; search: first group entry 5 cycles after the locator reaches
// an idle engine, done entry 5 + N/P cycles (plus one when the last group has roots).
// Handshakes: valid/ready on loc and out.
module idn_chien_pool #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   loc_t       = logic,
    parameter type                   chien_out_t = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Locators from the solver pool
    input  logic       loc_valid_i,
    output logic       loc_ready_o,
    input  loc_t       loc_i,
    // Positions and done entries to the correction unit
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output chien_out_t out_o
);

  localparam int unsigned NENG = CFG.chien_engines;
  localparam int unsigned NSRC = NENG + 1;  // engines, then the bypass
  localparam int unsigned BYP_SRC = NENG;
  localparam int unsigned BYP_DEP = 2;
  localparam int unsigned SRC_W = idn_cfg_pkg::clog2_min1(NSRC);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_chien_pool: invalid configuration");
  end
  if ($bits(loc_t) <= 1 || $bits(chien_out_t) <= 1) begin : gen_type_check
    $error("idn_chien_pool: loc_t and chien_out_t must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Bypass split, input register and dispatch.
  // ---------------------------------------------------------------------------------------
  logic                               loc_skip;
  logic                               reg_in_valid;
  logic                               reg_in_ready;
  logic                               in_valid;
  logic                               in_ready;
  loc_t                               in_loc;
  logic       [             NENG-1:0] eng_free;
  logic       [             NENG-1:0] eng_idle;
  logic       [             NENG-1:0] eng_cand;
  logic       [             NENG-1:0] eng_pick;
  logic       [             NENG-1:0] eng_load;
  logic                               byp_push;
  logic                               byp_in_ready;
  chien_out_t                         byp_out;
  logic       [$clog2(BYP_DEP+1)-1:0] byp_count;

  // Degree 0 (no errors) or failed in the solver: nothing to search.
  assign loc_skip     = loc_i.fail || (loc_i.degree == '0);
  assign byp_push     = loc_valid_i && loc_skip && byp_in_ready;
  assign reg_in_valid = loc_valid_i && !loc_skip;
  assign loc_ready_o  = loc_skip ? byp_in_ready : reg_in_ready;

  idn_stream_reg #(
      .T(loc_t)
  ) u_in_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (reg_in_valid),
      .in_ready_o (reg_in_ready),
      .in_data_i  (loc_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_loc)
  );

  // An idle engine first, else one that can stage the locator behind its search.
  assign eng_cand = (eng_idle != '0) ? eng_idle : eng_free;
  assign eng_pick = eng_cand & (~eng_cand + 1'b1);
  assign eng_load = in_valid ? eng_pick : '0;
  assign in_ready = (eng_free != '0);

  always_comb begin
    byp_out       = '0;
    byp_out.ctx   = loc_i.ctx;
    byp_out.done  = 1'b1;
    byp_out.fail  = loc_i.fail;
    byp_out.count = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Engines and the bypass FIFO.
  // ---------------------------------------------------------------------------------------
  logic       [NSRC-1:0] src_valid;
  logic       [NSRC-1:0] src_ready;
  chien_out_t            src_out   [NSRC];

  for (genvar e = 0; e < NENG; e++) begin : gen_eng
    idn_chien #(
        .CFG        (CFG),
        .loc_t      (loc_t),
        .chien_out_t(chien_out_t)
    ) u_engine (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .load_i     (eng_load[e]),
        .load_loc_i (in_loc),
        .free_o     (eng_free[e]),
        .idle_o     (eng_idle[e]),
        .out_valid_o(src_valid[e]),
        .out_ready_i(src_ready[e]),
        .out_o      (src_out[e])
    );
  end

  idn_fifo_sync #(
      .T    (chien_out_t),
      .DEPTH(BYP_DEP)
  ) u_byp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (byp_push),
      .in_ready_o (byp_in_ready),
      .in_data_i  (byp_out),
      .out_valid_o(src_valid[BYP_SRC]),
      .out_ready_i(src_ready[BYP_SRC]),
      .out_data_o (src_out[BYP_SRC]),
      .count_o    (byp_count)
  );

  // ---------------------------------------------------------------------------------------
  // Output merge.
  // ---------------------------------------------------------------------------------------
  logic                   arb_valid;
  logic                   arb_ready;
  chien_out_t             arb_out;
  logic       [SRC_W-1:0] arb_idx;

  idn_stream_arb #(
      .T(chien_out_t),
      .N(NSRC)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (src_valid),
      .in_ready_o (src_ready),
      .in_data_i  (src_out),
      .out_valid_o(arb_valid),
      .out_ready_i(arb_ready),
      .out_data_o (arb_out),
      .out_idx_o  (arb_idx)
  );

  idn_stream_reg #(
      .T(chien_out_t)
  ) u_out_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (arb_valid),
      .in_ready_o (arb_ready),
      .in_data_i  (arb_out),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  logic unused_idx;
  assign unused_idx = ^{arb_idx, byp_count};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, selects and internal invariants
  assert_load_onehot :
  assert property (@(posedge clk_i) $onehot0(eng_load));
  assert_load_to_free_engine :
  assert property (@(posedge clk_i) (eng_load & ~eng_free) == '0);
  assert_idle_engine_first :
  assert property (@(posedge clk_i) ((eng_load != '0) && (eng_idle != '0)) |-> ((eng_load & eng_idle) != '0));
  assert_searched_locator_not_skipped :
  assert property (@(posedge clk_i) in_valid |-> !(in_loc.fail || (in_loc.degree == '0)));
  assert_loc_valid_held_until_ready :
  assert property (@(posedge clk_i) (loc_valid_i && !loc_ready_o) |=> loc_valid_i);
  assert_out_valid_held_until_ready :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> out_valid_o);
  assert_loc_payload_stable :
  assert property (@(posedge clk_i) (loc_valid_i && !loc_ready_o) |=> $stable(loc_i));
  assert_out_payload_stable :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> $stable(out_o));
`endif

endmodule
