// idn_fe_merge: two job streams merged into one by a round-robin arbiter (idn_stream_arb),
// followed by a register slice (idn_stream_reg), so the merged payload holds while valid.
// The front end merges its DMA read jobs (descriptor fetch, program data) and its DMA
// write jobs (read data, completions) through one each.
// Latency: one cycle (the register slice). Throughput: one job per cycle. Handshakes:
// valid/ready on every input and on the output.
module idn_fe_merge #(
    parameter type T = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Input streams (index 0 and 1)
    input  logic [1:0] in_valid_i,
    output logic [1:0] in_ready_o,
    input  T           in_data_i  [2],
    // Merged stream
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output T           out_data_o
);

  if ($bits(T) <= 1) begin : gen_type_check
    $error("idn_fe_merge: T not overridden");
  end

  logic arb_valid;
  logic arb_ready;
  T     arb_data;
  logic arb_idx;

  idn_stream_arb #(
      .T(T),
      .N(2)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(arb_valid),
      .out_ready_i(arb_ready),
      .out_data_o (arb_data),
      .out_idx_o  (arb_idx)
  );

  idn_stream_reg #(
      .T(T)
  ) u_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (arb_valid),
      .in_ready_o (arb_ready),
      .in_data_i  (arb_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_merge_from_valid_source :
  assert property (@(posedge clk_i) arb_valid |-> in_valid_i[arb_idx]);
  assert_out_valid_held :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> out_valid_o);
  assert_out_stable :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> $stable(out_data_o));
`endif

endmodule
