// tb_idn_wrr_arb: Verilator bench that runs the properties of idn_wrr_arb_props as
// concurrent SVA under random stimulus: each requester raises its request at random and
// mostly keeps it until its grant is used (sometimes it drops it earlier), ack_i is random
// in phases (so grants are held over stalls); the weights (0 to the largest) are drawn anew
// in each reset, which comes every EPOCH_CYCLES cycles under traffic. Fixed seed (SEED),
// fixed cycle count (CYCLES). A failed assertion stops the run with an error; at the end
// the bench requires that full bursts under contention and waits at the bound were seen,
// and prints "TEST PASSED".
module tb_idn_wrr_arb #(
    parameter int unsigned N           = 3,
    parameter int unsigned WEIGHT_BITS = 2,
    parameter int unsigned SEED        = 1,
    parameter int unsigned CYCLES      = 40000
);

  localparam int unsigned EPOCH_CYCLES = 2000;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned MIN_EVENTS = 50;

  logic                          clk;
  logic                          rst_n;
  logic [N-1:0]                  req;
  logic [N-1:0][WEIGHT_BITS-1:0] weights;
  logic                          ack;
  logic [N-1:0]                  gnt;

  idn_wrr_arb_props #(
      .N          (N),
      .WEIGHT_BITS(WEIGHT_BITS)
  ) u_props (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .weights_i(weights),
      .ack_i    (ack),
      .gnt_o    (gnt),
      .idx_o    (),
      .valid_o  ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Events of the last rising edge, counted by the stimulus loop: a used grant, a grant
  // that ended a contested run at the weight, a grant at the wait bound.
  logic [N-1:0] served;
  logic         used_seen;
  logic         run_seen;
  logic         wait_seen;

  always_ff @(posedge clk) begin
    served    <= (rst_n && ack) ? gnt : '0;
    used_seen <= rst_n && ack && (gnt != '0);
    run_seen  <= 1'b0;
    wait_seen <= 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (rst_n && u_props.used && gnt[i] && u_props.contested &&
          (u_props.run_q[i] + 1'b1 == u_props.quota[i])) begin
        run_seen <= 1'b1;
      end
      if (rst_n && u_props.used && gnt[i] && (u_props.wait_q[i] == u_props.wait_bound[i])) begin
        wait_seen <= 1'b1;
      end
    end
  end

  initial begin
    automatic int unsigned ack_pct = 50;
    automatic int unsigned req_pct = 50;
    automatic int unsigned n_used = 0;
    automatic int unsigned n_run = 0;
    automatic int unsigned n_wait = 0;
    void'($urandom(SEED));
    rst_n   = 1'b0;
    req     = '0;
    ack     = 1'b0;
    weights = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_used += 32'(used_seen);
      n_run += 32'(run_seen);
      n_wait += 32'(wait_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        ack_pct = $urandom_range(10, 100);
        req_pct = $urandom_range(5, 95);
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!rst_n || served[i] || !req[i]) begin
          req[i] = ($urandom_range(99) < req_pct);
        end else if ($urandom_range(99) < 2) begin
          req[i] = 1'b0;
        end
      end
      ack   = ($urandom_range(99) < ack_pct);
      rst_n = (cyc % EPOCH_CYCLES != EPOCH_CYCLES - 1);
      if (!rst_n) begin
        for (int unsigned i = 0; i < N; i++) begin
          weights[i] = WEIGHT_BITS'($urandom());
        end
      end
    end
    $display("figure: used grants %0d runs ended at the weight %0d grants at the wait bound %0d",
             n_used, n_run, n_wait);
    if (n_used < MIN_EVENTS || n_run < MIN_EVENTS || n_wait < MIN_EVENTS) begin
      $fatal(1, "tb_idn_wrr_arb: stimulus did not reach full bursts and waits at the bound");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
