// idn_secded_wide_props: proof wrapper of the buffer words' SECDED code (idn_secded_enc,
// idn_secded_dec) at a width where one proof over free data and free flip positions does
// not finish (512 data bits), split into three parts that do (the formal proofs chapter,
// "idn_secded_wide"). S(w) = enc(w.data) ^ w.check is the syndrome of a stored word
// w (all check bits, the overall parity bit included); e_p is the word with only bit p set.
//   PART_LIN   for free w and every position p in [LO, HI): S(w ^ e_p) == S(w) ^ S(e_p).
//   PART_SYN   for free w: the decoder reads w as it reads {check S(w), data 0}: the same
//              corr_o and err_o, and data_o ^ w.data equal to that word's data_o.
//   PART_PAT   idn_secded_props with data 0: the all-zero word decodes clean; e_a decodes
//              to data 0 with corr_o and not err_o; e_a ^ e_b (a != b) gives err_o and not
//              corr_o; a and b free.
// With a codeword c = {enc(d), d}, S(c) = 0, so S(c ^ e) = S(e) for e = e_a or e_a ^ e_b
// (PART_LIN once or twice), the decoder reads c ^ e as it reads {S(e), 0}, hence as it reads
// e (PART_SYN twice), and PART_PAT gives the flags and data_o = d. Under FORMAL the checks
// are immediate assertions, a generate loop over the constant positions of PART_LIN; in
// simulation the same properties are concurrent SVA with the position a free input.
module idn_secded_wide_props #(
    parameter  int unsigned DATA_BITS  = 512,
    parameter  int unsigned PART       = 0,
    parameter  int unsigned LO         = 0,
    parameter  int unsigned HI         = 1,
    localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS),
    localparam int unsigned WORD_BITS  = DATA_BITS + CHECK_BITS,
    localparam int unsigned POS_BITS   = $clog2(WORD_BITS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // Free stored word (PART_LIN, PART_SYN).
    input logic [ DATA_BITS-1:0] data_i,
    input logic [CHECK_BITS-1:0] check_i,
    // Free flip positions (PART_PAT; PART_LIN in simulation).
    input logic [  POS_BITS-1:0] pos_a_i,
    input logic [  POS_BITS-1:0] pos_b_i
);
  localparam int unsigned PART_LIN = 0;
  localparam int unsigned PART_SYN = 1;
  localparam int unsigned PART_PAT = 2;

  if (PART > PART_PAT) begin : gen_part_check
    $error("idn_secded_wide_props: PART must be 0 (lin), 1 (syn) or 2 (pat)");
  end
  if (LO >= HI || HI > WORD_BITS) begin : gen_range_check
    $error("idn_secded_wide_props: need LO < HI <= WORD_BITS");
  end

  logic [CHECK_BITS-1:0] enc_w;
  logic [CHECK_BITS-1:0] syn_w;
  logic                  unused_inputs;

  idn_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc_w (
      .data_i (data_i),
      .check_o(enc_w)
  );

  assign syn_w = enc_w ^ check_i;

  // ------------------------------------------------------------------------------------
  // PART_LIN: the syndrome of a word with one more flipped bit.
  // ------------------------------------------------------------------------------------
  if (PART == PART_LIN) begin : gen_lin
`ifdef FORMAL
    assign unused_inputs = ^{pos_a_i, pos_b_i, clk_i, rst_ni};
    for (genvar p = LO; p < HI; p++) begin : gen_pos
      localparam logic [WORD_BITS-1:0] FLIP = WORD_BITS'(1) << p;
      logic [CHECK_BITS-1:0] enc_f;
      logic [CHECK_BITS-1:0] enc_e;
      logic [CHECK_BITS-1:0] syn_f;
      logic [CHECK_BITS-1:0] syn_e;
      idn_secded_enc #(
          .DATA_BITS(DATA_BITS)
      ) u_enc_f (
          .data_i (data_i ^ FLIP[DATA_BITS-1:0]),
          .check_o(enc_f)
      );
      idn_secded_enc #(
          .DATA_BITS(DATA_BITS)
      ) u_enc_e (
          .data_i (FLIP[DATA_BITS-1:0]),
          .check_o(enc_e)
      );
      assign syn_f = enc_f ^ check_i ^ FLIP[WORD_BITS-1:DATA_BITS];
      assign syn_e = enc_e ^ FLIP[WORD_BITS-1:DATA_BITS];
      always_comb begin
        assert_syndrome_of_one_more_flip : assert (syn_f == (syn_w ^ syn_e));
      end
    end
`else
    logic [ WORD_BITS-1:0] flip;
    logic [CHECK_BITS-1:0] enc_f;
    logic [CHECK_BITS-1:0] enc_e;
    logic                  lin_ok;
    assign unused_inputs = ^pos_b_i;
    assign flip = WORD_BITS'(1) << pos_a_i;
    idn_secded_enc #(
        .DATA_BITS(DATA_BITS)
    ) u_enc_f (
        .data_i (data_i ^ flip[DATA_BITS-1:0]),
        .check_o(enc_f)
    );
    idn_secded_enc #(
        .DATA_BITS(DATA_BITS)
    ) u_enc_e (
        .data_i (flip[DATA_BITS-1:0]),
        .check_o(enc_e)
    );
    assign lin_ok = (32'(pos_a_i) >= WORD_BITS) ||
        ((enc_f ^ check_i ^ flip[WORD_BITS-1:DATA_BITS]) ==
         (syn_w ^ enc_e ^ flip[WORD_BITS-1:DATA_BITS]));
    assert_syndrome_of_one_more_flip :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lin_ok);
`endif
  end

  // ------------------------------------------------------------------------------------
  // PART_SYN: the decoder sees a stored word only through its syndrome.
  // ------------------------------------------------------------------------------------
  if (PART == PART_SYN) begin : gen_syn
    logic [DATA_BITS-1:0] data_w;
    logic [DATA_BITS-1:0] data_s;
    logic                 corr_w;
    logic                 corr_s;
    logic                 err_w;
    logic                 err_s;
    logic                 syn_ok;
    assign unused_inputs = ^{pos_a_i, pos_b_i};
    idn_secded_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec_w (
        .data_i (data_i),
        .check_i(check_i),
        .data_o (data_w),
        .corr_o (corr_w),
        .err_o  (err_w)
    );
    idn_secded_dec #(
        .DATA_BITS(DATA_BITS)
    ) u_dec_s (
        .data_i ('0),
        .check_i(syn_w),
        .data_o (data_s),
        .corr_o (corr_s),
        .err_o  (err_s)
    );
    assign syn_ok = (corr_w == corr_s) && (err_w == err_s) && ((data_w ^ data_i) == data_s);
`ifdef FORMAL
    logic unused_clk;
    assign unused_clk = ^{clk_i, rst_ni};
    always_comb begin
      assert_decode_by_syndrome : assert (syn_ok);
    end
`else
    assert_decode_by_syndrome :
    assert property (@(posedge clk_i) disable iff (!rst_ni) syn_ok);
`endif
  end

  // ------------------------------------------------------------------------------------
  // PART_PAT: the error patterns of weight 0, 1 and 2 on the zero codeword: the full-width
  // wrapper with its data word tied to zero.
  // ------------------------------------------------------------------------------------
  if (PART == PART_PAT) begin : gen_pat
    assign unused_inputs = ^{data_i, check_i, syn_w};
    idn_secded_props #(
        .DATA_BITS(DATA_BITS)
    ) u_pat (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .data_i  ('0),
        .flip_a_i(pos_a_i),
        .flip_b_i(pos_b_i)
    );
  end

endmodule
