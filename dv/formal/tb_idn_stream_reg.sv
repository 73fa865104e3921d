// tb_idn_stream_reg: Verilator bench that runs the properties of idn_stream_reg_props as
// concurrent SVA under random legal stimulus: an input that holds valid and data until
// ready (dropped only by a flush), an output with random ready in phases that fill and
// drain the slice, random flushes, one reset under traffic and a random tracked entry.
// Fixed seed (SEED), fixed cycle count (CYCLES). A failed assertion stops the run with an
// error; at the end the bench requires that both entries filled, the slice emptied and the
// tracked check ran, and prints "TEST PASSED".
module tb_idn_stream_reg #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned DATA_W = 8;
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned MIN_EVENTS = 50;

  logic              clk;
  logic              rst_n;
  logic              flush;
  logic              in_valid;
  logic              in_ready;
  logic [DATA_W-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic              track;

  idn_stream_reg_props #(
      .DATA_W(DATA_W)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (),
      .track_i    (track)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Events of the last rising edge, counted by the stimulus loop.
  logic in_done;
  logic full_seen;
  logic empty_seen;
  logic tracked_seen;
  logic both_seen;

  always_ff @(posedge clk) begin
    in_done      <= rst_n && !flush && in_valid && in_ready;
    full_seen    <= rst_n && !in_ready;
    empty_seen   <= rst_n && !out_valid;
    tracked_seen <= rst_n && !flush && u_props.trk_head && out_ready;
    both_seen    <= rst_n && !flush && in_valid && in_ready && out_valid && out_ready;
  end

  initial begin
    automatic int unsigned ready_pct = 50;
    automatic int unsigned valid_pct = 50;
    automatic int unsigned n_push = 0;
    automatic int unsigned n_full = 0;
    automatic int unsigned n_empty = 0;
    automatic int unsigned n_tracked = 0;
    automatic int unsigned n_both = 0;
    void'($urandom(SEED));
    rst_n     = 1'b0;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    track     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_push += 32'(in_done);
      n_full += 32'(full_seen);
      n_empty += 32'(empty_seen);
      n_tracked += 32'(tracked_seen);
      n_both += 32'(both_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        ready_pct = $urandom_range(10, 100);
        valid_pct = $urandom_range(10, 100);
      end
      if (!in_valid || in_done || flush || !rst_n) begin
        in_valid = ($urandom_range(99) < valid_pct);
        in_data  = DATA_W'($urandom());
      end
      out_ready = ($urandom_range(99) < ready_pct);
      flush     = ($urandom_range(299) == 0);
      track     = ($urandom_range(3) == 0);
      rst_n     = (cyc != RESET_CYCLE);
    end
    $display("figure: transfers in %0d full %0d empty %0d tracked %0d in and out %0d", n_push,
             n_full, n_empty, n_tracked, n_both);
    if (n_full < MIN_EVENTS || n_empty < MIN_EVENTS || n_tracked < MIN_EVENTS ||
        n_both < MIN_EVENTS) begin
      $fatal(1, "tb_idn_stream_reg: stimulus did not reach full, empty and tracked reads");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
