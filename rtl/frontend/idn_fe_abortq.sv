// idn_fe_abortq: holds the aborts of tags in flight until the die scheduler takes them.
// One pending bit per tag: an abort of a tag in flight (or accepted in the same cycle)
// sets it, a second abort of the tag while it waits is already covered; the bit clears
// when the scheduler takes the tag's abort or when the tag leaves the tag table, so there
// is nothing to overflow and a tag reused by a later command never receives an old abort.
// A round-robin pick among the pending tags (idn_rr_arb, the tag by an AND-OR encoder)
// loads an output register; an output whose tag leaves the tag table before the scheduler
// takes it is dropped.
// Latency: an abort is offered to the scheduler two cycles after it arrives (pending bit,
// output register). Handshakes: abort_i and accept_i are one-cycle events; valid/ready
// towards the scheduler, valid held with a stable tag until ready or until the tag leaves
// the tag table.
module idn_fe_abortq #(
    parameter  int unsigned NT    = 16,
    localparam int unsigned TAG_W = (NT <= 2) ? 1 : $clog2(NT)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Aborts by tag, acceptances and the tags in flight
    input  logic             abort_i,
    input  logic [TAG_W-1:0] abort_tag_i,
    input  logic             accept_i,
    input  logic [TAG_W-1:0] accept_tag_i,
    input  logic [   NT-1:0] busy_i,
    // Aborts to the die scheduler
    output logic             sched_valid_o,
    input  logic             sched_ready_i,
    output logic [TAG_W-1:0] sched_tag_o
);

  if (NT < 2 || NT != (1 << TAG_W)) begin : gen_nt_check
    $error("idn_fe_abortq: NT must be a power of two of at least 2");
  end

  logic [   NT-1:0] live;
  logic [   NT-1:0] set;
  logic [   NT-1:0] pend_q;
  logic [   NT-1:0] cand;
  logic [   NT-1:0] gnt;
  logic [TAG_W-1:0] gnt_tag;
  logic             pick_valid;
  logic             out_valid_q;
  logic [TAG_W-1:0] out_tag_q;
  logic [   NT-1:0] out_onehot_q;
  logic             out_live;
  logic             taken;
  logic             out_free;
  logic             load;
  logic [TAG_W-1:0] unused_gnt_idx;

  // A tag accepted in this cycle is in flight from the next one.
  for (genvar i = 0; i < NT; i++) begin : gen_tag
    assign live[i] = busy_i[i] || (accept_i && (accept_tag_i == TAG_W'(i)));
    assign set[i]  = abort_i && (abort_tag_i == TAG_W'(i)) && live[i];
  end

  assign out_live = out_valid_q && busy_i[out_tag_q];
  assign taken    = out_live && sched_ready_i;
  assign out_free = !out_valid_q || taken || !out_live;
  // The tag in the output register waits there, not among the candidates.
  assign cand     = pend_q & busy_i & ~(out_valid_q ? out_onehot_q : '0);
  assign load     = out_free && pick_valid;

  idn_rr_arb #(
      .N(NT)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cand),
      .ack_i  (load),
      .gnt_o  (gnt),
      .idx_o  (unused_gnt_idx),
      .valid_o(pick_valid)
  );

  // Tag of the one-hot pick.
  always_comb begin : proc_gnt_tag
    gnt_tag = '0;
    for (int unsigned i = 0; i < NT; i++) begin
      gnt_tag = gnt_tag | ({TAG_W{gnt[i]}} & TAG_W'(i));
    end
  end

  // Pending per tag: set by an abort of a tag in flight, cleared when the scheduler takes
  // the tag's abort or in any cycle the tag is not busy (the cycle of its next acceptance
  // among them, so an old abort never passes to the next command of the tag).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= set | (pend_q & busy_i & ~(taken ? out_onehot_q : '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_tag_q    <= gnt_tag;
      out_onehot_q <= gnt;
    end
  end

  assign sched_valid_o = out_live;
  assign sched_tag_o   = out_tag_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pick_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt));
  assert_pick_is_pending :
  assert property (@(posedge clk_i) load |-> ((gnt & ~cand) == '0));
  assert_output_is_pending :
  assert property (@(posedge clk_i) out_live |-> pend_q[out_tag_q]);
  assert_output_onehot_matches_tag :
  assert property (@(posedge clk_i) out_valid_q |-> (out_onehot_q == (NT'(1) << out_tag_q)));
  assert_sched_valid_held :
  assert property (@(posedge clk_i) (sched_valid_o && !sched_ready_i) |=> ($stable(
      sched_tag_o
  ) && (sched_valid_o || !busy_i[sched_tag_o])));
`endif

endmodule
