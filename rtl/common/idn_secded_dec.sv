// idn_secded_dec: decoder of the buffer words' SECDED code (idn_secded_pkg) for DATA_BITS
// data bits and their CHECK_BITS check bits (idn_secded_enc). The syndrome is the
// recomputed Hamming bits XOR the stored ones; the parity error is the parity of the whole
// stored word (one XOR tree beside the syndrome's). Odd parity with a syndrome of a
// codeword position: a single-bit error, in a data bit (corrected in data_o) or in a check
// bit (data_o is the data); corr_o is set.
// Even parity with a nonzero syndrome, or odd parity with a syndrome past the last
// position: an uncorrectable (double-bit) error; err_o is set and data_o is the stored
// data. Three or more flipped bits can alias to either case (a limit of the code).
// Combinational: the encoder's XOR trees, a compare of the syndrome per data bit, one XOR.
module idn_secded_dec #(
    parameter  int unsigned DATA_BITS    = 64,
    localparam int unsigned HAMMING_BITS = idn_secded_pkg::hamming_bits(DATA_BITS),
    localparam int unsigned CHECK_BITS   = HAMMING_BITS + 1
) (
    // Stored word
    input  logic [ DATA_BITS-1:0] data_i,
    input  logic [CHECK_BITS-1:0] check_i,
    // Decoded word
    output logic [ DATA_BITS-1:0] data_o,   // data, a single-bit error corrected
    output logic                  corr_o,   // a single-bit error was corrected
    output logic                  err_o     // an uncorrectable error: data_o not to be trusted
);

  // Last codeword position (data and Hamming bits; the parity bit has no position).
  localparam int unsigned LAST_POS = DATA_BITS + HAMMING_BITS;

  logic [  CHECK_BITS-1:0] check_calc;
  logic [HAMMING_BITS-1:0] syndrome;
  logic                    parity_err;
  logic                    pos_valid;
  logic [   DATA_BITS-1:0] flip;

  idn_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_calc)
  );

  assign syndrome   = check_calc[HAMMING_BITS-1:0] ^ check_i[HAMMING_BITS-1:0];
  // Parity of the whole stored word: data, stored Hamming bits and stored parity bit, one
  // XOR tree of the stored bits in parallel with the syndrome's trees (the same value as
  // the encoder's parity XOR the stored parity bit XOR the syndrome bits, whose
  // recomputed Hamming bits cancel, but not behind the syndrome: this sets the depth of
  // the correction and of err_o). The encoder's parity output is not used.
  assign parity_err = ^{data_i, check_i};
  logic unused_calc_parity;
  assign unused_calc_parity = check_calc[HAMMING_BITS];
  assign pos_valid = (32'(syndrome) <= LAST_POS);

  // Codeword position of every data bit, computed at elaboration.
  typedef logic [DATA_BITS-1:0][HAMMING_BITS-1:0] positions_t;

  function automatic positions_t data_positions();
    positions_t positions;
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      positions[i] = HAMMING_BITS'(idn_secded_pkg::data_pos(i));
    end
    return positions;
  endfunction

  localparam positions_t POSITIONS = data_positions();

  // One compare of the syndrome with each data bit's position; at most one matches.
  for (genvar i = 0; i < DATA_BITS; i++) begin : gen_flip
    assign flip[i] = parity_err && (syndrome == POSITIONS[i]);
  end

  assign data_o = data_i ^ flip;
  assign corr_o = parity_err && pos_valid;
  assign err_o  = (!parity_err && (syndrome != '0)) || (parity_err && !pos_valid);

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({data_i, check_i})) begin
      assert_corr_and_err_exclusive : assert (!(corr_o && err_o));
      assert_at_most_one_bit_flipped : assert ($onehot0(flip));
      assert_flip_only_when_corrected : assert (corr_o || (flip == '0));
      assert_clean_word_passes : assert (corr_o || err_o || (data_o == data_i));
    end
  end
`endif

endmodule
