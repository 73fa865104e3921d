// idn_unit_bch_encsyn: synthesis wrapper of one codec lane's encoder and syndrome unit
// (idn_bch_encsyn) in the configuration of idn_unit_pkg, with flat ports for the flow: the
// receive banks of the lane's channels are packed vectors, one entry per bank.
// Wiring only.
module idn_unit_bch_encsyn
  import idn_unit_pkg::*;
#(
    localparam int unsigned BANKS  = CFG.num_channels / CFG.codec_lanes,
    localparam int unsigned BANK_W = idn_cfg_pkg::clog2_min1(BANKS)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Sector start (encode)
    input  logic                                                    start_valid_i,
    output logic                                                    start_ready_o,
    input  logic [idn_cfg_pkg::T_BITS-1:0]                          start_t_i,
    // Message words
    input  logic                                                    in_valid_i,
    output logic                                                    in_ready_o,
    input  logic [      CFG.lane_bits-1:0]                          in_data_i,
    input  logic                                                    in_last_i,
    // Parity words
    output logic                                                    par_valid_o,
    input  logic                                                    par_ready_i,
    output logic [      CFG.lane_bits-1:0]                          par_data_o,
    output logic                                                    par_last_o,
    // Receive streams, one per state bank
    input  logic [              BANKS-1:0]                          rx_valid_i,
    output logic [              BANKS-1:0]                          rx_ready_o,
    input  logic [              BANKS-1:0][      CFG.lane_bits-1:0] rx_data_i,
    input  logic [              BANKS-1:0]                          rx_first_i,
    input  logic [              BANKS-1:0]                          rx_last_i,
    input  logic [              BANKS-1:0][idn_cfg_pkg::T_BITS-1:0] rx_t_i,
    // Syndromes and their bank
    output logic                                                    syn_valid_o,
    input  logic                                                    syn_ready_i,
    output syn_t                                                    syn_o,
    output logic [             BANK_W-1:0]                          syn_bank_o
);

  logic                           bank_valid[BANKS];
  logic                           bank_ready[BANKS];
  logic [      CFG.lane_bits-1:0] bank_data [BANKS];
  logic                           bank_first[BANKS];
  logic                           bank_last [BANKS];
  logic [idn_cfg_pkg::T_BITS-1:0] bank_t    [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign bank_valid[b] = rx_valid_i[b];
    assign bank_data[b]  = rx_data_i[b];
    assign bank_first[b] = rx_first_i[b];
    assign bank_last[b]  = rx_last_i[b];
    assign bank_t[b]     = rx_t_i[b];
    assign rx_ready_o[b] = bank_ready[b];
  end

  idn_bch_encsyn #(
      .CFG  (CFG),
      .syn_t(syn_t)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_t_i    (start_t_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready_o),
      .in_data_i    (in_data_i),
      .in_last_i    (in_last_i),
      .par_valid_o  (par_valid_o),
      .par_ready_i  (par_ready_i),
      .par_data_o   (par_data_o),
      .par_last_o   (par_last_o),
      .rx_valid_i   (bank_valid),
      .rx_ready_o   (bank_ready),
      .rx_data_i    (bank_data),
      .rx_first_i   (bank_first),
      .rx_last_i    (bank_last),
      .rx_t_i       (bank_t),
      .syn_valid_o  (syn_valid_o),
      .syn_ready_i  (syn_ready_i),
      .syn_o        (syn_o),
      .syn_bank_o   (syn_bank_o)
  );

endmodule
