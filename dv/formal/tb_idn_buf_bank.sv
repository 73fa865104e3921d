// tb_idn_buf_bank: Verilator bench that runs the properties of idn_buf_bank_props as
// concurrent SVA under random stimulus: every port asks in phases of random load with
// random reads and writes to the bank's rows, and the tracked row changes at each of the
// two resets under traffic (it is held constant between them, as the properties require).
// Fixed seed (SEED), fixed cycle count (CYCLES). A failed assertion stops the run with an
// error; at the end the bench requires grants at the wait bound and reads of the tracked
// row after a write to it, and prints "TEST PASSED".
module tb_idn_buf_bank #(
    parameter int unsigned NUM_PORTS = 3,
    parameter int unsigned ROWS      = 4,
    parameter int unsigned SEED      = 1,
    parameter int unsigned CYCLES    = 20000
);

  localparam int unsigned DATA_BITS = idn_cfg_pkg::CFG_BOOT.axi_data_bits;
  localparam int unsigned ROW_BITS = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam int unsigned PHASE_CYCLES = 32;
  localparam int unsigned MIN_EVENTS = 50;

  logic                                clk;
  logic                                rst_n;
  logic [NUM_PORTS-1:0]                req;
  logic [NUM_PORTS-1:0]                we;
  logic [NUM_PORTS-1:0][ ROW_BITS-1:0] row;
  logic [NUM_PORTS-1:0][DATA_BITS-1:0] wdata;
  logic [ ROW_BITS-1:0]                track_row;
  logic [NUM_PORTS-1:0]                gnt;
  logic                                rd_valid;

  idn_buf_bank_props #(
      .NUM_PORTS(NUM_PORTS),
      .ROWS     (ROWS)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .we_i       (we),
      .row_i      (row),
      .wdata_i    (wdata),
      .track_row_i(track_row),
      .gnt_o      (gnt),
      .rd_valid_o (rd_valid),
      .rd_port_o  (),
      .rdata_o    ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    automatic int unsigned load_pct = 50;
    automatic int unsigned n_bound = 0;
    automatic int unsigned n_track = 0;
    void'($urandom(SEED));
    rst_n     = 1'b0;
    req       = '0;
    we        = '0;
    row       = '0;
    wdata     = '0;
    track_row = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_bound += 32'(32'(u_props.wait_q[0]) == NUM_PORTS - 1);
      n_track += 32'(rd_valid && u_props.rd_track_q);
      if (cyc % PHASE_CYCLES == 0) begin
        load_pct = $urandom_range(20, 100);
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        // A port keeps its request until granted, then draws a new one.
        if (!req[p] || gnt[p]) begin
          req[p]   = ($urandom_range(99) < load_pct);
          we[p]    = ($urandom_range(1) == 1);
          row[p]   = ROW_BITS'($urandom_range(ROWS - 1));
          wdata[p] = {$urandom, $urandom};
        end
      end
      rst_n = !(cyc == CYCLES / 3 || cyc == 2 * CYCLES / 3);
      if (!rst_n) begin
        track_row = ROW_BITS'($urandom_range(ROWS - 1));
      end
    end
    $display("figure: cycles at the wait bound %0d reads of the tracked row %0d", n_bound, n_track);
    if (n_bound < MIN_EVENTS || n_track < MIN_EVENTS) begin
      $fatal(1, "tb_idn_buf_bank: stimulus did not reach the wait bound and tracked reads");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
