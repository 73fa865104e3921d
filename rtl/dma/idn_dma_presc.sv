// idn_dma_presc: time-out prescaler of the AXI bounded waits. tick_o pulses once every
// P = floor(timeout_i / TICKS) + 1 cycles of clk_i, so a counter of ticks that expires at
// its (TICKS + 1)-th tick (idn_dma_wait) ends a wait between TICKS * P + 1 > timeout_i
// and (TICKS + 1) * P cycles after it began. A shorter timeout_i takes effect at once (the
// count is cut to the new period), a longer one at the next tick. One instance serves the
// DMA's response timers and ID waits (core clock), one the bridge's host-side ready waits
// (host clock).
// Latency: tick_o is registered. Handshakes: none.
module idn_dma_presc #(
    parameter int unsigned TMO_BITS = 32,
    parameter int unsigned TICKS    = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Time-out in cycles of clk_i (static while waits are timed)
    input  logic [TMO_BITS-1:0] timeout_i,
    // One pulse per prescaler period
    output logic                tick_o
);

  localparam int unsigned SHIFT = $clog2(TICKS);
  localparam int unsigned PRE_BITS = TMO_BITS - SHIFT;

  if (TICKS < 2 || (1 << SHIFT) != TICKS || TMO_BITS <= SHIFT) begin : gen_param_check
    $error("idn_dma_presc: TICKS must be a power of two of at least 2, below 2**TMO_BITS");
  end

  logic [PRE_BITS-1:0] pre_q;
  logic [PRE_BITS-1:0] pre_load;

  assign pre_load = PRE_BITS'(timeout_i >> SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q  <= '0;
      tick_o <= 1'b0;
    end else begin
      tick_o <= (pre_q == '0);
      if ((pre_q == '0) || (pre_q > pre_load)) begin
        pre_q <= pre_load;
      end else begin
        pre_q <= pre_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_count_within_period :
  assert property (@(posedge clk_i) $past(rst_ni) |-> (pre_q <= $past(pre_load)));
  assert_tick_reloads_the_period :
  assert property (@(posedge clk_i) $past(rst_ni) && tick_o |-> (pre_q == $past(pre_load)));
`endif

endmodule
