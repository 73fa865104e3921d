// idn_bch_ref: independent BCH encoder of the reference model. Builds GF(2^m) from the
// configuration's primitive polynomial, the minimal polynomials M1, M3, ..., M(2t-1) from
// the cyclotomic cosets, and g_t(x) as the product of the distinct ones; parity is the
// remainder of m(x) x^P(t) by g_t(x), computed by serial division one message bit at a
// time (codeword bit 0 is the coefficient of the highest degree, doc/interfaces.rst).
class idn_bch_ref;
  localparam int unsigned W = idn_dv_cfg_pkg::MAX_PAR_BITS;

  int unsigned       m;
  int unsigned       n_full;
  int unsigned       gf_exp [];
  int unsigned       gf_log [];
  bit          [W:0] gen    [];  // gen[t]: generator polynomial, bit k = coefficient of x^k
  int unsigned       gen_deg[];

  function new(int unsigned m_i, int unsigned poly, int unsigned t_max);
    bit          [W:0] g;
    bit                used[];
    int unsigned       deg;
    m = m_i;
    n_full = (1 << m) - 1;
    gf_exp = new[2 * n_full];
    gf_log = new[n_full + 1];
    begin
      int unsigned x;
      x = 1;
      for (int unsigned i = 0; i < n_full; i++) begin
        gf_exp[i] = x;
        gf_exp[i+n_full] = x;
        gf_log[x] = i;
        x = x << 1;
        if (x & (1 << m)) x ^= poly;
      end
    end
    used = new[n_full];
    gen = new[t_max + 1];
    gen_deg = new[t_max + 1];
    g = 1;
    deg = 0;
    gen[0] = g;
    gen_deg[0] = 0;
    for (int unsigned t = 1; t <= t_max; t++) begin
      int unsigned a;
      a = 2 * t - 1;
      if (!used[a]) begin
        bit [W:0] mp;
        int unsigned mdeg;
        minimal_poly(a, used, mp, mdeg);
        g = poly_mul(g, deg, mp, mdeg);
        deg += mdeg;
      end
      gen[t] = g;
      gen_deg[t] = deg;
    end
  endfunction

  function int unsigned gf_mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  // Minimal polynomial of alpha^a: product of (x + alpha^c) over the coset of a. Marks the
  // coset as used. The product has binary coefficients.
  function void minimal_poly(int unsigned a, ref bit used[], output bit [W:0] mp,
                             output int unsigned mdeg);
    int unsigned coef[];
    int unsigned c;
    coef = new[m + 2];
    coef[0] = 1;
    mdeg = 0;
    c = a;
    do begin
      used[c] = 1'b1;
      // multiply coef by (x + alpha^c)
      for (int k = int'(mdeg) + 1; k >= 0; k--) begin
        int unsigned lower;
        lower   = (k >= 1) ? coef[k-1] : 0;
        coef[k] = lower ^ gf_mul(coef[k], gf_exp[c]);
      end
      mdeg++;
      c = (2 * c) % n_full;
    end while (c != a);
    mp = '0;
    for (int unsigned k = 0; k <= mdeg; k++) begin
      if (coef[k] > 1) idn_dv_log::error($sformatf("bch_ref: minimal polynomial of a^%0d", a));
      mp[k] = coef[k][0];
    end
  endfunction

  static function bit [W:0] poly_mul(bit [W:0] a, int unsigned adeg, bit [W:0] b,
                                     int unsigned bdeg);
    bit [W:0] r;
    r = '0;
    for (int unsigned k = 0; k <= bdeg; k++) begin
      if (b[k]) r ^= (a << k);
    end
    return r;
  endfunction

  function int unsigned parity_bits(int unsigned t);
    return gen_deg[t];
  endfunction

  // Parity of the message bytes data[first .. first+count-1] at capability t, returned as
  // ceil(P/8) bytes, first parity bit in bit 7 of byte 0, pad bits zero.
  function void encode(const ref byte unsigned data[], input int unsigned first,
                       input int unsigned count, input int unsigned t, ref byte unsigned parity[]);
    bit [W-1:0] r;
    bit [W-1:0] g_low;
    bit [W-1:0] mask;
    int unsigned p;
    bit fb;
    p = gen_deg[t];
    g_low = gen[t][W-1:0];
    g_low[p] = 1'b0;
    mask = (W'(1) << p) - 1;
    r = '0;
    for (int unsigned i = 0; i < count; i++) begin
      for (int b = 7; b >= 0; b--) begin
        fb = data[first+i][b] ^ r[p-1];
        r  = (r << 1) & mask;
        if (fb) r ^= g_low;
      end
    end
    parity = new[(p + 7) / 8];
    foreach (parity[k]) parity[k] = 0;
    for (int unsigned j = 0; j < p; j++) begin
      parity[j/8][7-(j%8)] = r[p-1-j];
    end
  endfunction
endclass
