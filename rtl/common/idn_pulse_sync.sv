// idn_pulse_sync: single-cycle pulse from the source clock domain to the destination
// clock domain. A source pulse toggles a level flop; the level crosses through a two-flop
// idn_sync, and a change of the synchronized level is one destination-cycle pulse.
// Latency: two to three destination-clock edges. Pulses closer together than about three
// destination cycles plus two source cycles merge; the assertion below flags a source
// pulse that arrives before the previous one was seen in the destination domain.
// Handshakes: none (src_pulse_i is one cycle per event; dst_pulse_o is one cycle).
module idn_pulse_sync (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  logic src_level_q;
  logic dst_level_sync;
  logic dst_level_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_level_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_level_q <= !src_level_q;
    end
  end

  idn_sync #(
      .WIDTH(1)
  ) u_level_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_level_q),
      .q_o   (dst_level_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_level_q <= 1'b0;
    end else begin
      dst_level_q <= dst_level_sync;
    end
  end

  assign dst_pulse_o = dst_level_sync ^ dst_level_q;

`ifndef SYNTHESIS
  // Checking only: the destination level returned to the source domain tells whether the
  // previous pulse has arrived.
  logic src_ack_sync;

  idn_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_level_q),
      .q_o   (src_ack_sync)
  );

  default disable iff (!src_rst_ni); assert_no_pulse_lost :
  assert property (@(posedge src_clk_i) src_pulse_i |-> (src_level_q == src_ack_sync));
  assert_dst_pulse_single_cycle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_pulse_o |=> !dst_pulse_o);
`endif

endmodule
