// idn_fe_drr: deficit round-robin turn over the four submission rings, counted in
// descriptors. The ring that takes the turn adds its quantum to its allowance (capped at
// twice the quantum): its weight (0 counts as 1) times a scale, the largest power of two
// that keeps the quantum of the heaviest ready ring within MAX_CNT, so that ring's turn
// fills one issue of MAX_CNT and the quanta keep the ratios of the weights. While the
// allowance is positive and the ring is ready, grant_o is high and allow_o (the allowance,
// at most MAX_CNT) bounds one issue, so an issue never overdraws the allowance. The turn
// passes once the allowance is used up or the ring is not ready, to the next ready ring
// (back to the same one when it is the only one), and only in a cycle with advance_i (the
// requester could issue at once) and go_i of that ring (it could issue at once), so the
// next ring is chosen among the rings ready by then. A ring that takes the turn again
// because it was the only one ready, after issuing in its turn, owes that turn: its next
// turn taken over another ring adds nothing, so service while alone is repaid once other
// rings have work. A ring that leaves its turn with nothing on the way (backlog_i low)
// drops its allowance and its debt, so an idle ring saves neither.
// Latency: grant_o and allow_o are combinational from ready_i and registered state; the
// turn passes the cycle after its last issue at the earliest.
// Handshake: issue_i only with grant_o, issue_cnt_i <= allow_o.
module idn_fe_drr #(
    parameter  int unsigned NR       = 4,
    parameter  int unsigned MAX_CNT  = 4,
    localparam int unsigned RING_W   = (NR <= 2) ? 1 : $clog2(NR),
    localparam int unsigned CNT_W    = $clog2(MAX_CNT + 1),
    localparam int unsigned WEIGHT_W = 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Rings
    input  logic [    NR-1:0]               ready_i,
    input  logic [    NR-1:0]               backlog_i,
    input  logic [    NR-1:0][WEIGHT_W-1:0] weight_i,
    input  logic [    NR-1:0]               go_i,
    // Turn
    output logic [RING_W-1:0]               turn_o,
    output logic                            grant_o,
    output logic [ CNT_W-1:0]               allow_o,
    input  logic                            advance_i,
    input  logic                            issue_i,
    input  logic [ CNT_W-1:0]               issue_cnt_i
);

  // Scale of the quantum: a power of two up to MAX_CNT, kept as its exponent.
  localparam int unsigned SCALE_MAX_LOG2 = $clog2(MAX_CNT + 1) - 1;
  localparam int unsigned SCALE_W = (SCALE_MAX_LOG2 < 1) ? 1 : $clog2(SCALE_MAX_LOG2 + 1);
  // Allowance: from 0 to twice the largest quantum, signed for the update arithmetic. A
  // quantum above WEIGHT_W bits only exists with a scale of 1, so one extra bit for the
  // cap and one for the sign cover it.
  localparam int unsigned DEF_W = WEIGHT_W + 3;

  if (NR != (1 << RING_W)) begin : gen_ring_check
    $error("idn_fe_drr: the turn wraps over a power-of-two number of rings");
  end
  if (MAX_CNT < 1 || MAX_CNT >= (1 << WEIGHT_W)) begin : gen_cnt_check
    $error("idn_fe_drr: MAX_CNT must be at least 1 and below the weight range");
  end

  logic        [  RING_W-1:0] turn_q;
  logic        [  RING_W-1:0] next_turn;
  logic signed [   DEF_W-1:0] deficit_q  [NR];
  logic signed [   DEF_W-1:0] deficit_d  [NR];
  logic signed [   DEF_W-1:0] allowance;
  logic        [WEIGHT_W-1:0] weight_max;
  logic        [ SCALE_W-1:0] scale_log2;
  logic                       turn_end;
  logic                       any_ready;
  logic                       retake;
  logic                       served_q;
  logic        [      NR-1:0] owed_q;
  logic        [      NR-1:0] owed_d;

  // A weight of 0 counts as 1.
  function automatic logic [WEIGHT_W-1:0] weight_of(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? WEIGHT_W'(1) : weight;
  endfunction

  function automatic logic signed [DEF_W-1:0] quantum_of(input logic [WEIGHT_W-1:0] weight,
                                                         input logic [SCALE_W-1:0] scale);
    return $signed(DEF_W'(weight_of(weight)) << scale);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Quantum scale from the weights of the rings ready now (a registered scale would lag
  // the ready rings by a cycle and scale the quantum of a ring that has just become ready
  // by the weights of the rings before it).
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_weight_max
    weight_max = '0;
    for (int unsigned r = 0; r < NR; r++) begin
      if (ready_i[r] && (weight_of(weight_i[r]) > weight_max)) begin
        weight_max = weight_of(weight_i[r]);
      end
    end
  end

  always_comb begin : proc_scale
    scale_log2 = '0;
    for (int unsigned k = 1; k <= SCALE_MAX_LOG2; k++) begin
      if ((32'(weight_max) << k) <= MAX_CNT) begin
        scale_log2 = SCALE_W'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Turn and grant
  // ---------------------------------------------------------------------------------------
  // The next ready ring after the current one (the current one last).
  always_comb begin : proc_next_turn
    next_turn = turn_q;
    for (int unsigned k = NR; k >= 1; k--) begin
      if (ready_i[RING_W'(turn_q+RING_W'(k))]) begin
        next_turn = RING_W'(turn_q + RING_W'(k));
      end
    end
  end

  assign any_ready = (ready_i != '0);
  assign allowance = deficit_q[turn_q];
  assign grant_o = ready_i[turn_q] && (allowance > 0);
  assign turn_end  = advance_i && any_ready && (!ready_i[turn_q] || (allowance <= 0)) &&
                     go_i[next_turn];
  // The ring in turn takes it again because no other ring is ready, after it issued.
  assign retake = turn_end && (next_turn == turn_q) && served_q;

  always_comb begin : proc_allow
    allow_o = CNT_W'(MAX_CNT);
    if (allowance <= 0) begin
      allow_o = '0;
    end else if (allowance < $signed(DEF_W'(MAX_CNT))) begin
      allow_o = CNT_W'(allowance);
    end
  end

  // Allowances: the issue comes off the ring in its turn; a ring that leaves its turn with
  // nothing on the way drops what is left and what it owes; the ring that takes the turn
  // adds its quantum, except a ring that owes a turn and takes it over another ring.
  always_comb begin : proc_deficit
    for (int unsigned r = 0; r < NR; r++) begin
      logic signed [DEF_W-1:0] quantum;
      quantum      = quantum_of(weight_i[r], scale_log2);
      deficit_d[r] = deficit_q[r];
      owed_d[r]    = owed_q[r];
      if (issue_i && (turn_q == RING_W'(r))) begin
        deficit_d[r] = deficit_d[r] - $signed(DEF_W'(issue_cnt_i));
      end
      if (turn_end && (turn_q == RING_W'(r)) && !backlog_i[r]) begin
        owed_d[r] = 1'b0;
        if (deficit_d[r] > 0) begin
          deficit_d[r] = '0;
        end
      end
      if (turn_end && (next_turn == RING_W'(r))) begin
        if (retake) begin
          owed_d[r] = 1'b1;
        end
        if (owed_q[r] && !retake) begin
          owed_d[r] = 1'b0;
        end else begin
          deficit_d[r] = deficit_d[r] + quantum;
        end
        if (deficit_d[r] > (quantum <<< 1)) begin
          deficit_d[r] = quantum <<< 1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q   <= '0;
      served_q <= 1'b0;
      owed_q   <= '0;
      for (int unsigned r = 0; r < NR; r++) begin
        deficit_q[r] <= '0;
      end
    end else begin
      deficit_q <= deficit_d;
      owed_q    <= owed_d;
      if (turn_end) begin
        turn_q   <= next_turn;
        served_q <= 1'b0;
      end else if (issue_i) begin
        served_q <= 1'b1;
      end
    end
  end

  assign turn_o = turn_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes and allowance bounds
  assert_issue_with_grant :
  assert property (@(posedge clk_i) issue_i |-> grant_o);
  assert_issue_count_nonzero :
  assert property (@(posedge clk_i) issue_i |-> (issue_cnt_i != '0));
  assert_issue_within_allow :
  assert property (@(posedge clk_i) issue_i |-> (issue_cnt_i <= allow_o));
  assert_no_turn_change_at_issue :
  assert property (@(posedge clk_i) issue_i |-> !turn_end);
  assert_allowance_never_negative :
  assert property (@(posedge clk_i) allowance >= 0);
  assert_turn_passes_to_a_ring_that_can_go :
  assert property (@(posedge clk_i) turn_end |-> go_i[next_turn]);
`endif

endmodule
