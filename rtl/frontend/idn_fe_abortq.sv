// idn_fe_abortq: holds the aborts of tags in flight until the die scheduler takes them.
// An abort of a busy tag that has none waiting enters a FIFO of one entry per tag (a
// second abort of the same tag while the first waits is already covered and is not
// queued). The pending bit of a tag clears when the scheduler takes its abort or when the
// tag leaves the tag table; an entry whose tag is no longer pending is dropped at the
// FIFO output, so a tag reused by a later command never receives the old abort.
// Latency: an abort is offered to the scheduler one cycle after it enters (FIFO
// register). Handshakes: abort_i is a one-cycle event; valid/ready towards the scheduler,
// valid held with a stable tag until ready.
module idn_fe_abortq #(
    parameter  int unsigned NT    = 16,
    localparam int unsigned TAG_W = (NT <= 2) ? 1 : $clog2(NT)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Aborts by tag and the tags in flight
    input  logic             abort_i,
    input  logic [TAG_W-1:0] abort_tag_i,
    input  logic [   NT-1:0] busy_i,
    // Aborts to the die scheduler
    output logic             sched_valid_o,
    input  logic             sched_ready_i,
    output logic [TAG_W-1:0] sched_tag_o
);

  if (NT < 2 || NT != (1 << TAG_W)) begin : gen_nt_check
    $error("idn_fe_abortq: NT must be a power of two of at least 2");
  end

  logic [          NT-1:0] pend_q;
  logic                    push;
  logic                    in_ready;
  logic                    head_valid;
  logic [       TAG_W-1:0] head_tag;
  logic                    head_live;
  logic                    pop;
  logic [$clog2(NT+1)-1:0] count;

  assign push      = abort_i && busy_i[abort_tag_i] && !pend_q[abort_tag_i];
  assign head_live = pend_q[head_tag] && busy_i[head_tag];
  assign pop       = head_valid && (!head_live || sched_ready_i);

  idn_fifo_sync #(
      .T    (logic [TAG_W-1:0]),
      .DEPTH(NT)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (in_ready),
      .in_data_i  (abort_tag_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_tag),
      .count_o    (count)
  );

  // Pending per tag: set when queued, cleared when taken or when the tag is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (push && (abort_tag_i == TAG_W'(i))) begin
          pend_q[i] <= 1'b1;
        end else if ((pop && (head_tag == TAG_W'(i))) || !busy_i[i]) begin
          pend_q[i] <= 1'b0;
        end
      end
    end
  end

  assign sched_valid_o = head_valid && head_live;
  assign sched_tag_o   = head_tag;

  // One entry per tag at most: the FIFO never fills (checked below).
  logic unused_count;
  assign unused_count = ^count;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_fifo_has_room :
  assert property (@(posedge clk_i) push |-> in_ready);
  assert_pending_only_busy :
  assert property (@(posedge clk_i) push |=> pend_q[$past(abort_tag_i)]);
  assert_sched_valid_held :
  assert property (@(posedge clk_i) (sched_valid_o && !sched_ready_i) |=> ($stable(
      sched_tag_o
  ) && (sched_valid_o || !busy_i[sched_tag_o])));
`endif

endmodule
