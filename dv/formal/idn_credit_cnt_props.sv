// idn_credit_cnt_props: proof wrapper of idn_credit_cnt. Instantiates the counter, keeps a
// reference count (INIT minus takes plus gives since reset, one bit wider so it cannot
// wrap) and checks the contract of doc/units/common.rst: count_o equals the reference one
// cycle after each take or give, it never goes below zero nor above MAX, and has_credit_o
// says whether a take is allowed. The user is assumed to take only with a credit left or a
// give in the same cycle, and to give only below MAX or with a take in the same cycle.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
module idn_credit_cnt_props #(
    parameter  int unsigned MAX      = 5,
    parameter  int unsigned INIT     = 3,
    localparam int unsigned CNT_BITS = $clog2(MAX + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                take_i,
    input  logic                give_i,
    output logic [CNT_BITS-1:0] count_o,
    output logic                has_credit_o
);

  localparam int unsigned MODEL_W = CNT_BITS + 1;

  idn_credit_cnt #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (take_i),
      .give_i      (give_i),
      .count_o     (count_o),
      .has_credit_o(has_credit_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  logic [MODEL_W-1:0] credits_q;
  logic [MODEL_W-1:0] credits_d;
  logic               take_allowed;
  logic               give_allowed;

  always_comb begin
    credits_d = credits_q;
    if (give_i) begin
      credits_d = credits_d + 1'b1;
    end
    if (take_i) begin
      credits_d = credits_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= MODEL_W'(INIT);
    end else begin
      credits_q <= credits_d;
    end
  end

  assign take_allowed = !take_i || (credits_q != '0) || give_i;
  assign give_allowed = !give_i || (credits_q != MODEL_W'(MAX)) || take_i;

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      assume_take_with_credit : assume (take_allowed);
      assume_give_below_max : assume (give_allowed);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_count_is_init_minus_takes_plus_gives : assert (MODEL_W'(count_o) == credits_q);
      assert_count_at_most_max : assert (credits_q <= MODEL_W'(MAX));
      assert_has_credit_when_count_above_zero : assert (has_credit_o == (credits_q != '0));
    end
  end

  // Reachability (cover task): a take and a give together at zero and at MAX.
  always_comb begin
    if (rst_ni) begin
      cover_take_and_give_at_zero : cover (take_i && give_i && (credits_q == '0));
      cover_take_and_give_at_max : cover (take_i && give_i && (credits_q == MODEL_W'(MAX)));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_take_with_credit :
  assume property (@(posedge clk_i) take_allowed);
  assume_give_below_max :
  assume property (@(posedge clk_i) give_allowed);

  assert_count_is_init_minus_takes_plus_gives :
  assert property (@(posedge clk_i) MODEL_W'(count_o) == credits_q);
  assert_count_at_most_max :
  assert property (@(posedge clk_i) credits_q <= MODEL_W'(MAX));
  assert_has_credit_when_count_above_zero :
  assert property (@(posedge clk_i) has_credit_o == (credits_q != '0));
`endif

endmodule
