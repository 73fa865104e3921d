// idn_fe_drr: deficit round-robin turn over the four submission rings, counted in
// descriptors. The ring that takes the turn adds its weight (0 counts as 1) to its
// allowance, capped at twice the weight; while the allowance is positive and the ring is
// ready, grant_o is high and each issue takes its descriptor count off the allowance (an
// issue may overdraw it by less than MAX_CNT, repaid in later turns). The turn passes to
// the next ready ring when the allowance is used up or the ring is not ready. A ring that
// leaves its turn with allowance left keeps it only while backlog_i says it still has
// descriptors on the way; otherwise the rest is dropped, so an idle ring saves no credit.
// With no ring ready the turn and the allowances hold.
// Latency: grant_o is combinational from ready_i and the registered turn; the turn changes
// in the cycle the last issue of the turn is made. Handshake: issue_i only with grant_o.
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
    // Turn
    output logic [RING_W-1:0]               turn_o,
    output logic                            grant_o,
    input  logic                            issue_i,
    input  logic [ CNT_W-1:0]               issue_cnt_i
);

  // Allowance: from -(MAX_CNT - 1) to twice the largest weight, signed.
  localparam int unsigned DEF_W = WEIGHT_W + 3;

  if (NR != (1 << RING_W)) begin : gen_ring_check
    $error("idn_fe_drr: the turn wraps over a power-of-two number of rings");
  end
  if (MAX_CNT < 1) begin : gen_cnt_check
    $error("idn_fe_drr: MAX_CNT must be at least 1");
  end

  logic        [RING_W-1:0] turn_q;
  logic        [RING_W-1:0] next_turn;
  logic signed [ DEF_W-1:0] deficit_q [NR];
  logic signed [ DEF_W-1:0] deficit_d [NR];
  logic signed [ DEF_W-1:0] allowance;
  logic                     turn_end;
  logic                     any_ready;

  // A weight of 0 counts as 1.
  function automatic logic signed [DEF_W-1:0] weight_of(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEF_W'(1) : DEF_W'(weight);
  endfunction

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
  assign turn_end  = any_ready && (!ready_i[turn_q] || (allowance <= 0) ||
                     (issue_i && (allowance <= $signed(
      DEF_W'(issue_cnt_i)
  ))));

  // Allowances: the issue comes off the ring in its turn; a ring that leaves its turn with
  // nothing on the way drops what is left; the ring that takes the turn adds its weight.
  always_comb begin : proc_deficit
    for (int unsigned r = 0; r < NR; r++) begin
      logic signed [DEF_W-1:0] cap;
      cap          = weight_of(weight_i[r]) <<< 1;
      deficit_d[r] = deficit_q[r];
      if (issue_i && (turn_q == RING_W'(r))) begin
        deficit_d[r] = deficit_d[r] - $signed(DEF_W'(issue_cnt_i));
      end
      if (turn_end && (turn_q == RING_W'(r)) && !backlog_i[r] && (deficit_d[r] > 0)) begin
        deficit_d[r] = '0;
      end
      if (turn_end && (next_turn == RING_W'(r))) begin
        deficit_d[r] = deficit_d[r] + weight_of(weight_i[r]);
        if (deficit_d[r] > cap) begin
          deficit_d[r] = cap;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      for (int unsigned r = 0; r < NR; r++) begin
        deficit_q[r] <= '0;
      end
    end else begin
      deficit_q <= deficit_d;
      if (turn_end) begin
        turn_q <= next_turn;
      end
    end
  end

  assign turn_o = turn_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_issue_with_grant :
  assert property (@(posedge clk_i) issue_i |-> grant_o);
  assert_issue_count_nonzero :
  assert property (@(posedge clk_i) issue_i |-> (issue_cnt_i != '0));
  assert_overdraw_below_max_count :
  assert property (@(posedge clk_i) allowance > -$signed(DEF_W'(MAX_CNT)));
`endif

endmodule
