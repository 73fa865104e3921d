// idn_unit_bch_encsyn: synthesis wrapper of one codec lane's encoder and syndrome unit
// (idn_bch_encsyn) in the configuration of idn_unit_pkg, with flat ports for the flow.
// Wiring only.
module idn_unit_bch_encsyn
  import idn_unit_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Sector start
    input  logic                                   start_valid_i,
    output logic                                   start_ready_o,
    input  logic                                   start_enc_i,
    input  logic [        idn_cfg_pkg::T_BITS-1:0] start_t_i,
    input  logic [idn_cfg_pkg::CODEC_CTX_BITS-1:0] start_ctx_i,
    // Message or codeword words
    input  logic                                   in_valid_i,
    output logic                                   in_ready_o,
    input  logic [              CFG.lane_bits-1:0] in_data_i,
    input  logic                                   in_last_i,
    // Parity words
    output logic                                   par_valid_o,
    input  logic                                   par_ready_i,
    output logic [              CFG.lane_bits-1:0] par_data_o,
    output logic                                   par_last_o,
    // Syndromes
    output logic                                   syn_valid_o,
    input  logic                                   syn_ready_i,
    output syn_t                                   syn_o
);

  idn_bch_encsyn #(
      .CFG  (CFG),
      .syn_t(syn_t)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_enc_i  (start_enc_i),
      .start_t_i    (start_t_i),
      .start_ctx_i  (start_ctx_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready_o),
      .in_data_i    (in_data_i),
      .in_last_i    (in_last_i),
      .par_valid_o  (par_valid_o),
      .par_ready_i  (par_ready_i),
      .par_data_o   (par_data_o),
      .par_last_o   (par_last_o),
      .syn_valid_o  (syn_valid_o),
      .syn_ready_i  (syn_ready_i),
      .syn_o        (syn_o)
  );

endmodule
