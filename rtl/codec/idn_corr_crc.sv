// idn_corr_crc: CRC-32 change of one Chien root group for the correction unit. The CRC is
// linear in the error pattern: the change of a group's mask at group index g is the mask
// as a polynomial times x^e mod G (e from g: the distance of the group's last bit to the
// end of the CRC-covered message), taken as the carry-less product of the mask and the
// constant TAB[g] = x^e mod G (prod_o), then reduced with RED[k] = x^k mod G (delta_o).
// Only the CRC-covered bits of the mask count (the CRC field and parity do not).
// Latency: combinational, two independent paths (grp_i/mask_i -> prod_o, prod_i ->
// delta_o): the correction unit registers the product between them.
// Handshakes: none.
module idn_corr_crc #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG    = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           P      = CFG.chien_par,
    localparam int unsigned           CRC_W  = 8 * idn_cfg_pkg::CRC_BYTES,
    localparam int unsigned           PROD_W = P + CRC_W - 1,
    localparam int unsigned           GRP_W  = 16 - idn_cfg_pkg::clog2_min1(P)
) (
    // Group index and root mask (bit k: codeword bit g P + k)
    input  logic [ GRP_W-1:0] grp_i,
    input  logic [     P-1:0] mask_i,
    // Carry-less product of the CRC-covered mask and the group's table entry
    output logic [PROD_W-1:0] prod_o,
    // Product to reduce, and the CRC change
    input  logic [PROD_W-1:0] prod_i,
    output logic [ CRC_W-1:0] delta_o
);

  localparam int unsigned BYTE_BITS = 8;
  localparam int unsigned CRC_POLY = 32'h04C1_1DB7;  // x^32 implied
  localparam int unsigned L = BYTE_BITS * (CFG.sector_bytes + CFG.meta_bytes);  // CRC-covered
  localparam int unsigned NGRP = (L + P - 1) / P;  // groups with CRC-covered bits
  localparam int TAB_E_LAST = int'(L + CRC_W) - int'(NGRP * P);  // exponent of the last group

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_corr_crc: invalid configuration");
  end
  if (CRC_W != 32 || P < BYTE_BITS) begin : gen_width_check
    $error("idn_corr_crc: CRC-32 and groups of whole bytes only");
  end
  if ((L % P) != 0 && (L % P) + CRC_W < P) begin : gen_crc_group_check
    $error("idn_corr_crc: the last CRC-covered group needs a negative CRC exponent");
  end

  // ---------------------------------------------------------------------------------------
  // CRC constants: TAB[g] = x^(L + 32 - P - g P) mod G, RED[k] = x^k mod G.
  // ---------------------------------------------------------------------------------------
  typedef logic [NGRP-1:0][CRC_W-1:0] tab_t;
  typedef logic [PROD_W-1:0][CRC_W-1:0] red_t;

  function automatic logic [CRC_W-1:0] crc_xmod(input logic [CRC_W-1:0] v);
    return {v[CRC_W-2:0], 1'b0} ^ (v[CRC_W-1] ? CRC_W'(CRC_POLY) : CRC_W'(0));
  endfunction

  // From the last group (smallest exponent) down to group 0, P steps of x per group.
  function automatic tab_t crc_tab();
    tab_t             r;
    logic [CRC_W-1:0] v;
    v = CRC_W'(1);
    for (int k = 0; k < TAB_E_LAST; k++) begin
      v = crc_xmod(v);
    end
    for (int g = NGRP - 1; g >= 0; g--) begin
      r[g] = v;
      for (int unsigned s = 0; s < P; s++) begin
        v = crc_xmod(v);
      end
    end
    return r;
  endfunction

  function automatic red_t crc_red();
    red_t             r;
    logic [CRC_W-1:0] v;
    v = CRC_W'(1);
    for (int unsigned k = 0; k < PROD_W; k++) begin
      r[k] = v;
      v    = crc_xmod(v);
    end
    return r;
  endfunction

  localparam tab_t CRC_TAB = crc_tab();
  localparam red_t CRC_RED = crc_red();

  logic [P-1:0] msg_mask;
  logic [P-1:0] poly;
  logic [CRC_W-1:0] tab;

  for (genvar k = 0; k < P; k++) begin : gen_msg_mask
    // Bit k of group g is codeword bit g P + k; it is CRC-covered below L.
    assign msg_mask[k] = mask_i[k] &&
        ((32'(grp_i) < L / P) || ((32'(grp_i) == L / P) && (k < (L % P))));
    // The mask as a polynomial: bit k is the coefficient of x^(P-1-k).
    assign poly[P-1-k] = msg_mask[k];
  end

  // Table entry of the group: an AND-OR select over the group index.
  always_comb begin
    tab = '0;
    for (int unsigned g = 0; g < NGRP; g++) begin
      if (32'(grp_i) == g) begin
        tab = tab | CRC_TAB[g];
      end
    end
  end

  // Carry-less product of the mask polynomial and the table entry.
  always_comb begin
    prod_o = '0;
    for (int unsigned b = 0; b < CRC_W; b++) begin
      if (tab[b]) begin
        prod_o = prod_o ^ (PROD_W'(poly) << b);
      end
    end
  end

  for (genvar r = 0; r < CRC_W; r++) begin : gen_reduce
    logic [PROD_W-1:0] red_mask;
    for (genvar k = 0; k < PROD_W; k++) begin : gen_red_bit
      if (k < CRC_W) begin : gen_low
        assign red_mask[k] = (k == r);
      end else begin : gen_high
        assign red_mask[k] = CRC_RED[k][r];
      end
    end
    assign delta_o[r] = ^(prod_i & red_mask);
  end

endmodule
