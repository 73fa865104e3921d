// idn_buf_bank: one bank of the sector buffer. Round-robin arbitration among the ports
// whose queue head targets this bank, a request register, and one idn_ram_1p of ROWS
// words, each stored with the check bits of a SECDED code (idn_secded_enc on the write,
// idn_secded_dec on the read). Every cycle the bank takes at most one request, so the bank
// never stalls and the path from grant to read data is fixed.
// Latency: grant in cycle k (combinational from req_i), RAM access in k+1, read data and
// rd_valid_o/rd_port_o in k+2, with ecc_corr_o (a single-bit error was corrected in
// rdata_o) and ecc_err_o (a double-bit error: rdata_o is not to be trusted), each a
// one-cycle pulse with its read. Writes return nothing.
// Fairness: a port that keeps a request waits at most NUM_PORTS-1 grants of this bank.
module idn_buf_bank #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_PORTS  = 2,
    parameter  int unsigned           ROWS       = 64,
    parameter  type                   bank_req_t = logic,
    localparam int unsigned           DATA_BITS  = CFG.axi_data_bits,
    localparam int unsigned           PORT_BITS  = (NUM_PORTS <= 2) ? 1 : $clog2(NUM_PORTS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Port queue heads
    input  logic      [NUM_PORTS-1:0] req_i,
    input  bank_req_t                 head_i    [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] gnt_o,
    // Read data, with its buffer ECC result (pulses with rd_valid_o)
    output logic                      rd_valid_o,
    output logic      [PORT_BITS-1:0] rd_port_o,
    output logic      [DATA_BITS-1:0] rdata_o,
    output logic                      ecc_corr_o,
    output logic                      ecc_err_o
);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_buf_bank: invalid configuration");
  end
  if ($bits(bank_req_t) <= 1) begin : gen_type_check
    $error("idn_buf_bank: bank_req_t must be overridden");
  end

  localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS);
  localparam int unsigned WORD_BITS = DATA_BITS + CHECK_BITS;

  logic      [ PORT_BITS-1:0] gnt_idx;
  logic                       gnt_valid;
  bank_req_t                  sel_req;

  // Request register (control: valid, port; datapath: the request).
  logic                       acc_valid_q;
  logic      [ PORT_BITS-1:0] acc_port_q;
  bank_req_t                  acc_req_q;
  logic                       rd_valid_q;
  logic      [ PORT_BITS-1:0] rd_port_q;
  // Stored words: {check bits, data}.
  logic      [CHECK_BITS-1:0] wr_check;
  logic      [ WORD_BITS-1:0] ram_rdata;
  logic                       rd_corr;
  logic                       rd_err;

  idn_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ack_i  (gnt_valid),
      .gnt_o  (gnt_o),
      .idx_o  (gnt_idx),
      .valid_o(gnt_valid)
  );

  // One-hot AND-OR select of the granted head.
  always_comb begin
    sel_req = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (gnt_o[p]) begin
        sel_req = sel_req | head_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_port_q  <= '0;
      rd_valid_q  <= 1'b0;
      rd_port_q   <= '0;
    end else begin
      acc_valid_q <= gnt_valid;
      acc_port_q  <= gnt_idx;
      rd_valid_q  <= acc_valid_q && !acc_req_q.we;
      rd_port_q   <= acc_port_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      acc_req_q <= sel_req;
    end
  end

  // Check bits of the write data, computed after the request register so the arbiter's
  // select and the encoder's XOR trees sit in different cycles.
  idn_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_ecc_enc (
      .data_i (acc_req_q.wdata),
      .check_o(wr_check)
  );

  idn_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(WORD_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (acc_valid_q),
      .we_i   (acc_req_q.we),
      .addr_i (acc_req_q.row),
      .wdata_i({wr_check, acc_req_q.wdata}),
      .rdata_o(ram_rdata)
  );

  // The RAM holds its read data between reads, so the decoder's flags are qualified by
  // the read's valid to give one pulse per read.
  idn_secded_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_ecc_dec (
      .data_i (ram_rdata[DATA_BITS-1:0]),
      .check_i(ram_rdata[WORD_BITS-1:DATA_BITS]),
      .data_o (rdata_o),
      .corr_o (rd_corr),
      .err_o  (rd_err)
  );

  assign rd_valid_o = rd_valid_q;
  assign rd_port_o  = rd_port_q;
  assign ecc_corr_o = rd_valid_q && rd_corr;
  assign ecc_err_o  = rd_valid_q && rd_err;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_o));
  assert_gnt_to_requester :
  assert property (@(posedge clk_i) (gnt_o & ~req_i) == '0);
  assert_row_in_range :
  assert property (@(posedge clk_i) acc_valid_q |-> (32'(acc_req_q.row) < ROWS));
  assert_ecc_flags_only_with_read :
  assert property (@(posedge clk_i) (ecc_corr_o || ecc_err_o) |-> rd_valid_o);
  assert_ecc_flags_exclusive :
  assert property (@(posedge clk_i) !(ecc_corr_o && ecc_err_o));
`endif

endmodule
