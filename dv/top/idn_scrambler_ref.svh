// idn_scrambler_ref: the page-seeded scrambler of idn_enc_pkg, written from its definition:
// 16-bit Fibonacci LFSR x^16 + x^15 + x^13 + x^4 + 1; one step outputs s[15] and shifts in
// s[15] ^ s[14] ^ s[12] ^ s[3]; eight steps per byte, first output bit is the byte's bit 7.
// The seed comes from the row, the sector index and the key (scramble_seed). On a packed
// page the seed is the page's (sector index 0) and the keystream position is the byte's
// column on flash: page_keystream gives the keystream byte of every column of a page.
class idn_scrambler_ref;
  static function logic [15:0] seed(input logic [23:0] row, input logic [3:0] sector,
                                    input logic [15:0] key);
    logic [15:0] s;
    s = row[15:0] ^ {sector, row[23:16], 4'h0} ^ key;
    return (s == 16'h0) ? 16'h0001 : s;
  endfunction

  // The keystream of a page: ks[c] is XORed into the byte at column c on flash.
  static function void page_keystream(input logic [23:0] row, input logic [15:0] key,
                                      input int unsigned count, ref byte unsigned ks[]);
    ks = new[count];
    foreach (ks[i]) ks[i] = 0;
    apply(ks, 0, count, seed(row, 4'h0, key));
  endfunction

  // XOR count keystream bytes into data[first...] in place.
  static function void apply(ref byte unsigned data[], input int unsigned first,
                             input int unsigned count, input logic [15:0] seed_value);
    logic         [15:0] s;
    logic                out_bit;
    byte unsigned        ks;
    s = seed_value;
    for (int unsigned i = 0; i < count; i++) begin
      ks = 0;
      for (int b = 7; b >= 0; b--) begin
        out_bit = s[15];
        s = {s[14:0], s[15] ^ s[14] ^ s[12] ^ s[3]};
        ks[b] = out_bit;
      end
      data[first+i] ^= ks;
    end
  endfunction
endclass
