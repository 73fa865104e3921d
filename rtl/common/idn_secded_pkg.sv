// idn_secded_pkg: the single-error-correcting, double-error-detecting code of the buffer
// words (idn_secded_enc, idn_secded_dec): an extended Hamming code over DATA_BITS data
// bits. The data bits take the codeword positions 1, 2, 3, ... that are not powers of two,
// in order; check bit j (j < HAMMING_BITS) is the parity of the data bits whose position
// has bit j set; the last check bit is the parity of all data and check bits. Elaboration
// only: constant functions, no logic.
package idn_secded_pkg;

  // Hamming check bits r of DATA_BITS data bits: the least r with 2^r >= DATA_BITS + r + 1.
  function automatic int unsigned hamming_bits(input int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((2 ** r) < (data_bits + r + 1)) begin
      r++;
    end
    return r;
  endfunction

  // Check bits stored with each word: the Hamming bits and the overall parity bit.
  function automatic int unsigned check_bits(input int unsigned data_bits);
    return hamming_bits(data_bits) + 1;
  endfunction

  // Codeword position of data bit i: the (i+1)-th position that is not a power of two.
  function automatic int unsigned data_pos(input int unsigned i);
    int unsigned pos;
    pos = i + 1;
    for (int unsigned k = 0; (2 ** k) <= pos; k++) begin
      pos++;
    end
    return pos;
  endfunction

endpackage
