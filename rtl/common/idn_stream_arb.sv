// idn_stream_arb: round-robin merge of N valid/ready streams of type T into one.
// Latency: zero (combinational select); put an idn_stream_reg behind it where timing
// needs. A stream holds its grant until its transfer completes, so payloads stay stable.
// Handshakes: valid/ready on every input and on the output.
module idn_stream_arb #(
    parameter  type         T        = logic,
    parameter  int unsigned N        = 2,
    localparam int unsigned IDX_BITS = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Inputs
    input  logic [       N-1:0] in_valid_i,
    output logic [       N-1:0] in_ready_o,
    input  T                    in_data_i  [N],
    // Output
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output T                    out_data_o,
    output logic [IDX_BITS-1:0] out_idx_o
);

  logic [N-1:0] gnt;

  idn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (in_valid_i),
      .ack_i  (out_valid_o && out_ready_i),
      .gnt_o  (gnt),
      .idx_o  (out_idx_o),
      .valid_o(out_valid_o)
  );

  assign in_ready_o = gnt & {N{out_ready_i}};
  assign out_data_o = in_data_i[out_idx_o];

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_ready_onehot :
  assert property (@(posedge clk_i) $onehot0(in_ready_o));
`endif

endmodule
