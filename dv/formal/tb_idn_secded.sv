// tb_idn_secded: Verilator bench that runs the properties of idn_secded_props as
// concurrent SVA: a random data word every cycle, the first flip walking over every
// position of the stored word (check bits included) and the second one random, with one
// reset under traffic. With WIDE it also runs the parts of the wide proof
// (idn_secded_wide_props, PART_LIN with the first position and PART_SYN) on the same data
// word with random check bits. Fixed seed (SEED), fixed cycle count (CYCLES). A failed assertion
// stops the run with an error; at the end the bench requires flips of check bits, of data
// bits and double flips, and prints "TEST PASSED".
module tb_idn_secded #(
    parameter int unsigned DATA_BITS = 64,
    parameter int unsigned SEED      = 1,
    parameter int unsigned CYCLES    = 20000,
    parameter bit          WIDE      = 0
);

  localparam int unsigned CHECK_BITS = idn_secded_pkg::check_bits(DATA_BITS);
  localparam int unsigned WORD_BITS = DATA_BITS + CHECK_BITS;
  localparam int unsigned POS_BITS = $clog2(WORD_BITS);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned MIN_EVENTS = 50;

  logic                  clk;
  logic                  rst_n;
  logic [ DATA_BITS-1:0] data;
  logic [  POS_BITS-1:0] flip_a;
  logic [  POS_BITS-1:0] flip_b;
  logic [CHECK_BITS-1:0] check;  // stored check bits of the wide parts (WIDE only)
  logic                  unused_check;

  idn_secded_props #(
      .DATA_BITS(DATA_BITS)
  ) u_props (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (data),
      .flip_a_i(flip_a),
      .flip_b_i(flip_b)
  );

  assign unused_check = ^check;

  for (genvar p = 0; p < (WIDE ? 2 : 0); p++) begin : gen_wide
    idn_secded_wide_props #(
        .DATA_BITS(DATA_BITS),
        .PART     (p),
        .LO       (0),
        .HI       (WORD_BITS)
    ) u_wide (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .data_i (data),
        .check_i(check),
        .pos_a_i(flip_a),
        .pos_b_i(flip_b)
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    automatic int unsigned n_check = 0;
    automatic int unsigned n_data = 0;
    automatic int unsigned n_double = 0;
    void'($urandom(SEED));
    rst_n  = 1'b0;
    data   = '0;
    flip_a = '0;
    flip_b = '0;
    check  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      for (int unsigned w = 0; w < DATA_BITS / 32; w++) begin
        data[w*32+:32] = $urandom;
      end
      flip_a = POS_BITS'(cyc % WORD_BITS);
      flip_b = POS_BITS'($urandom_range(WORD_BITS - 1));
      check  = CHECK_BITS'($urandom);
      n_check += 32'(32'(flip_a) >= DATA_BITS);
      n_data += 32'(32'(flip_a) < DATA_BITS);
      n_double += 32'(flip_a != flip_b);
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: check bit flips %0d data bit flips %0d double flips %0d", n_check, n_data,
             n_double);
    if (n_check < MIN_EVENTS || n_data < MIN_EVENTS || n_double < MIN_EVENTS) begin
      $fatal(1, "tb_idn_secded: stimulus did not flip check bits, data bits or two bits");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
