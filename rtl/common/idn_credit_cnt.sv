// idn_credit_cnt: credit counter. Starts at INIT credits, take_i spends one, give_i
// returns one; both may happen in the same cycle. has_credit_o says take_i is allowed.
// Latency: zero on the output flags, one cycle on the count.
module idn_credit_cnt #(
    parameter int unsigned MAX = 8,
    parameter int unsigned INIT = MAX,
    localparam int unsigned CNT_BITS = $clog2(MAX + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                take_i,
    input  logic                give_i,
    output logic [CNT_BITS-1:0] count_o,
    output logic                has_credit_o
);

  if (INIT > MAX) begin : gen_init_check
    $error("idn_credit_cnt: INIT must not exceed MAX");
  end

  logic [CNT_BITS-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CNT_BITS'(INIT);
    end else if (take_i && !give_i) begin
      count_q <= count_q - 1'b1;
    end else if (give_i && !take_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count_o      = count_q;
  assign has_credit_o = (count_q != '0);

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_no_underflow :
  assert property (@(posedge clk_i) take_i |-> (count_q != '0 || give_i));
  assert_no_overflow :
  assert property (@(posedge clk_i) give_i |-> (count_q != CNT_BITS'(MAX) || take_i));
`endif

endmodule
