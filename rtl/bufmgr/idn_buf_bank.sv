// idn_buf_bank: one bank of the sector buffer. Round-robin arbitration among the ports
// whose queue head targets this bank, a registered grant, a request register, and one
// idn_ram_1p of ROWS words, each stored with the check bits of a SECDED code
// (idn_secded_enc on the write, idn_secded_dec on the read). Every cycle the bank takes at
// most one request, so after reset the path from grant to read data is fixed.
// Scrub: from reset the bank writes every row once, row 0 to ROWS-1 in ROWS cycles, with
// zero data and its check bits, and grants nothing meanwhile; so no read ever returns a word
// that was not written since power-up, and no ECC flag comes from such a word.
// Latency: grant in cycle k (combinational from req_i; the port pops its head and holds it
// in its issue register, iss_i, in k+1), AND-OR select of the issued request with the
// registered grant in k+1, RAM access in k+2, read data and rd_valid_o/rd_port_o in k+3,
// with ecc_corr_o (a single-bit error was corrected in rdata_o) and ecc_err_o (a double-bit
// error: rdata_o is not to be trusted), each a one-cycle pulse with its read. Writes return
// nothing. The round robin and the select of the wide request sit in different cycles.
// Fairness: a port that keeps a request waits at most NUM_PORTS-1 grants of this bank.
module idn_buf_bank #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_PORTS  = 2,
    parameter  int unsigned           ROWS       = 64,
    parameter  type                   bank_req_t = logic,
    localparam int unsigned           DATA_BITS  = CFG.axi_data_bits,
    localparam int unsigned           PORT_BITS  = (NUM_PORTS <= 2) ? 1 : $clog2(NUM_PORTS),
    localparam int unsigned           ROW_BITS   = (ROWS <= 2) ? 1 : $clog2(ROWS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Port queue heads: request and grant (the grant pops the head)
    input  logic      [NUM_PORTS-1:0] req_i,
    output logic      [NUM_PORTS-1:0] gnt_o,
    // Request each port popped in the previous cycle (its issue register)
    input  bank_req_t                 iss_i     [NUM_PORTS],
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
  if (ROWS < 2) begin : gen_rows_check
    $error("idn_buf_bank: ROWS must be at least 2");
  end

  localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS);
  localparam int unsigned WORD_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(ROWS - 1);

  logic      [ NUM_PORTS-1:0] arb_req;
  logic      [ PORT_BITS-1:0] gnt_idx;
  logic                       gnt_valid;
  bank_req_t                  sel_req;
  bank_req_t                  scrub_req;

  // Registered grant (control).
  logic      [ NUM_PORTS-1:0] gnt_q;
  logic                       gnt_valid_q;
  logic      [ PORT_BITS-1:0] gnt_idx_q;
  // Scrub state (control).
  logic                       scrub_q;
  logic      [  ROW_BITS-1:0] scrub_row_q;
  // Request register (control: valid, port; datapath: the request).
  logic                       acc_load;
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

  // ---------------------------------------------------------------------------------------
  // Arbitration: no grant while the scrub runs; every grant is taken (the bank never stalls).
  // ---------------------------------------------------------------------------------------
  assign arb_req = req_i & {NUM_PORTS{!scrub_q}};

  idn_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (arb_req),
      .ack_i  (gnt_valid),
      .gnt_o  (gnt_o),
      .idx_o  (gnt_idx),
      .valid_o(gnt_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q       <= '0;
      gnt_valid_q <= 1'b0;
      gnt_idx_q   <= '0;
    end else begin
      gnt_q       <= gnt_o;
      gnt_valid_q <= gnt_valid;
      gnt_idx_q   <= gnt_idx;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scrub: one zero write per cycle from row 0 to the last row, then requests. The grant is
  // registered, so the first grant after the scrub reaches the request register one cycle
  // after the last scrub write.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q     <= 1'b1;
      scrub_row_q <= '0;
    end else if (scrub_q) begin
      if (scrub_row_q == LAST_ROW) begin
        scrub_q <= 1'b0;
      end else begin
        scrub_row_q <= scrub_row_q + 1'b1;
      end
    end
  end

  always_comb begin
    scrub_req     = '0;
    scrub_req.we  = 1'b1;
    scrub_req.row = scrub_row_q;
  end

  // ---------------------------------------------------------------------------------------
  // One-hot AND-OR select of the issued request of the granted port (registered grant),
  // or the scrub write; the two never coincide.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    sel_req = scrub_q ? scrub_req : '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      sel_req = sel_req | (iss_i[p] & {$bits(bank_req_t) {gnt_q[p]}});
    end
  end

  assign acc_load = gnt_valid_q || scrub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_port_q  <= '0;
      rd_valid_q  <= 1'b0;
      rd_port_q   <= '0;
    end else begin
      acc_valid_q <= acc_load;
      acc_port_q  <= gnt_idx_q;
      rd_valid_q  <= acc_valid_q && !acc_req_q.we;
      rd_port_q   <= acc_port_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_load) begin
      acc_req_q <= sel_req;
    end
  end

  // Check bits of the write data, computed after the request register so the select and
  // the encoder's XOR trees sit in different cycles.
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
  assert_registered_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_q));
  assert_registered_gnt_valid :
  assert property (@(posedge clk_i) gnt_valid_q == (gnt_q != '0));
  assert_no_gnt_during_scrub :
  assert property (@(posedge clk_i) scrub_q |-> (gnt_o == '0) && !gnt_valid_q);
  assert_scrub_writes_only :
  assert property (@(posedge clk_i) scrub_q |=> acc_valid_q && acc_req_q.we &&
                   (acc_req_q.wdata == '0));
  assert_scrub_row_in_range :
  assert property (@(posedge clk_i) 32'(scrub_row_q) < ROWS);
  assert_row_in_range :
  assert property (@(posedge clk_i) acc_valid_q |-> (32'(acc_req_q.row) < ROWS));
  assert_ecc_flags_only_with_read :
  assert property (@(posedge clk_i) (ecc_corr_o || ecc_err_o) |-> rd_valid_o);
  assert_ecc_flags_exclusive :
  assert property (@(posedge clk_i) !(ecc_corr_o && ecc_err_o));
`endif

endmodule
