// idn_rr_arb: round-robin arbiter over N requesters. The grant is combinational from
// req_i and the priority pointer; the pointer moves past the granted requester when ack_i
// says the grant was used. A grant that was not acknowledged is held while its request
// stays high, so a requester keeps its grant until it is served and the granted payload
// cannot change under a stalled consumer. Latency: zero. Handshake: req_i level, gnt_o
// one-hot, ack_i per cycle.
module idn_rr_arb #(
    parameter  int unsigned N        = 2,
    localparam int unsigned IDX_BITS = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                ack_i,
    output logic [       N-1:0] gnt_o,
    output logic [IDX_BITS-1:0] idx_o,
    output logic                valid_o
);

  if (N < 1) begin : gen_n_check
    $error("idn_rr_arb: N must be at least 1");
  end

  // Priority mask: requesters at or above the pointer win first.
  logic [       N-1:0] mask_q;
  logic [       N-1:0] req_masked;
  logic [       N-1:0] gnt_masked;
  logic [       N-1:0] gnt_unmasked;
  logic [IDX_BITS-1:0] idx;

  assign req_masked   = req_i & mask_q;

  // Lowest set bit of each request vector.
  assign gnt_masked   = req_masked & (~req_masked + 1'b1);
  assign gnt_unmasked = req_i & (~req_i + 1'b1);
  assign valid_o      = (req_i != '0);

  // Grant held over a cycle in which it was not acknowledged.
  logic [N-1:0] held_gnt_q;
  logic         hold_q;
  logic         hold_valid;

  assign hold_valid = hold_q && ((req_i & held_gnt_q) != '0);
  assign gnt_o      = hold_valid ? held_gnt_q : (req_masked != '0) ? gnt_masked : gnt_unmasked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      held_gnt_q <= '0;
    end else begin
      hold_q     <= valid_o && !ack_i;
      held_gnt_q <= gnt_o;
    end
  end

  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        idx = IDX_BITS'(i);
      end
    end
  end
  assign idx_o = idx;

  // After a grant to i, requesters above i get priority.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (ack_i && valid_o) begin
      mask_q <= ~(((gnt_o - 1'b1) | gnt_o));
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_o));
  assert_gnt_subset :
  assert property (@(posedge clk_i) (gnt_o & ~req_i) == '0);
  assert_gnt_when_req :
  assert property (@(posedge clk_i) (req_i != '0) |-> (gnt_o != '0));
  assert_gnt_held_until_ack :
  assert property (@(posedge clk_i) (valid_o && !ack_i) ##1 ((req_i & $past(
      gnt_o
  )) != '0) |-> (gnt_o == $past(
      gnt_o
  )));
`endif

endmodule
