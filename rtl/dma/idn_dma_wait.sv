// idn_dma_wait: bounded-wait timers of the DMA, one per waiter. A waiter's counter of
// prescaler ticks runs while wait_i is high and is cleared in any cycle in which wait_i is
// low or clr_i is high; the wait expires at its (TICKS + 1)-th tick. With the prescaler
// period P of idn_dma (floor(timeout_axi / TICKS) + 1 cycles) that is between
// TICKS * P + 1 > timeout_axi and (TICKS + 1) * P cycles after the wait began.
// Outputs: exp_o, a level from the expiry while the wait lasts (gated by wait_i, so it
// drops in the cycle the wait ends; a clear takes it down in the next cycle, so exp_o does
// not depend on clr_i); exp_pulse_o, one registered pulse per wait, in the cycle exp_o
// rises.
// Latency: exp_o rises the cycle after the expiring tick. Handshakes: none (levels).
module idn_dma_wait #(
    parameter int unsigned NUM   = 1,
    parameter int unsigned TICKS = 8
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Shared prescaler tick
    input  logic           tick_i,
    // Waits (levels) and a clear per waiter (its wait ended by other means)
    input  logic [NUM-1:0] wait_i,
    input  logic [NUM-1:0] clr_i,
    // Waits past the bound: level, and one pulse per wait
    output logic [NUM-1:0] exp_o,
    output logic [NUM-1:0] exp_pulse_o
);

  localparam int unsigned CNT_BITS = $clog2(TICKS + 2);
  localparam logic [CNT_BITS-1:0] CNT_EXPIRED = CNT_BITS'(TICKS + 1);

  if (NUM < 1 || TICKS < 1) begin : gen_param_check
    $error("idn_dma_wait: NUM and TICKS must be at least 1");
  end

  logic [CNT_BITS-1:0] cnt_q  [NUM];
  logic [     NUM-1:0] run;
  logic [     NUM-1:0] at_exp;
  logic [     NUM-1:0] to_exp;

  always_comb begin
    for (int unsigned i = 0; i < NUM; i++) begin
      run[i]    = wait_i[i] && !clr_i[i];
      at_exp[i] = (cnt_q[i] == CNT_EXPIRED);
      to_exp[i] = run[i] && tick_i && (cnt_q[i] == CNT_EXPIRED - 1'b1);
    end
  end

  assign exp_o = wait_i & at_exp;

  // Counters saturate at the expiry, so a wait is reported once however long it lasts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM; i++) begin
        cnt_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM; i++) begin
        if (!run[i]) begin
          cnt_q[i] <= '0;
        end else if (tick_i && !at_exp[i]) begin
          cnt_q[i] <= cnt_q[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_pulse_o <= '0;
    end else begin
      exp_pulse_o <= to_exp;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  for (genvar i = 0; i < NUM; i++) begin : gen_cnt_assert
    assert_counter_within_expiry :
    assert property (@(posedge clk_i) cnt_q[i] <= CNT_EXPIRED);
  end
  assert_pulse_with_expiry :
  assert property (@(posedge clk_i) (exp_pulse_o & ~at_exp) == '0);
  assert_pulse_once_per_wait :
  assert property (@(posedge clk_i) (exp_pulse_o & $past(at_exp)) == '0);
`endif

endmodule
