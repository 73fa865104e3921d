// idn_buf_bank_props: proof wrapper of idn_buf_bank (one bank of the sector buffer) in the
// boot configuration with NUM_PORTS ports and ROWS rows. Keeps a reference model of the
// bank's contract (its header and the buffer manager's unit document): no grant during the
// scrub after reset (ROWS cycles), then grants one-hot, only to requesters and given
// whenever a port asks (the bank takes one request every cycle, so it never stalls); a
// port that keeps its request waits at most NUM_PORTS - 1 grants to others; a granted read
// returns three cycles later to its port, a write returns nothing; the bank selects the
// granted request from the port's issue register (modelled here) a cycle after the grant;
// the stored word that a read of the tracked row (a free input, held constant, so every row
// is covered) returns from the RAM is the last write granted to that row before the read,
// or the scrub's zero word, with the SECDED check bits of its data ({check, data}). rdata_o
// is the decoder of that word; dv/formal/idn_secded_props.sv proves that the decoder returns the data of
// such a word unflagged (a single flipped bit corrected, a double flip flagged), so the
// two proofs together give the read data. The proof states the property on the stored
// word because the check bits are an XOR relation of the data that bit-level PDR does not
// find as an invariant. The bench also checks rdata_o itself against the last write.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
module idn_buf_bank_props #(
    parameter  int unsigned NUM_PORTS  = 3,
    parameter  int unsigned ROWS       = 2,
    localparam int unsigned DATA_BITS  = idn_cfg_pkg::CFG_BOOT.axi_data_bits,
    localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS),
    localparam int unsigned WORD_BITS  = DATA_BITS + CHECK_BITS,
    localparam int unsigned ROW_BITS   = (ROWS <= 2) ? 1 : $clog2(ROWS),
    localparam int unsigned PORT_BITS  = (NUM_PORTS <= 2) ? 1 : $clog2(NUM_PORTS)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [NUM_PORTS-1:0]                req_i,
    input  logic [NUM_PORTS-1:0]                we_i,
    input  logic [NUM_PORTS-1:0][ ROW_BITS-1:0] row_i,
    input  logic [NUM_PORTS-1:0][DATA_BITS-1:0] wdata_i,
    input  logic [ ROW_BITS-1:0]                track_row_i,
    output logic [NUM_PORTS-1:0]                gnt_o,
    output logic                                rd_valid_o,
    output logic [PORT_BITS-1:0]                rd_port_o,
    output logic [DATA_BITS-1:0]                rdata_o
);

  typedef struct packed {
    logic                 we;
    logic [ROW_BITS-1:0]  row;
    logic [DATA_BITS-1:0] wdata;
  } bank_req_t;

  localparam int unsigned WAIT_BITS = $clog2(NUM_PORTS + 1);

  bank_req_t head       [NUM_PORTS];
  // The ports' issue registers: the head a grant popped, held for the next cycle.
  bank_req_t iss_q      [NUM_PORTS];
  // The buffer ECC pulses: no property here yet.
  logic      ecc_corr;
  logic      ecc_err;
  logic      unused_ecc;

  assign unused_ecc = ^{ecc_corr, ecc_err};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_head
    assign head[p] = '{we: we_i[p], row: row_i[p], wdata: wdata_i[p]};

    always_ff @(posedge clk_i) begin
      if (gnt_o[p]) begin
        iss_q[p] <= head[p];
      end
    end
  end

  idn_buf_bank #(
      .CFG       (idn_cfg_pkg::CFG_BOOT),
      .NUM_PORTS (NUM_PORTS),
      .ROWS      (ROWS),
      .bank_req_t(bank_req_t)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req_i),
      .gnt_o     (gnt_o),
      .iss_i     (iss_q),
      .rd_valid_o(rd_valid_o),
      .rd_port_o (rd_port_o),
      .rdata_o   (rdata_o),
      .ecc_corr_o(ecc_corr),
      .ecc_err_o (ecc_err)
  );

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  logic                                 gnt_any;
  logic [ PORT_BITS-1:0]                gnt_port;
  logic                                 gnt_we;
  logic [  ROW_BITS-1:0]                gnt_row;
  logic [ DATA_BITS-1:0]                gnt_wdata;
  logic [ NUM_PORTS-1:0][WAIT_BITS-1:0] wait_q;
  logic [           2:0]                rd_pipe_q;
  logic [           2:0][PORT_BITS-1:0] port_pipe_q;
  // Scrub after reset: the bank writes rows 0 .. ROWS-1 with zero data, one per cycle,
  // and grants nothing meanwhile.
  logic                                 scrub_q;
  logic [  ROW_BITS-1:0]                scrub_row_q;
  // The granted request one cycle later (grant register).
  logic                                 reg_valid_q;
  logic                                 reg_we_q;
  logic [  ROW_BITS-1:0]                reg_row_q;
  logic [ DATA_BITS-1:0]                reg_wdata_q;
  // Two cycles after the grant (or a scrub write), as the RAM sees it, and its check bits.
  logic                                 acc_valid_q;
  logic                                 acc_we_q;
  logic [  ROW_BITS-1:0]                acc_row_q;
  logic [ DATA_BITS-1:0]                acc_wdata_q;
  logic [CHECK_BITS-1:0]                acc_check;
  logic                                 acc_track;
  // The tracked row's stored word, and the word a read of it returns.
  logic [ WORD_BITS-1:0]                track_word_q;
  logic                                 track_known_q;
  logic [  ROW_BITS-1:0]                track_row_q;
  logic                                 rd_track_q;
  logic [ WORD_BITS-1:0]                rd_word_q;
  logic [ WORD_BITS-1:0]                ram_word;
  logic                                 rows_in_range;
  logic                                 waits_in_bound;

  always_comb begin
    rows_in_range  = 1'b1;
    waits_in_bound = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rows_in_range &= 32'(row_i[p]) < ROWS;
      waits_in_bound &= 32'(wait_q[p]) <= NUM_PORTS - 1;
    end
  end

  always_comb begin
    gnt_any   = 1'b0;
    gnt_port  = '0;
    gnt_we    = 1'b0;
    gnt_row   = '0;
    gnt_wdata = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (gnt_o[p]) begin
        gnt_any   = 1'b1;
        gnt_port  = PORT_BITS'(p);
        gnt_we    = we_i[p];
        gnt_row   = row_i[p];
        gnt_wdata = wdata_i[p];
      end
    end
  end

  // Grants to others while a port keeps its request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (!req_i[p] || gnt_o[p]) begin
          wait_q[p] <= '0;
        end else if (gnt_any && wait_q[p] != '1) begin
          wait_q[p] <= wait_q[p] + 1'b1;
        end
      end
    end
  end

  // Check bits of the granted write data, by the code's encoder.
  idn_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_model_enc (
      .data_i (acc_wdata_q),
      .check_o(acc_check)
  );

  assign acc_track = acc_valid_q && (acc_row_q == track_row_i);
  // The word the RAM returns (stored check bits and data, before the decoder).
  assign ram_word  = u_dut.ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q     <= 1'b1;
      scrub_row_q <= '0;
    end else if (scrub_q) begin
      if (32'(scrub_row_q) == ROWS - 1) begin
        scrub_q <= 1'b0;
      end else begin
        scrub_row_q <= scrub_row_q + 1'b1;
      end
    end
  end

  // Read return pipeline and the tracked row's stored word, in grant order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q     <= '0;
      reg_valid_q   <= 1'b0;
      acc_valid_q   <= 1'b0;
      track_known_q <= 1'b0;
      rd_track_q    <= 1'b0;
    end else begin
      rd_pipe_q   <= {rd_pipe_q[1:0], gnt_any && !gnt_we};
      reg_valid_q <= gnt_any;
      acc_valid_q <= reg_valid_q || scrub_q;
      rd_track_q  <= acc_track && !acc_we_q && track_known_q;
      if (acc_track && acc_we_q) begin
        track_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    port_pipe_q <= {port_pipe_q[1:0], gnt_port};
    reg_we_q    <= gnt_we;
    reg_row_q   <= gnt_row;
    reg_wdata_q <= gnt_wdata;
    acc_we_q    <= scrub_q || reg_we_q;
    acc_row_q   <= scrub_q ? scrub_row_q : reg_row_q;
    acc_wdata_q <= scrub_q ? '0 : reg_wdata_q;
    rd_word_q   <= track_word_q;
    track_row_q <= track_row_i;
    if (acc_track && acc_we_q) begin
      track_word_q <= {acc_check, acc_wdata_q};
    end
  end

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end else begin
      assume_tracked_row_constant : assume (track_row_i == track_row_q);
    end
    if (rst_ni) begin
      assume_row_in_range : assume (rows_in_range);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_gnt_onehot : assert ((gnt_o & (gnt_o - 1'b1)) == '0);
      assert_gnt_to_requester : assert ((gnt_o & ~req_i) == '0);
      assert_gnt_when_requested : assert ((req_i == '0) || scrub_q || (gnt_o != '0));
      assert_no_gnt_during_scrub : assert (!scrub_q || (gnt_o == '0));
      assert_wait_within_bound : assert (waits_in_bound);
      assert_read_returns_after_three_cycles : assert (rd_valid_o == rd_pipe_q[2]);
      if (rd_valid_o) begin
        assert_read_returns_to_its_port : assert (rd_port_o == port_pipe_q[2]);
        if (rd_track_q) begin
          assert_read_word_is_last_write : assert (ram_word == rd_word_q);
        end
      end
    end
  end

  // Reachability (cover task): the wait bound, and a read of the tracked row after a
  // write to it.
  always_comb begin
    if (rst_ni) begin
      cover_wait_at_bound : cover (32'(wait_q[0]) == NUM_PORTS - 1);
      cover_tracked_read : cover (rd_valid_o && rd_track_q);
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_tracked_row_constant :
  assume property (@(posedge clk_i) track_row_i == track_row_q);
  assume_row_in_range :
  assume property (@(posedge clk_i) rows_in_range);
  assert_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(gnt_o));
  assert_gnt_to_requester :
  assert property (@(posedge clk_i) (gnt_o & ~req_i) == '0);
  assert_gnt_when_requested :
  assert property (@(posedge clk_i) (req_i != '0) && !scrub_q |-> (gnt_o != '0));
  assert_no_gnt_during_scrub :
  assert property (@(posedge clk_i) scrub_q |-> (gnt_o == '0));
  assert_wait_within_bound :
  assert property (@(posedge clk_i) waits_in_bound);
  assert_read_returns_after_three_cycles :
  assert property (@(posedge clk_i) rd_valid_o == rd_pipe_q[2]);
  assert_read_returns_to_its_port :
  assert property (@(posedge clk_i) rd_valid_o |-> (rd_port_o == port_pipe_q[2]));
  assert_read_word_is_last_write :
  assert property (@(posedge clk_i) (rd_valid_o && rd_track_q) |-> (ram_word == rd_word_q));
  assert_read_data_is_last_write :
  assert property (@(posedge clk_i)
    (rd_valid_o && rd_track_q) |-> (rdata_o == rd_word_q[DATA_BITS-1:0] && !ecc_corr && !ecc_err));
`endif

endmodule
