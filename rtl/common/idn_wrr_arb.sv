// idn_wrr_arb: weighted round-robin arbiter over N requesters. A requester that wins keeps
// the grant for up to weights_i[idx] consecutive acknowledged grants (a weight of 0 counts
// as 1) while it keeps requesting; then the priority moves past it, as in idn_rr_arb.
// A requester that drops its request loses the grant at once, and its burst count restarts
// the next time it wins. A grant that was not acknowledged is held while its request stays
// high, so the granted payload cannot change under a stalled consumer.
// Latency: zero (grant combinational from req_i and the registered priority state).
// Handshake: req_i level, gnt_o one-hot, ack_i says the grant of this cycle was used.
module idn_wrr_arb #(
    parameter  int unsigned N           = 2,
    parameter  int unsigned WEIGHT_BITS = 4,
    localparam int unsigned IDX_BITS    = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Requests and weights
    input  logic [          N-1:0] req_i,
    input  logic [WEIGHT_BITS-1:0] weights_i[N],
    // Grant
    input  logic                   ack_i,
    output logic [          N-1:0] gnt_o,
    output logic [   IDX_BITS-1:0] idx_o,
    output logic                   valid_o
);

  if (N < 1) begin : gen_n_check
    $error("idn_wrr_arb: N must be at least 1");
  end
  if (WEIGHT_BITS < 1) begin : gen_weight_check
    $error("idn_wrr_arb: WEIGHT_BITS must be at least 1");
  end

  // Priority mask: requesters at or above the lowest set bit win first. During a burst the
  // mask starts at the burst owner, so a new request below the owner cannot preempt it.
  logic [          N-1:0] mask_q;
  logic [          N-1:0] mask_d;
  logic [          N-1:0] req_masked;
  logic [          N-1:0] gnt_masked;
  logic [          N-1:0] gnt_unmasked;
  logic [   IDX_BITS-1:0] idx;
  logic [   IDX_BITS-1:0] owner_q;
  logic [WEIGHT_BITS-1:0] burst_q;
  logic [WEIGHT_BITS-1:0] burst_d;
  logic [WEIGHT_BITS-1:0] burst_cur;
  logic [WEIGHT_BITS-1:0] weight_cur;
  logic                   burst_end;
  logic                   grant_used;
  // Grant held over a cycle in which it was not acknowledged, so that a stalled consumer
  // sees a stable grant.
  logic [          N-1:0] held_gnt_q;
  logic                   hold_q;
  logic                   hold_valid;

  assign req_masked   = req_i & mask_q;
  assign gnt_masked   = req_masked & (~req_masked + 1'b1);
  assign gnt_unmasked = req_i & (~req_i + 1'b1);
  assign hold_valid   = hold_q && ((req_i & held_gnt_q) != '0);
  assign gnt_o        = hold_valid ? held_gnt_q : (req_masked != '0) ? gnt_masked : gnt_unmasked;
  assign valid_o      = (req_i != '0);
  assign grant_used   = ack_i && valid_o;

  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        idx = IDX_BITS'(i);
      end
    end
  end
  assign idx_o = idx;

  // Grants already given in the current burst: zero when the winner is not the owner.
  assign weight_cur = weights_i[idx];
  assign burst_cur = (idx == owner_q) ? burst_q : '0;
  assign burst_end = ({1'b0, burst_cur} + 1'b1) >= {1'b0, weight_cur};

  // The burst owner that stops requesting ends its burst at once: the priority moves past
  // it, so its next win starts a new burst and no other requester waits on it.
  logic [N-1:0] owner_onehot;
  logic         owner_dropped;

  assign owner_onehot  = N'(1) << owner_q;
  assign owner_dropped = (burst_q != '0) && !req_i[owner_q];

  always_comb begin
    mask_d  = mask_q;
    burst_d = burst_q;
    if (!grant_used && owner_dropped) begin
      mask_d  = ~((owner_onehot - 1'b1) | owner_onehot);
      burst_d = '0;
    end else if (grant_used) begin
      if (burst_end) begin
        mask_d  = ~((gnt_o - 1'b1) | gnt_o);
        burst_d = '0;
      end else begin
        mask_d  = ~(gnt_o - 1'b1);
        burst_d = burst_cur + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      held_gnt_q <= '0;
    end else begin
      hold_q     <= valid_o && !ack_i;
      held_gnt_q <= gnt_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q  <= '1;
      burst_q <= '0;
      owner_q <= '0;
    end else if (grant_used) begin
      mask_q  <= mask_d;
      burst_q <= burst_d;
      owner_q <= idx;
    end else if (owner_dropped) begin
      mask_q  <= mask_d;
      burst_q <= burst_d;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_o));
  assert_gnt_only_to_requester :
  assert property (@(posedge clk_i) (gnt_o & ~req_i) == '0);
  assert_gnt_when_requested :
  assert property (@(posedge clk_i) (req_i != '0) |-> $onehot(gnt_o));
  assert_burst_below_weight :
  assert property (@(posedge clk_i)
    (burst_q == '0) || (burst_q < weights_i[owner_q]) || !req_i[owner_q]);
`endif

endmodule
