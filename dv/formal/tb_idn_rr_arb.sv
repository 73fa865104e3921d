// tb_idn_rr_arb: Verilator bench that runs the properties of idn_rr_arb_props as concurrent
// SVA under random stimulus: each requester raises its request at random and mostly keeps
// it until its grant is used (sometimes it drops it earlier), ack_i is random in phases
// (so grants are held over stalls), with one reset under traffic. Fixed seed (SEED), fixed
// cycle count (CYCLES). A failed assertion stops the run with an error; at the end the
// bench requires that used grants, held grants and waits at the bound were seen, and
// prints "TEST PASSED".
module tb_idn_rr_arb #(
    parameter int unsigned N      = 3,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned MIN_EVENTS = 50;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] req;
  logic         ack;
  logic [N-1:0] gnt;

  idn_rr_arb_props #(
      .N(N)
  ) u_props (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .ack_i  (ack),
      .gnt_o  (gnt),
      .idx_o  (),
      .valid_o()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Events of the last rising edge, counted by the stimulus loop.
  logic [N-1:0] served;
  logic         used_seen;
  logic         stall_seen;
  logic         bound_seen;

  always_ff @(posedge clk) begin
    served     <= (rst_n && ack) ? gnt : '0;
    used_seen  <= rst_n && ack && (gnt != '0);
    stall_seen <= rst_n && !ack && (gnt != '0);
    bound_seen <= rst_n && ack && ((u_props.last_wait & gnt) != '0);
  end

  initial begin
    automatic int unsigned ack_pct = 50;
    automatic int unsigned req_pct = 50;
    automatic int unsigned n_used = 0;
    automatic int unsigned n_stall = 0;
    automatic int unsigned n_bound = 0;
    void'($urandom(SEED));
    rst_n = 1'b0;
    req   = '0;
    ack   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_used += 32'(used_seen);
      n_stall += 32'(stall_seen);
      n_bound += 32'(bound_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        ack_pct = $urandom_range(10, 100);
        req_pct = $urandom_range(5, 90);
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!rst_n || served[i] || !req[i]) begin
          req[i] = ($urandom_range(99) < req_pct);
        end else if ($urandom_range(99) < 3) begin
          req[i] = 1'b0;
        end
      end
      ack   = ($urandom_range(99) < ack_pct);
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: used grants %0d stalled grants %0d grants at the wait bound %0d", n_used,
             n_stall, n_bound);
    if (n_used < MIN_EVENTS || n_stall < MIN_EVENTS || (N > 1 && n_bound < MIN_EVENTS)) begin
      $fatal(1, "tb_idn_rr_arb: stimulus did not reach used, held and bound grants");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
