// idn_fe_drr: deficit round-robin over the four submission rings at the hand-over of
// descriptors to validation, counted in descriptors. A round gives every ring with
// descriptors on the way (backlog_i) its weight (0 counts as 1) on top of what it has left,
// capped at twice the weight; a round ends when no ready ring has allowance left. Within a
// round the turn visits the ready rings with allowance in ring order; a turn hands over up
// to burst_i consecutive descriptors of its ring (0 counts as 1) and ends early when the
// allowance is used or the ring is not ready; a turn that ends the round passes the turn on,
// so no ring takes two turns in a row while another ring is a candidate. Each descriptor
// takes one off the allowance, so no ring ever overdraws it and each ring's share of a
// round is its weight. A ring without backlog drops what it has left, so an idle ring
// saves no credit. hold_i keeps the turn's grant low for a cycle without ending the turn
// (a regulator charge on its way).
// Latency: grant_o is combinational from ready_i, hold_i and the registered turn and
// allowances; a new round takes one cycle without a grant. Handshake: issue_i only with
// grant_o.
module idn_fe_drr #(
    parameter  int unsigned NR       = 4,
    localparam int unsigned RING_W   = (NR <= 2) ? 1 : $clog2(NR),
    localparam int unsigned WEIGHT_W = 8,
    localparam int unsigned BURST_W  = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Rings
    input  logic [    NR-1:0]               ready_i,
    input  logic [    NR-1:0]               hold_i,
    input  logic [    NR-1:0]               backlog_i,
    input  logic [    NR-1:0][WEIGHT_W-1:0] weight_i,
    input  logic [    NR-1:0][ BURST_W-1:0] burst_i,
    // Turn
    output logic [RING_W-1:0]               turn_o,
    output logic                            grant_o,
    input  logic                            issue_i
);

  // Allowance: from 0 to twice the largest weight, and the weight added before the cap.
  localparam int unsigned ALW_W = WEIGHT_W + 2;

  if (NR != (1 << RING_W)) begin : gen_ring_check
    $error("idn_fe_drr: the turn wraps over a power-of-two number of rings");
  end

  logic [ RING_W-1:0]            turn_q;
  logic [ RING_W-1:0]            next_turn;
  logic [BURST_W-1:0]            count_q;
  logic [BURST_W-1:0]            count_d;
  logic [     NR-1:0][ALW_W-1:0] allow_q;
  logic [     NR-1:0][ALW_W-1:0] allow_d;
  logic [     NR-1:0]            cand;
  logic [     NR-1:0]            cand_after;
  logic                          new_round;
  logic                          burst_end;
  logic                          allow_end;
  logic                          turn_end;
  logic                          turn_move;
  logic                          turn_skip;

  // A weight or burst of 0 counts as 1.
  function automatic logic [ALW_W-1:0] weight_of(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? ALW_W'(1) : ALW_W'(weight);
  endfunction

  function automatic logic [BURST_W-1:0] burst_of(input logic [BURST_W-1:0] burst);
    return (burst == '0) ? BURST_W'(1) : burst;
  endfunction

  // Candidates: ready rings with allowance. A round starts when there is none but a ring is
  // ready; the turn then moves in the cycle after the weights are added.
  always_comb begin : proc_cand
    for (int unsigned r = 0; r < NR; r++) begin
      cand[r] = ready_i[r] && (allow_q[r] != '0);
    end
  end

  assign new_round = (cand == '0) && (ready_i != '0);
  assign grant_o   = cand[turn_q] && !hold_i[turn_q];

  // End of a turn: its burst or its allowance used by this issue, or its ring no longer a
  // candidate (while another is). A turn that ends on its burst may come back to its ring
  // when no other ring is a candidate.
  assign burst_end = issue_i && (count_q + BURST_W'(1) >= burst_of(burst_i[turn_q]));
  assign allow_end = issue_i && (allow_q[turn_q] == ALW_W'(1));

  always_comb begin : proc_cand_after
    cand_after = cand;
    if (allow_end) begin
      cand_after[turn_q] = 1'b0;
    end
  end

  // The next candidate after the current ring (the current one last).
  always_comb begin : proc_next_turn
    next_turn = turn_q;
    for (int unsigned k = NR; k >= 1; k--) begin
      if (cand_after[RING_W'(turn_q+RING_W'(k))]) begin
        next_turn = RING_W'(turn_q + RING_W'(k));
      end
    end
  end

  // A turn that ends with no other candidate left (the round ends) passes the turn to the
  // next ring, so the next round does not start with the ring just served.
  assign turn_end  = burst_end || allow_end;
  assign turn_move = (turn_end || !cand[turn_q]) && (cand_after != '0);
  assign turn_skip = turn_end && (cand_after == '0);

  always_comb begin : proc_count
    count_d = count_q;
    if (turn_move || turn_end) begin
      count_d = '0;
    end else if (issue_i) begin
      count_d = count_q + BURST_W'(1);
    end
  end

  // Allowances: an issue takes one off the turn's ring; a ring without backlog drops its
  // rest; a new round adds each weight to the rings with backlog, capped at twice it.
  always_comb begin : proc_allow
    for (int unsigned r = 0; r < NR; r++) begin
      logic [ALW_W-1:0] cap;
      logic [ALW_W-1:0] sum;
      cap        = weight_of(weight_i[r]) << 1;
      sum        = allow_q[r] + weight_of(weight_i[r]);
      allow_d[r] = allow_q[r];
      if (issue_i && (turn_q == RING_W'(r))) begin
        allow_d[r] = allow_q[r] - ALW_W'(1);
      end
      if (!backlog_i[r]) begin
        allow_d[r] = '0;
      end else if (new_round) begin
        allow_d[r] = (sum > cap) ? cap : sum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q  <= '0;
      count_q <= '0;
      allow_q <= '0;
    end else begin
      allow_q <= allow_d;
      count_q <= count_d;
      if (turn_move) begin
        turn_q <= next_turn;
      end else if (turn_skip) begin
        turn_q <= turn_q + RING_W'(1);
      end
    end
  end

  assign turn_o = turn_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_issue_with_grant :
  assert property (@(posedge clk_i) issue_i |-> grant_o);
  assert_issue_never_overdraws :
  assert property (@(posedge clk_i) issue_i |-> (allow_q[turn_q] != '0));
  assert_issue_by_a_candidate :
  assert property (@(posedge clk_i) issue_i |-> (cand[turn_q] && ready_i[turn_q]));
  assert_no_grant_in_new_round :
  assert property (@(posedge clk_i) new_round |-> !grant_o);
  assert_no_grant_on_hold :
  assert property (@(posedge clk_i) hold_i[turn_q] |-> !grant_o);
`endif

endmodule
