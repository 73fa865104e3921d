// idn_rst_sync: reset synchronizer for one clock domain of a block with two domains.
// Asserts rst_no asynchronously when either rst_ni (this domain's reset) or rst_peer_ni
// (the other domain's reset) is asserted, and releases it synchronously to clk_i after
// STAGES rising edges once both are released. Both domains of the block therefore enter
// reset together and leave it only after both resets are gone, so an asynchronous FIFO
// between them never runs with one side in reset. Tie rst_peer_ni high for a single
// domain.
// Latency: STAGES cycles of clk_i from the later release. No handshakes.
module idn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    // This domain's reset and the other domain's reset, asynchronous, active low
    input  logic rst_ni,
    input  logic rst_peer_ni,
    // Synchronized reset of this domain
    output logic rst_no
);

  if (STAGES < 2) begin : gen_stage_check
    $error("idn_rst_sync: STAGES must be at least 2");
  end

  logic              rst_any_n;
  logic [STAGES-1:0] stage_q;

  // Either reset clears the stages; their release is synchronized by the stages.
  assign rst_any_n = rst_ni && rst_peer_ni;

  always_ff @(posedge clk_i or negedge rst_any_n) begin
    if (!rst_any_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // The output also follows the reset inputs directly, so it is asserted whatever the
  // stages hold (also before the first clock edge); it is released only by the stages.
  assign rst_no = stage_q[STAGES-1] && rst_any_n;

`ifndef SYNTHESIS
  // Handshakes, queue bounds and invariants
  assert_reset_follows_either_input :
  assert property (@(posedge clk_i) !rst_any_n |-> !rst_no);
  assert_release_after_stages :
  assert property (@(posedge clk_i) (!rst_any_n ##1 rst_any_n) |-> !rst_no);
`endif

endmodule
