// idn_gf_pkg: arithmetic in GF(2^m) for the decoder units, in the standard (polynomial)
// basis: bit k of an element is the coefficient of alpha^k. Every function takes the field
// degree m and the primitive polynomial (bit m set) as arguments, so one package serves
// both configurations. gf_mul is the combinational multiplier used in the key equation
// solver; gf_pow_alpha, gf_bt and gf_ibt are constant functions for the Chien search
// matrices at elaboration (they loop and are not meant for logic on signals). Elements are
// carried in GF_BITS-wide vectors; bits at and above m are zero.
package idn_gf_pkg;

  localparam int unsigned GF_BITS = 16;  // widest field supported (m up to 16)

  typedef logic [GF_BITS-1:0] gf_t;
  typedef logic [GF_BITS-1:0][GF_BITS-1:0] gf_mat_t;  // [row] = mask over the input bits

  // Multiply by alpha: shift up one degree and reduce by the primitive polynomial.
  function automatic gf_t gf_xtime(input gf_t a, input int unsigned m, input int unsigned poly);
    gf_t r;
    r = a << 1;
    if (((32'(r) >> m) & 32'd1) != 0) begin
      r = gf_t'(32'(r) ^ poly);
    end
    return r;
  endfunction

  // Full multiplier: sum of a * alpha^i for the set bits i of b. Unrolled to a fixed loop of
  // GF_BITS steps; synthesis keeps the AND array and the reduction XOR tree.
  function automatic gf_t gf_mul(input gf_t a, input gf_t b, input int unsigned m,
                                 input int unsigned poly);
    gf_t acc;
    gf_t sh;
    acc = '0;
    sh  = a;
    for (int unsigned i = 0; i < GF_BITS; i++) begin
      if (i < m) begin
        if (b[i]) begin
          acc = acc ^ sh;
        end
        sh = gf_xtime(sh, m, poly);
      end
    end
    return acc;
  endfunction

  // alpha^e by square and multiply (constant use).
  function automatic gf_t gf_pow_alpha(input int unsigned e, input int unsigned m,
                                       input int unsigned poly);
    gf_t result;
    gf_t base;
    int unsigned ex;
    result = gf_t'(1);
    base   = gf_t'(2);
    ex     = e % ((1 << m) - 1);
    while (ex != 0) begin
      if (ex[0]) begin
        result = gf_mul(result, base, m, poly);
      end
      base = gf_mul(base, base, m, poly);
      ex   = ex >> 1;
    end
    return result;
  endfunction

  // Basis transformer BT_j: column k is alpha^(j k) in the standard basis. It maps the
  // coordinates of an element in the basis {1, alpha^j, ..., alpha^(j(m-1))} to the standard
  // basis. Returned as rows: row r is the mask of the coordinates that feed standard bit r.
  function automatic gf_mat_t gf_bt(input int unsigned j, input int unsigned m,
                                    input int unsigned poly);
    gf_mat_t bt;
    gf_t     col;
    gf_t     step;
    bt   = '0;
    col  = gf_t'(1);
    step = gf_pow_alpha(j, m, poly);
    for (int unsigned k = 0; k < m; k++) begin
      for (int unsigned r = 0; r < m; r++) begin
        bt[r][k] = col[r];
      end
      col = gf_mul(col, step, m, poly);
    end
    return bt;
  endfunction

  // Inverse basis transformer IBT_j by Gauss-Jordan elimination over GF(2). Returns zero
  // when the powers of alpha^j do not span the field (alpha^j in a proper subfield).
  function automatic gf_mat_t gf_ibt(input int unsigned j, input int unsigned m,
                                     input int unsigned poly);
    gf_mat_t a;
    gf_mat_t inv;
    gf_t     tmp;
    int      piv;
    a   = gf_bt(j, m, poly);
    inv = '0;
    for (int unsigned r = 0; r < m; r++) begin
      inv[r][r] = 1'b1;
    end
    for (int unsigned c = 0; c < m; c++) begin
      piv = -1;
      for (int unsigned r = c; r < m; r++) begin
        if (piv < 0 && a[r][c]) begin
          piv = int'(r);
        end
      end
      if (piv < 0) begin
        return '0;
      end
      tmp = a[piv];
      a[piv] = a[c];
      a[c] = tmp;
      tmp = inv[piv];
      inv[piv] = inv[c];
      inv[c] = tmp;
      for (int unsigned r = 0; r < m; r++) begin
        if (r != c && a[r][c]) begin
          a[r]   = a[r] ^ a[c];
          inv[r] = inv[r] ^ inv[c];
        end
      end
    end
    return inv;
  endfunction

endpackage
