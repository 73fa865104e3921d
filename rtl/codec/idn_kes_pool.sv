// idn_kes_pool: key equation solver pool. An input register takes one syn_t per cycle and
// loads it into the lowest-numbered free idn_kes_ibm of CFG.num_solvers. Sectors with
// all-zero syndromes never come here: the codec sends them to release directly, so they
// never wait behind a sector in this pool. Every solver latches its own t, so t may change
// on every sector. The solvers' results merge round-robin into an output register and
// leave in any order, matched by ctx.
// Latency: 2 t + 5 cycles when a solver is free.
// Throughput: one sector per 2 t + 3 cycles per solver.
// Handshakes: valid/ready on syn and loc; an input waits in the register while all
// solvers are busy.
module idn_kes_pool #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type syn_t = logic,
    parameter type loc_t = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Syndromes from the lanes
    input  logic syn_valid_i,
    output logic syn_ready_o,
    input  syn_t syn_i,
    // Locators to the Chien search
    output logic loc_valid_o,
    input  logic loc_ready_i,
    output loc_t loc_o
);

  localparam int unsigned NSOL = CFG.num_solvers;
  localparam int unsigned SRC_W = idn_cfg_pkg::clog2_min1(NSOL);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_kes_pool: invalid configuration");
  end
  if ($bits(syn_t) <= 1 || $bits(loc_t) <= 1) begin : gen_type_check
    $error("idn_kes_pool: syn_t and loc_t must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Input register and dispatch.
  // ---------------------------------------------------------------------------------------
  logic            in_valid;
  logic            in_ready;
  syn_t            in_syn;
  logic [NSOL-1:0] sol_free;
  logic [NSOL-1:0] sol_pick;
  logic [NSOL-1:0] sol_load;

  idn_stream_reg #(
      .T(syn_t)
  ) u_in_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (syn_valid_i),
      .in_ready_o (syn_ready_o),
      .in_data_i  (syn_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_syn)
  );

  // Lowest-numbered free solver.
  assign sol_pick = sol_free & (~sol_free + 1'b1);

  assign sol_load = in_valid ? sol_pick : '0;
  assign in_ready = (sol_free != '0);

  // ---------------------------------------------------------------------------------------
  // Solvers.
  // ---------------------------------------------------------------------------------------
  logic [NSOL-1:0] src_valid;
  logic [NSOL-1:0] src_ready;
  loc_t            src_loc   [NSOL];

  for (genvar s = 0; s < NSOL; s++) begin : gen_sol
    idn_kes_ibm #(
        .CFG  (CFG),
        .syn_t(syn_t),
        .loc_t(loc_t)
    ) u_ibm (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .load_i     (sol_load[s]),
        .load_syn_i (in_syn),
        .free_o     (sol_free[s]),
        .out_valid_o(src_valid[s]),
        .out_ready_i(src_ready[s]),
        .out_o      (src_loc[s])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Output merge.
  // ---------------------------------------------------------------------------------------
  logic             arb_valid;
  logic             arb_ready;
  loc_t             arb_loc;
  logic [SRC_W-1:0] arb_idx;

  idn_stream_arb #(
      .T(loc_t),
      .N(NSOL)
  ) u_out_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (src_valid),
      .in_ready_o (src_ready),
      .in_data_i  (src_loc),
      .out_valid_o(arb_valid),
      .out_ready_i(arb_ready),
      .out_data_o (arb_loc),
      .out_idx_o  (arb_idx)
  );

  idn_stream_reg #(
      .T(loc_t)
  ) u_out_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (arb_valid),
      .in_ready_o (arb_ready),
      .in_data_i  (arb_loc),
      .out_valid_o(loc_valid_o),
      .out_ready_i(loc_ready_i),
      .out_data_o (loc_o)
  );

  logic unused_idx;
  assign unused_idx = ^arb_idx;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, selects and internal invariants
  assert_load_onehot :
  assert property (@(posedge clk_i) $onehot0(sol_load));
  assert_load_to_free_solver :
  assert property (@(posedge clk_i) (sol_load & ~sol_free) == '0);
  assert_no_zero_syndrome_sector :
  assert property (@(posedge clk_i) syn_valid_i |-> !syn_i.zero);
  assert_syn_valid_held_until_ready :
  assert property (@(posedge clk_i) (syn_valid_i && !syn_ready_o) |=> syn_valid_i);
  assert_syn_payload_stable :
  assert property (@(posedge clk_i) (syn_valid_i && !syn_ready_o) |=> $stable(syn_i));
  assert_loc_valid_held_until_ready :
  assert property (@(posedge clk_i) (loc_valid_o && !loc_ready_i) |=> loc_valid_o);
  assert_loc_payload_stable :
  assert property (@(posedge clk_i) (loc_valid_o && !loc_ready_i) |=> $stable(loc_o));
`endif

endmodule
