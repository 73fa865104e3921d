#!/usr/bin/env python3
# Generates rtl/codec/idn_bch_tables_pkg.sv, the constant tables of the combined BCH encoder
# and syndrome lane (idn_bch_encsyn): minimal polynomials, the p-step MPCN matrices of the
# encode and syndrome modes, the basis transformers, the squaring (Frobenius) matrices and the
# parity lengths, for GF(2^14) with p = 64, t <= 72 and GF(2^13) with p = 16, t <= 8.
# The output file is generated: edit this script and run it again, never the output.
# Usage: python3 rtl/codec/gen_bch_tables.py [output.sv]   (needs galois and numpy)
# The tables are cross-checked against galois (minimal polynomial degrees, the product of the
# minimal polynomials against galois.BCH's generator polynomial, and encoding and syndromes
# computed with the matrices against galois); any mismatch stops the script with an error.
import os
import sys

import galois
import numpy as np

# (name suffix, m, primitive polynomial, lane bits p, t_max, t values checked against galois.BCH,
#  encoder blocks: consecutive stage groups of the encode step, chained in one cycle)
FIELDS = [
    ("M14", 14, 0x4443, 64, 72, (4, 17, 40, 72), 4),
    ("M13", 13, 0x201B, 16, 8, (4, 8), 2),
]
SEED = 20261218
CHUNK_BITS = 256  # literal chunk width, keeps generated lines within 100 columns
IND = " " * 6  # element indentation of verible-verilog-format


def fail(msg):
    sys.stderr.write("gen_bch_tables: CHECK FAILED: " + msg + "\n")
    sys.exit(1)


def serial_to_lane(s):
    """Lane-word bit that carries serial bit s (byte s/8, bit 7 - s%8); an involution."""
    return 8 * (s // 8) + 7 - (s % 8)


def coset(a, n):
    c, x = [], a % n
    while x not in c:
        c.append(x)
        x = (2 * x) % n
    return c


class Field:
    def __init__(self, name, m, prim, p, tmax, bch_ts, blocks):
        self.name, self.m, self.prim, self.p, self.tmax = name, m, prim, p, tmax
        self.bch_ts = bch_ts
        self.blocks = blocks
        self.GF = galois.GF(2**m, irreducible_poly=prim)
        self.alpha = self.GF.primitive_element
        n = 2**m - 1
        self.polys = []  # coefficient lists, index = degree
        for j in range(tmax):
            odd = 2 * j + 1
            mp = (self.alpha**odd).minimal_poly()
            c = [int(x) for x in mp.coeffs[::-1]]
            cs = coset(odd, n)
            if len(c) - 1 != len(cs):
                fail(f"{name}: degree of M{odd} is {len(c) - 1}, coset size {len(cs)}")
            if any(x < odd and x % 2 == 1 for x in cs):
                fail(f"{name}: M{odd} repeats a smaller odd minimal polynomial; the lane "
                     "assumes distinct minimal polynomials M1..M(2t_max-1)")
            self.polys.append(c)
        self.degs = [len(c) - 1 for c in self.polys]
        self.off = [int(x) for x in np.cumsum([0] + self.degs)]
        self.P = self.off[-1]
        self.nin = self.P + p

    # ---- symbolic p-step matrices; a row is a Python int over the input columns ----------
    # Columns: state bits 0..P-1, then lane bits P..P+p-1 (lane-bit order).
    def fib_feedback(self, s, j):
        c, d, o = self.polys[j], self.degs[j], self.off[j]
        f = 0
        for k in range(1, d + 1):
            if c[d - k]:
                f ^= s[o + k - 1]
        return f

    def cascade_step(self, s, x):
        """One bit of the cascade 1/M1 -> 1/M3 -> ... fed with bit x (Fibonacci stages)."""
        ns = list(s)
        acc = x
        for j in range(self.tmax):
            d, o = self.degs[j], self.off[j]
            acc ^= self.fib_feedback(s, j)
            ns[o] = acc
            for k in range(1, d):
                ns[o + k] = s[o + k - 1]
        return ns

    def lane_col(self, sidx):
        return 1 << (self.P + serial_to_lane(sidx))

    def build(self):
        P, p = self.P, self.p
        ident = [1 << k for k in range(P)]
        # Encode, message mode: state after p message bits.
        s = list(ident)
        for sidx in range(p):
            s = self.cascade_step(s, self.lane_col(sidx))
        self.enc_step = s
        # Parity word from the state before a step: the cascade driven by its own feedback,
        # parity bit = XOR of all stage feedbacks (stages beyond t are held at zero).
        s = list(ident)
        cpar = []
        for _ in range(p):
            c = 0
            for j in range(self.tmax):
                c ^= self.fib_feedback(s, j)
            cpar.append(c)
            s = self.cascade_step(s, c)
        # Parity word after the step, in terms of the step's inputs: D = Cpar * A_step.
        dser = []
        for row in cpar:
            acc, k, x = 0, 0, row
            while x:
                if x & 1:
                    acc ^= self.enc_step[k]
                x >>= 1
                k += 1
            dser.append(acc)
        self.enc_par = [dser[serial_to_lane(b)] for b in range(p)]
        self.enc_par0 = [cpar[serial_to_lane(b)] for b in range(p)]
        self.build_blocks()
        # Syndrome mode: per stage remainder b(x) <- b(x) x + r mod M (Galois form).
        syn = [0] * P
        for j in range(self.tmax):
            c, d, o = self.polys[j], self.degs[j], self.off[j]
            b = [1 << k for k in range(d)]  # own-stage columns 0..d-1
            for sidx in range(p):
                top = b[d - 1]
                b = [0] + b[:d - 1]
                b[0] ^= 1 << (self.m + serial_to_lane(sidx))
                for k in range(d):
                    if c[k]:
                        b[k] ^= top
            for k in range(d):
                syn[o + k] = b[k]
        self.syn_step = syn  # columns: own stage bits 0..m-1, lane bits m..m+p-1
        # Basis transformers: S(2j+1) = sum_k b_k alpha^((2j+1) k), rows = standard basis bits.
        self.bt = []
        for j in range(self.tmax):
            odd = 2 * j + 1
            rows = [0] * self.m
            for k in range(self.degs[j]):
                v = int(self.alpha**(odd * k))
                for r in range(self.m):
                    if (v >> r) & 1:
                        rows[r] |= 1 << k
            self.bt.append(rows)
        # Frobenius powers x -> x^(2^a), a = 0..A_MAX.
        self.amax = (2 * self.tmax).bit_length() - 1
        self.frob = []
        for a in range(self.amax + 1):
            rows = [0] * self.m
            for k in range(self.m):
                v = int(self.GF(1 << k) ** (2**a))
                for r in range(self.m):
                    if (v >> r) & 1:
                        rows[r] |= 1 << k
            self.frob.append(rows)
        self.par_bits = [sum(self.degs[:t]) for t in range(self.tmax + 1)]
        self.par_words = [(x + p - 1) // p for x in self.par_bits]
        self.par_last = [x - (w - 1) * p if w else 0
                         for x, w in zip(self.par_bits, self.par_words)]

    def build_blocks(self):
        """Encode step as a chain of blocks of consecutive stages. Block i takes the p-bit
        feedback word a_in (the lane word for block 0) and its own stages' state, and gives
        the next state of its stages and a_out, the cascade's running feedback after its last
        stage at each of the p bit steps, which is the next block's a_in. Columns: a_in in
        lane-bit order 0..p-1, then the block's state bits; rows: a_out (lane-bit order),
        then the block's next state bits, zero rows up to the widest block."""
        p, T = self.p, self.tmax
        per = (T + self.blocks - 1) // self.blocks
        self.blk_stage = [min(i * per, T) for i in range(self.blocks + 1)]
        self.blk_off = [self.off[j] for j in self.blk_stage[:-1]]
        self.blk_bits = [self.off[self.blk_stage[i + 1]] - self.off[self.blk_stage[i]]
                         for i in range(self.blocks)]
        self.blk_st = max(self.blk_bits)
        self.blk_w = p + self.blk_st
        self.enc_blk = []
        for i in range(self.blocks):
            j0, j1, o0 = self.blk_stage[i], self.blk_stage[i + 1], self.blk_off[i]
            s = {j: [1 << (p + self.off[j] - o0 + k) for k in range(self.degs[j])]
                 for j in range(j0, j1)}
            aout = [0] * p
            for sidx in range(p):
                acc = 1 << serial_to_lane(sidx)
                nxt = {}
                for j in range(j0, j1):
                    c, d = self.polys[j], self.degs[j]
                    for k in range(1, d + 1):
                        if c[d - k]:
                            acc ^= s[j][k - 1]
                    nxt[j] = [acc] + s[j][:d - 1]
                s = nxt
                aout[serial_to_lane(sidx)] = acc
            st = [0] * self.blk_st
            for j in range(j0, j1):
                for k in range(self.degs[j]):
                    st[self.off[j] - o0 + k] = s[j][k]
            self.enc_blk += aout + st

    def blocks_step(self, vec):
        """Unmasked encode step through the block chain: vec = state | lane word << P."""
        p, P = self.p, self.P
        a = vec >> P
        nxt = 0
        for i in range(self.blocks):
            o, nb = self.blk_off[i], self.blk_bits[i]
            bvec = a | (((vec >> o) & ((1 << nb) - 1)) << p)
            rows = self.enc_blk[i * self.blk_w:(i + 1) * self.blk_w]
            out = self.eval_rows(rows, bvec)
            a = sum(b << k for k, b in enumerate(out[:p]))
            nxt |= sum(b << k for k, b in enumerate(out[p:p + nb])) << o
        return nxt

    # ---- bit-level models of the lane built from the matrices --------------------------------
    @staticmethod
    def eval_rows(rows, vec):
        return [bin(r & vec).count("1") & 1 for r in rows]

    def words_of(self, bits):
        """Serial bits (multiple of p) to lane words as ints in lane-bit order."""
        words = []
        for w in range(len(bits) // self.p):
            v = 0
            for sidx in range(self.p):
                if bits[w * self.p + sidx]:
                    v |= 1 << serial_to_lane(sidx)
            words.append(v)
        return words

    def model_encode(self, msg_bits, t):
        p, P = self.p, self.P
        mask = (1 << self.par_bits[t]) - 1
        state = 0
        for w in self.words_of(msg_bits):
            vec = state | (w << P)
            nxt = self.eval_rows(self.enc_step, vec)
            state = sum(b << k for k, b in enumerate(nxt)) & mask
        # First parity word from the state; the following ones from ENC_PAR.
        par = self.eval_rows(self.enc_par0, state)
        out = []
        for i in range(self.par_words[t]):
            word = sum(b << k for k, b in enumerate(par))
            out += [(word >> serial_to_lane(sidx)) & 1 for sidx in range(p)]
            vec = state | (word << P)
            par = self.eval_rows(self.enc_par, vec)
            nxt = self.eval_rows(self.enc_step, vec)
            state = sum(b << k for k, b in enumerate(nxt)) & mask
        return out[:self.par_bits[t]]

    def model_encode_blocks(self, msg_bits, t):
        """The lane's encoder as built: block chain for the step; every parity word from the
        registered (t-masked) state through ENC_PAR0, and the step driven by that word gives
        the next state."""
        p, P = self.p, self.P
        mask = (1 << self.par_bits[t]) - 1
        state = 0
        for w in self.words_of(msg_bits):
            state = self.blocks_step(state | (w << P)) & mask
        out = []
        for i in range(self.par_words[t]):
            par = self.eval_rows(self.enc_par0, state)
            word = sum(b << k for k, b in enumerate(par))
            out += [(word >> serial_to_lane(sidx)) & 1 for sidx in range(p)]
            state = self.blocks_step(state | (word << P)) & mask
        return out[:self.par_bits[t]]

    def model_syndromes(self, bits, t):
        m, p = self.m, self.p
        res = [0] * self.tmax
        for w in self.words_of(bits):
            for j in range(t):
                d, o = self.degs[j], self.off[j]
                vec = res[j] | (w << m)
                nb = self.eval_rows(self.syn_step[o:o + d], vec)
                res[j] = sum(b << k for k, b in enumerate(nb))
        syn = []
        for e in range(1, 2 * t + 1):
            a = (e & -e).bit_length() - 1
            j = ((e >> a) - 1) // 2
            odd = sum(b << r for r, b in enumerate(self.eval_rows(self.bt[j], res[j])))
            syn.append(sum(b << r for r, b in enumerate(self.eval_rows(self.frob[a], odd))))
        return syn

    # ---- cross-checks against galois ---------------------------------------------------------
    def check(self, msg_len):
        GF2 = galois.GF(2)
        rng = np.random.default_rng(SEED)
        for _ in range(32):
            vec = int(rng.integers(0, 2, self.nin).dot(1 << np.arange(self.nin, dtype=object)))
            flat = self.eval_rows(self.enc_step, vec)
            if self.blocks_step(vec) != sum(b << k for k, b in enumerate(flat)):
                fail(f"{self.name}: block-chain step differs from the flattened step")
        n = 2**self.m - 1
        for t in range(1, self.tmax + 1):
            if self.par_bits[t] != sum(len(coset(2 * i - 1, n)) for i in range(1, t + 1)):
                fail(f"{self.name}: parity length at t={t}")
        for t in self.bch_ts:
            g = galois.Poly([1], field=GF2)
            for j in range(t):
                g = g * galois.Poly(self.polys[j][::-1], field=GF2)
            bch = galois.BCH(n, d=2 * t + 1, extension_field=self.GF)
            if g != bch.generator_poly:
                fail(f"{self.name}: product of minimal polynomials differs from galois.BCH "
                     f"generator polynomial at t={t}")
            if bch.n - bch.k != self.par_bits[t]:
                fail(f"{self.name}: galois.BCH parity length {bch.n - bch.k} at t={t}")
            k_short = msg_len
            msg = rng.integers(0, 2, k_short)
            cw = bch.encode(GF2(msg))
            ref_par = [int(x) for x in cw[k_short:]]
            if self.model_encode(list(msg), t) != ref_par:
                fail(f"{self.name}: matrix encoder parity differs from galois.BCH at t={t}")
            if self.model_encode_blocks(list(msg), t) != ref_par:
                fail(f"{self.name}: block-chain encoder parity differs from galois.BCH at t={t}")
            # Syndromes of a codeword with errors, padded at the low-degree end.
            rx = [int(x) for x in cw]
            for pos in rng.choice(len(rx), size=t, replace=False):
                rx[pos] ^= 1
            pad = (-len(rx)) % self.p
            padded = rx + [0] * pad
            syn = self.model_syndromes(padded, t)
            rpoly = galois.Poly(padded, field=self.GF)
            ref = [int(rpoly(self.alpha**e)) for e in range(1, 2 * t + 1)]
            if syn != ref:
                fail(f"{self.name}: matrix syndromes differ from galois at t={t}")
            zero = self.model_syndromes(list(cw) + [0] * pad, t)
            if any(zero):
                fail(f"{self.name}: a codeword has nonzero syndromes at t={t}")
            print(f"gen_bch_tables: {self.name} t={t}: generator, parity and syndromes match")


def hex_rows(width, rows, indent):
    """One row per element, as a concatenation of CHUNK_BITS-bit literals (most significant
    first) when wider than CHUNK_BITS; the layout is the one verible-verilog-format keeps."""
    lines = []
    for ri, r in enumerate(rows):
        chunks = []
        lo = 0
        while lo < width:
            w = min(CHUNK_BITS, width - lo)
            chunks.append((w, (r >> lo) & ((1 << w) - 1)))
            lo += w
        chunks.reverse()
        parts = [f"{w}'h{v:0{(w + 3) // 4}x}" for w, v in chunks]
        sep = "," if ri + 1 < len(rows) else ""
        joined = f"{indent}{{{', '.join(parts)}}}{sep}"
        if len(parts) == 1:
            lines.append(f"{indent}{parts[0]}{sep}")
        elif len(joined) <= 100:
            lines.append(joined)
        else:
            lines.append(f"{indent}{{")
            for qi, q in enumerate(parts):
                lines.append(f"{indent}  {q}{',' if qi + 1 < len(parts) else ''}")
            lines.append(f"{indent}}}{sep}")
    return lines


def int_list(vals, indent):
    return [f"{indent}{v}{',' if i + 1 < len(vals) else ''}" for i, v in enumerate(vals)]


def table(decl, elem_lines):
    """decl = '  localparam ... NAME[N] = '; one line when it fits 100 columns (as
    verible-verilog-format joins it), else one element per line."""
    flat = [x.strip().rstrip(",") for x in elem_lines]
    one = decl + "'{" + ", ".join(flat) + "};"
    if len(one) <= 100 and all(not x.startswith("{") and x != "}" for x in flat):
        return [one]
    return [decl + "'{"] + elem_lines + ["  };"]


def emit(fields):
    o = []
    header = """\
// Generated by rtl/codec/gen_bch_tables.py; do not edit.
// idn_bch_tables_pkg: constant tables of the combined BCH encoder and syndrome lane
// (idn_bch_encsyn): GF(2^14), p = 64, t <= 72 (suffix M14); GF(2^13), p = 16, t <= 8
// (suffix M13). Stage j is the sub-LFSR of the minimal polynomial M(2j+1); its state bits
// are STAGE_OFF[j] .. STAGE_OFF[j] + STAGE_DEG[j] - 1 of the lane state.
// Matrix rows are used as ^(vector & ROW). Lane-bit columns are in lane-word bit order
// (serial bit s of a word is lane bit 8 (s / 8) + 7 - s % 8, byte 0 bit 7 first).
//   ENC_BLK: the encode step as a chain of ENC_BLOCKS blocks of consecutive stages, block i
//     at rows i ENC_BLK_W ..: over {block state (columns p..), feedback word a_in (columns
//     0..p-1)}, a_in of block 0 the lane word; rows 0..p-1 give a_out (the cascade's
//     running feedback after the block's last stage at each bit step, the next block's
//     a_in), rows p.. the block's next state (its state bits start at ENC_BLK_OFF[i],
//     ENC_BLK_BITS[i] of them).
//   ENC_PAR0: parity word (row = lane bit) from a state: the first one from the state
//     after the message, each further one from the unmasked output of the step that the
//     previous parity word drives.
//   SYN_STEP: next residue bit from {lane word, own stage state} (columns m.., 0..).
//   BT: basis transformer of stage j; bits [m r +: m] = row r, bit r of S(2j+1) over
//     the residue bits.
//   FROB: x -> x^(2^a) (squaring applied a times); bits [m r +: m] = row r over x.
//   PAR_BITS, PAR_WORDS, PAR_LAST: P(t), ceil(P(t)/p), bits used in the final word."""
    o += header.split("\n")
    o.append("package idn_bch_tables_pkg;")
    o.append("")
    for f in fields:
        N = f.name
        o.append(f"  // ---- GF(2^{f.m}), primitive polynomial 0x{f.prim:X}, p = {f.p}, "
                 f"t_max = {f.tmax} ----")
        o.append(f"  localparam int unsigned GF_M_{N} = {f.m};")
        o.append(f"  localparam int unsigned GF_POLY_{N} = 32'h{f.prim:X};")
        o.append(f"  localparam int unsigned LANE_{N} = {f.p};")
        o.append(f"  localparam int unsigned T_MAX_{N} = {f.tmax};")
        o.append(f"  localparam int unsigned P_MAX_{N} = {f.P};")
        o.append(f"  localparam int unsigned ENC_BLOCKS_{N} = {f.blocks};")
        o.append(f"  localparam int unsigned ENC_BLK_W_{N} = {f.blk_w};")
        o.append(f"  localparam int unsigned SYN_IN_W_{N} = {f.m + f.p};")
        o.append(f"  localparam int unsigned FROB_N_{N} = {f.amax + 1};")
        o.append("")
        o.append(f"  // Minimal polynomials M(2j+1), bit k = coefficient of x^k.")
        mp = [sum(b << k for k, b in enumerate(c)) for c in f.polys]
        o += table(f"  localparam logic [{f.m}:0] MINPOLY_{N}[{f.tmax}] = ",
                   int_list([f"{f.m + 1}'h{v:x}" for v in mp], IND))
        for tn, vals in (("STAGE_DEG", f.degs), ("STAGE_OFF", f.off[:-1]),
                         ("PAR_BITS", f.par_bits), ("PAR_WORDS", f.par_words),
                         ("PAR_LAST", f.par_last), ("ENC_BLK_OFF", f.blk_off),
                         ("ENC_BLK_BITS", f.blk_bits)):
            o += table(f"  localparam int unsigned {tn}_{N}[{len(vals)}] = ", int_list(vals, IND))
        o.append("")
        for tn, w, rows in (("ENC_BLK", f.blk_w, f.enc_blk), ("ENC_PAR0", f.P, f.enc_par0),
                            ("SYN_STEP", f.m + f.p, f.syn_step)):
            ones = sum(bin(r).count("1") for r in rows)
            o.append(f"  // {len(rows)} rows, {ones} ones.")
            o += table(f"  localparam logic [{w - 1}:0] {tn}_{N}[{len(rows)}] = ",
                       hex_rows(w, rows, IND))
        for tn, mats in (("BT", f.bt), ("FROB", f.frob)):
            o += table(f"  localparam logic [{f.m * f.m - 1}:0] {tn}_{N}[{len(mats)}] = ",
                       hex_rows(f.m * f.m, [sum(r << (f.m * i) for i, r in enumerate(rows))
                                            for rows in mats], IND))
        o.append("")
    o.append("endpackage")
    return "\n".join(o) + "\n"


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(here, "idn_bch_tables_pkg.sv")
    fields = []
    for name, m, prim, p, tmax, ts, blocks in FIELDS:
        f = Field(name, m, prim, p, tmax, ts, blocks)
        f.build()
        sector_bytes = 1024 if m == 14 else 512
        f.check(8 * (sector_bytes + 12 + 4))
        fields.append(f)
    with open(out, "w", encoding="ascii") as fh:
        fh.write(emit(fields))
    print(f"gen_bch_tables: wrote {out}")


if __name__ == "__main__":
    main()
