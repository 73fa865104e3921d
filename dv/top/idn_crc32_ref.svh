// idn_crc32_ref: CRC-32 with the CRC-32/BZIP2 parameters of doc/interfaces.rst: polynomial
// 0x04C11DB7, not reflected, initial value and final XOR 0xFFFFFFFF. Bitwise, written from
// the definition; check value of "123456789" is 0xFC891918.
class idn_crc32_ref;
  localparam logic [31:0] POLY = 32'h04C1_1DB7;

  static function logic [31:0] compute(const ref byte unsigned data[], input int unsigned first,
                                       input int unsigned count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned i = first; i < first + count; i++) begin
      crc ^= {data[i], 24'h0};
      for (int b = 0; b < 8; b++) begin
        crc = crc[31] ? ((crc << 1) ^ POLY) : (crc << 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  static function bit self_check();
    byte unsigned s[];
    string txt = "123456789";
    s = new[txt.len()];
    foreach (s[i]) s[i] = txt[i];
    return compute(s, 0, s.size()) == 32'hFC89_1918;
  endfunction
endclass
