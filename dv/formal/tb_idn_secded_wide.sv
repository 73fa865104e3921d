// tb_idn_secded_wide: Verilator bench of the wide SECDED proof (idn_secded_wide_props):
// tb_idn_secded at 512 data bits with WIDE set, so the full-width properties of
// idn_secded_props and the PART_LIN and PART_SYN parts run as concurrent SVA on a random
// data word (random check bits for the parts), the first position walking over every
// position of the word and the second one random; prints "TEST PASSED" at the end.
module tb_idn_secded_wide;
  tb_idn_secded #(
      .DATA_BITS(512),
      .CYCLES   (6000),
      .WIDE     (1)
  ) u_tb ();
endmodule
