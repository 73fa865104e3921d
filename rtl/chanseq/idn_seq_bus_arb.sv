// idn_seq_bus_arb: bus arbiter of one channel. Grants the NAND bus to one die context for
// a whole bus phase, then keeps the grant with that die until its POP_CE_OFF is accepted,
// so the phy ops of a phase reach the adapter contiguously and in order. When the bus is
// free: short control phases (commands, status polls) first, round-robin, so that other
// dies start their array operations early; then the die that owns the data transfer in
// progress (a read's data out may be split into several phases) so that one die's page
// leaves before the next die's and the dies do not fall into step; then round-robin.
// Latency: zero (the grant is combinational when the bus is free).
// Handshakes: req_i level per die, held with a stable op until fire_i; data_i tells a
// data phase from a control phase; fire_i is the accepted op of the granted die; last_i
// marks that op as the end of the phase; flush_i (a channel flush) ends the phase in
// progress, whose ops the adapter drops. Inside its phase the owner may drop req_i
// between ops (a data out paces its sectors); the bus stays its own until the phase ends.
module idn_seq_bus_arb #(
    parameter  int unsigned N        = 4,
    localparam int unsigned IDX_BITS = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requests per die
    input  logic [       N-1:0] req_i,
    input  logic [       N-1:0] data_i,
    // Grant
    output logic [       N-1:0] gnt_o,
    output logic [IDX_BITS-1:0] idx_o,
    output logic                valid_o,
    // Accepted op of the granted die, and whether it ends the phase
    input  logic                fire_i,
    input  logic                last_i,
    // Channel flush: the phase in progress ends
    input  logic                flush_i
);

  if (N < 1) begin : gen_n_check
    $error("idn_seq_bus_arb: N must be at least 1");
  end

  logic                locked_q;
  logic [IDX_BITS-1:0] owner_q;
  logic [       N-1:0] rr_gnt;
  logic [IDX_BITS-1:0] rr_idx;
  logic                rr_valid;
  logic                phase_start;
  logic [       N-1:0] req_ctrl;
  logic [       N-1:0] req_eff;
  logic                data_owner_valid_q;
  logic [IDX_BITS-1:0] data_owner_q;

  // The pointer moves once per phase, when the first op of a phase is accepted.
  assign phase_start = !locked_q && rr_valid && fire_i;

  idn_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_eff),
      .ack_i  (phase_start),
      .gnt_o  (rr_gnt),
      .idx_o  (rr_idx),
      .valid_o(rr_valid)
  );

  assign req_ctrl = req_i & ~data_i;

  always_comb begin
    if (req_ctrl != '0) begin
      req_eff = req_ctrl;
    end else if (data_owner_valid_q && req_i[data_owner_q]) begin
      req_eff = N'(1) << data_owner_q;
    end else begin
      req_eff = req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_owner_valid_q <= 1'b0;
      data_owner_q       <= '0;
    end else if (phase_start && data_i[rr_idx]) begin
      data_owner_valid_q <= 1'b1;
      data_owner_q       <= rr_idx;
    end
  end

  assign idx_o   = locked_q ? owner_q : rr_idx;
  assign gnt_o   = locked_q ? (N'(1) << owner_q) : rr_gnt;
  assign valid_o = locked_q ? req_i[owner_q] : rr_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      owner_q  <= '0;
    end else if (flush_i) begin
      locked_q <= 1'b0;
    end else if (fire_i) begin
      locked_q <= !last_i;
      owner_q  <= idx_o;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_o));
  assert_fire_needs_grant :
  assert property (@(posedge clk_i) fire_i |-> valid_o);
  assert_locked_grant_is_owner :
  assert property (@(posedge clk_i) locked_q |-> (gnt_o == (N'(1) << owner_q)));
`endif

endmodule
