// idn_secded_props: proof wrapper of the buffer words' SECDED code (idn_secded_enc and
// idn_secded_dec) for DATA_BITS data bits. A data word d is encoded, and three decoders
// read the stored word {check, d} as written, with one bit flipped (flip_a_i) and with two
// different bits flipped (flip_a_i, flip_b_i), the flips at any of its positions, check
// bits included. Checked, from the code's description in the buffer manager's unit
// document and the decoder's header: a word as written decodes to d with neither flag; a
// single flip is corrected (data d, corr_o, not err_o); a double flip is flagged (err_o,
// not corr_o). The properties are combinational; clk_i only samples the concurrent form.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
module idn_secded_props #(
    parameter  int unsigned DATA_BITS  = 64,
    localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS),
    localparam int unsigned WORD_BITS  = DATA_BITS + CHECK_BITS,
    localparam int unsigned POS_BITS   = $clog2(WORD_BITS)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [DATA_BITS-1:0] data_i,
    input logic [ POS_BITS-1:0] flip_a_i,
    input logic [ POS_BITS-1:0] flip_b_i
);

  // Stored words: as written (0), one flip (1), two flips (2), and their decodes.
  localparam int unsigned CASES = 3;

  logic [CHECK_BITS-1:0]                check;
  logic [ WORD_BITS-1:0]                flip_a;
  logic [ WORD_BITS-1:0]                flip_b;
  logic [     CASES-1:0][WORD_BITS-1:0] word;
  logic                                 a_in_range;
  logic                                 b_in_range;
  logic [     CASES-1:0][DATA_BITS-1:0] data;
  logic [     CASES-1:0]                corr;
  logic [     CASES-1:0]                err;
  logic                                 clean_ok;
  logic                                 single_ok;
  logic                                 double_ok;
  logic                                 unused_data_2;

  idn_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  assign a_in_range = (32'(flip_a_i) < WORD_BITS);
  assign b_in_range = (32'(flip_b_i) < WORD_BITS);
  assign flip_a     = WORD_BITS'(1) << flip_a_i;
  assign flip_b     = WORD_BITS'(1) << flip_b_i;
  assign word[0]    = {check, data_i};
  assign word[1]    = word[0] ^ flip_a;
  assign word[2]    = word[0] ^ flip_a ^ flip_b;

  for (genvar k = 0; k < CASES; k++) begin : gen_dec
    idn_secded_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec (
        .data_i (word[k][DATA_BITS-1:0]),
        .check_i(word[k][WORD_BITS-1:DATA_BITS]),
        .data_o (data[k]),
        .corr_o (corr[k]),
        .err_o  (err[k])
    );
  end

  // A double flip leaves data_o undefined by the contract (not to be trusted).
  assign unused_data_2 = ^data[2];

  assign clean_ok = (data[0] == data_i) && !corr[0] && !err[0];
  assign single_ok = !a_in_range || ((data[1] == data_i) && corr[1] && !err[1]);
  assign double_ok = !a_in_range || !b_in_range || (flip_a_i == flip_b_i) || (err[2] && !corr[2]);

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic unused_clk;
  assign unused_clk = ^{clk_i, rst_ni};

  always_comb begin
    assert_written_word_decodes_clean : assert (clean_ok);
    assert_single_flip_corrected : assert (single_ok);
    assert_double_flip_flagged : assert (double_ok);
  end

  // Reachability (cover task): a flip of a check bit and of a data bit, and two flips.
  always_comb begin
    cover_check_bit_flip : cover (a_in_range && 32'(flip_a_i) >= DATA_BITS);
    cover_data_bit_flip : cover (32'(flip_a_i) < DATA_BITS);
    cover_double_flip : cover (a_in_range && b_in_range && flip_a_i != flip_b_i && err[2]);
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assert_written_word_decodes_clean :
  assert property (@(posedge clk_i) clean_ok);
  assert_single_flip_corrected :
  assert property (@(posedge clk_i) single_ok);
  assert_double_flip_flagged :
  assert property (@(posedge clk_i) double_ok);
`endif

endmodule
