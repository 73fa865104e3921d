// idn_secded_enc: check bits of the buffer words' SECDED code (idn_secded_pkg) for
// DATA_BITS data bits: CHECK_BITS = Hamming bits + 1 (8 for 64 data bits, 11 for 512).
// check_o[j] for j < HAMMING_BITS is the parity of the data bits whose codeword position
// has bit j set; check_o[HAMMING_BITS] is the parity of the data and the Hamming bits, so
// a word with its check bits has even parity. Combinational: one XOR tree per check bit
// of about DATA_BITS / 2 inputs (the parity bit about DATA_BITS).
module idn_secded_enc #(
    parameter  int unsigned DATA_BITS    = 64,
    localparam int unsigned HAMMING_BITS = idn_secded_pkg::hamming_bits(DATA_BITS),
    localparam int unsigned CHECK_BITS   = HAMMING_BITS + 1
) (
    input  logic [ DATA_BITS-1:0] data_i,  // data word
    output logic [CHECK_BITS-1:0] check_o  // check bits stored with it
);

  typedef logic [HAMMING_BITS-1:0][DATA_BITS-1:0] masks_t;

  // Data bits covered by each Hamming check bit.
  function automatic masks_t check_masks();
    masks_t masks;
    int unsigned pos;
    masks = '0;
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      pos = idn_secded_pkg::data_pos(i);
      for (int unsigned j = 0; j < HAMMING_BITS; j++) begin
        masks[j][i] = pos[j];
      end
    end
    return masks;
  endfunction

  localparam masks_t MASKS = check_masks();

  if (DATA_BITS < 4) begin : gen_width_check
    $error("idn_secded_enc: DATA_BITS must be at least 4");
  end
  if (idn_secded_pkg::data_pos(DATA_BITS - 1) >= (2 ** HAMMING_BITS)) begin : gen_code_check
    $error("idn_secded_enc: the last data position does not fit the Hamming bits");
  end

  logic [HAMMING_BITS-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_BITS; j++) begin
      hamming[j] = ^(data_i & MASKS[j]);
    end
  end

  assign check_o = {^{data_i, hamming}, hamming};

`ifndef SYNTHESIS
  // A word with its check bits has even parity (what the decoder's parity check expects).
  always_comb begin
    if (!$isunknown(data_i)) begin
      assert_codeword_parity_even : assert (^{data_i, check_o} == 1'b0);
    end
  end
`endif

endmodule
