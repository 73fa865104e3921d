// tb_idn_credit_cnt: Verilator bench that runs the properties of idn_credit_cnt_props as
// concurrent SVA under random legal stimulus: takes only with a credit left (or a give in
// the same cycle), gives only below MAX (or with a take), in phases that drain the counter
// to zero and fill it to MAX, with one reset under traffic. The bench keeps its own count
// of the credits it may use. Fixed seed (SEED), fixed cycle count (CYCLES). A failed
// assertion stops the run with an error; at the end the bench requires that zero, MAX and
// simultaneous take and give were reached, and prints "TEST PASSED".
module tb_idn_credit_cnt #(
    parameter int unsigned MAX    = 5,
    parameter int unsigned INIT   = 3,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 32;
  localparam int unsigned MIN_EVENTS = 50;

  logic clk;
  logic rst_n;
  logic take;
  logic give;

  idn_credit_cnt_props #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .take_i      (take),
      .give_i      (give),
      .count_o     (),
      .has_credit_o()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    automatic int unsigned take_pct = 50;
    automatic int unsigned give_pct = 50;
    automatic int unsigned credits = INIT;
    automatic int unsigned n_zero = 0;
    automatic int unsigned n_max = 0;
    automatic int unsigned n_both = 0;
    void'($urandom(SEED));
    rst_n = 1'b0;
    take  = 1'b0;
    give  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      // Bookkeeping of the last rising edge.
      if (!rst_n) begin
        credits = INIT;
      end else begin
        credits = credits + 32'(give) - 32'(take);
      end
      n_zero += 32'(credits == 0);
      n_max += 32'(credits == MAX);
      if (cyc % PHASE_CYCLES == 0) begin
        take_pct = $urandom_range(10, 90);
        give_pct = $urandom_range(10, 90);
      end
      give = ($urandom_range(99) < give_pct);
      take = ($urandom_range(99) < take_pct);
      if (take && (credits == 0) && !give) begin
        take = 1'b0;
      end
      if (give && (credits == MAX) && !take) begin
        give = 1'b0;
      end
      n_both += 32'(take && give && (credits == 0 || credits == MAX));
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: cycles at zero %0d at MAX %0d take and give at a limit %0d", n_zero, n_max,
             n_both);
    if (n_zero < MIN_EVENTS || n_max < MIN_EVENTS || n_both < MIN_EVENTS) begin
      $fatal(1, "tb_idn_credit_cnt: stimulus did not reach zero, MAX and take with give");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
