// idn_seq_op_enc: bus-operation encoder of one channel, after the bus multiplexer, so the
// lookups that every die context would otherwise repeat are made once per channel. The
// die contexts send a command as its opcode table index, a sector's data transfer with
// len idn_seq_pkg::LEN_PITCH, a column address cycle with len LEN_COL_LO or LEN_COL_HI,
// and a feature write with the retry table entry plus one in feat_data, zero for the
// default (idn_seq_pkg::FEAT_DEFAULT); a data transfer carries the page's scrambler seed.
// The encoder puts in the opcode, the sector pitch sector_pitch(t), the column byte of the
// op's sector (sector * sector_pitch(t), from a constant table indexed by t and sector: no
// multiplier), the scrambler state at the sector's first byte (the page seed advanced 8
// steps per byte of the column) and the feature parameters from the registers. A t above
// t_max (a raw command's t is not checked) takes t_max's pitch. Other fields pass as sent.
// Latency: combinational (the channel's register slice follows).
// Handshakes: none (a function of the op).
module idn_seq_op_enc #(
    parameter idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   phy_op_t = logic
) (
    // Registers
    input  idn_enc_pkg::idn_regs_t regs_i,
    // Op from the bus multiplexer, and encoded
    input  phy_op_t                op_i,
    output phy_op_t                op_o
);

  import idn_enc_pkg::*;

  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_ENTRIES = 1 << idn_cfg_pkg::T_BITS;
  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned SEC_BITS = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned LEN_BITS = 16;
  localparam int unsigned COL_BITS = 16;
  localparam int unsigned LFSR_BITS = 16;
  localparam int unsigned BYTE_BITS = 8;
  // The scrambler's LFSR (idn_scrambler): one step s = {s[14:0], s[15]^s[14]^s[12]^s[3]}.
  // Its shifted-in bits follow a(n+16) = a(n) ^ a(n+1) ^ a(n+3) ^ a(n+12), so the step
  // matrix M has the characteristic polynomial x^16 + x^12 + x^3 + x + 1 (the reciprocal of
  // the feedback polynomial x^16 + x^15 + x^13 + x^4 + 1), and by Cayley-Hamilton
  // M^n = sum of c_k M^k (k < 16) with c(x) = x^n mod that polynomial.
  localparam logic [LFSR_BITS:0] SCR_CHAR_POLY = 17'h1100B;
  localparam int unsigned TAP_0 = 15;
  localparam int unsigned TAP_1 = 14;
  localparam int unsigned TAP_2 = 12;
  localparam int unsigned TAP_3 = 3;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_op_enc: invalid configuration");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_op_enc: phy_op_t must be overridden");
  end
  if (SECTORS != (1 << SEC_BITS)) begin : gen_sector_check
    $error("idn_seq_op_enc: the column table needs page_sectors = 2^sector_bits");
  end

  typedef logic [T_ENTRIES-1:0][LEN_BITS-1:0] pitch_table_t;

  // Bytes of a sector on a packed page at capability t: sector_pitch(t), a constant table.
  function automatic pitch_table_t pitch_table();
    pitch_table_t table_v;
    for (int unsigned t = 0; t < T_ENTRIES; t++) begin
      table_v[t] = LEN_BITS'(idn_cfg_pkg::sector_pitch(CFG, (t <= T_MAX) ? t : T_MAX));
    end
    return table_v;
  endfunction

  localparam pitch_table_t PITCH = pitch_table();

  // Column of sector s at capability t: s * sector_pitch(t), a constant table indexed by
  // {t, s} (built from the pitch table, so each pitch is computed once at elaboration).
  function automatic logic [T_ENTRIES*SECTORS-1:0][COL_BITS-1:0] column_table(
      input pitch_table_t pitch);
    logic [T_ENTRIES*SECTORS-1:0][COL_BITS-1:0] table_v;
    for (int unsigned t = 0; t < T_ENTRIES; t++) begin
      for (int unsigned s = 0; s < SECTORS; s++) begin
        table_v[t*SECTORS+s] = COL_BITS'(s * 32'(pitch[t]));
      end
    end
    return table_v;
  endfunction

  typedef logic [LFSR_BITS-1:0] lfsr_t;

  // a(x) b(x) mod SCR_CHAR_POLY, polynomials of degree below 16.
  function automatic lfsr_t poly_mulmod(input lfsr_t a, input lfsr_t b);
    logic [2*LFSR_BITS-1:0] prod;
    prod = '0;
    for (int unsigned i = 0; i < LFSR_BITS; i++) begin
      if (b[i]) begin
        prod = prod ^ ((2 * LFSR_BITS)'(a) << i);
      end
    end
    for (int i = 2 * LFSR_BITS - 1; i >= LFSR_BITS; i--) begin
      if (prod[i]) begin
        prod = prod ^ ((2 * LFSR_BITS)'(SCR_CHAR_POLY) << (i - LFSR_BITS));
      end
    end
    return prod[LFSR_BITS-1:0];
  endfunction

  // x^n mod SCR_CHAR_POLY.
  function automatic lfsr_t poly_xpow(input int unsigned n);
    lfsr_t result;
    lfsr_t base;
    int unsigned rest;
    result = lfsr_t'(1);
    base   = lfsr_t'(2);
    rest   = n;
    while (rest != 0) begin
      if (rest[0]) begin
        result = poly_mulmod(result, base);
      end
      base = poly_mulmod(base, base);
      rest = rest >> 1;
    end
    return result;
  endfunction

  // Coefficients c of the jump over the column of sector s at capability t: M^n with
  // n = 8 * s * sector_pitch(t) LFSR steps, indexed by {t, s} like the column table.
  function automatic logic [T_ENTRIES*SECTORS-1:0][LFSR_BITS-1:0] jump_table(
      input pitch_table_t pitch);
    logic [T_ENTRIES*SECTORS-1:0][LFSR_BITS-1:0] table_v;
    lfsr_t sector_jump;
    lfsr_t acc;
    for (int unsigned t = 0; t < T_ENTRIES; t++) begin
      sector_jump = poly_xpow(BYTE_BITS * 32'(pitch[t]));
      acc = lfsr_t'(1);
      for (int unsigned s = 0; s < SECTORS; s++) begin
        table_v[t*SECTORS+s] = acc;
        acc = poly_mulmod(acc, sector_jump);
      end
    end
    return table_v;
  endfunction

  localparam logic [T_ENTRIES*SECTORS-1:0][COL_BITS-1:0] COLUMN = column_table(PITCH);
  localparam logic [T_ENTRIES*SECTORS-1:0][LFSR_BITS-1:0] JUMP = jump_table(PITCH);

  // Scrambler state at the op's sector: sum of c_k M^k seed (M^k seed: k LFSR steps).
  lfsr_t jump_c;
  lfsr_t sector_seed;

  assign jump_c = JUMP[{op_i.t, op_i.sector}];

  always_comb begin : seed_jump
    lfsr_t stepped;
    logic  feedback;
    sector_seed = '0;
    stepped     = op_i.seed;
    for (int unsigned k = 0; k < LFSR_BITS; k++) begin
      if (jump_c[k]) begin
        sector_seed = sector_seed ^ stepped;
      end
      feedback = stepped[TAP_0] ^ stepped[TAP_1] ^ stepped[TAP_2] ^ stepped[TAP_3];
      stepped  = {stepped[LFSR_BITS-2:0], feedback};
    end
  end

  logic [         4:0] feat_entry;
  logic [COL_BITS-1:0] col;

  assign feat_entry = op_i.feat_data[4:0];
  assign col        = COLUMN[{op_i.t, op_i.sector}];

  always_comb begin : encode
    op_o = op_i;
    unique case (op_i.kind)
      POP_CMD: op_o.byte_val = regs_i.opcode[op_i.byte_val[idn_seq_pkg::OPC_IDX_BITS-1:0]];
      POP_ADDR: begin
        // The column marker is consumed here: an address op leaves with len zero.
        op_o.len = '0;
        if (op_i.len == idn_seq_pkg::LEN_COL_LO) begin
          op_o.byte_val = col[7:0];
        end else if (op_i.len == idn_seq_pkg::LEN_COL_HI) begin
          op_o.byte_val = col[15:8];
        end
      end
      POP_DOUT, POP_DIN: begin
        op_o.seed = sector_seed;
        if (op_i.len == idn_seq_pkg::LEN_PITCH) begin
          op_o.len = PITCH[op_i.t];
        end
      end
      POP_FEAT: begin
        op_o.feat_data = (feat_entry == idn_seq_pkg::FEAT_DEFAULT) ? regs_i.retry_default :
                         regs_i.retry_table[4'(feat_entry - 1'b1)];
      end
      default: op_o = op_i;
    endcase
  end

  // Register fields and op fields the encoder passes without looking at them.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, op_i.feat_data};

endmodule
