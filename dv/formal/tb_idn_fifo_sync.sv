// tb_idn_fifo_sync: Verilator bench that runs the properties of idn_fifo_sync_props as
// concurrent SVA under random legal stimulus: a write side that holds valid and data until
// ready (dropped only by a flush), a read side with random ready in phases that fill and
// drain the FIFO, random flushes, one reset under traffic and a random tracked entry. Fixed
// seed (SEED), fixed cycle count (CYCLES). A failed assertion stops the run with an error;
// at the end the bench also requires that the stimulus reached full, empty and the tracked
// check, and prints "TEST PASSED".
module tb_idn_fifo_sync #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned DATA_W = 4;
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

  idn_fifo_sync_props #(
      .DEPTH (DEPTH),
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
      .count_o    (),
      .track_i    (track)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Events of the last rising edge, counted by the stimulus loop: figures that show the
  // properties were exercised.
  logic in_done;
  logic out_done;
  logic full_seen;
  logic empty_seen;
  logic tracked_seen;

  always_ff @(posedge clk) begin
    in_done      <= rst_n && !flush && in_valid && in_ready;
    out_done     <= rst_n && !flush && out_valid && out_ready;
    full_seen    <= rst_n && !in_ready;
    empty_seen   <= rst_n && !out_valid;
    tracked_seen <= rst_n && !flush && u_props.trk_head && out_ready;
  end

  initial begin
    automatic int unsigned ready_pct = 50;
    automatic int unsigned valid_pct = 50;
    automatic int unsigned n_push = 0;
    automatic int unsigned n_pop = 0;
    automatic int unsigned n_full = 0;
    automatic int unsigned n_empty = 0;
    automatic int unsigned n_tracked = 0;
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
      n_pop += 32'(out_done);
      n_full += 32'(full_seen);
      n_empty += 32'(empty_seen);
      n_tracked += 32'(tracked_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        ready_pct = $urandom_range(10, 90);
        valid_pct = $urandom_range(10, 90);
      end
      // A transfer happened at the last edge or no write was pending: new write choice.
      if (!in_valid || in_done || flush || !rst_n) begin
        in_valid = ($urandom_range(99) < valid_pct);
        in_data  = DATA_W'($urandom());
      end
      out_ready = ($urandom_range(99) < ready_pct);
      flush     = ($urandom_range(299) == 0);
      track     = ($urandom_range(3) == 0);
      rst_n     = (cyc != RESET_CYCLE);
    end
    $display("figure: pushes %0d pops %0d full cycles %0d empty cycles %0d tracked %0d", n_push,
             n_pop, n_full, n_empty, n_tracked);
    if (n_full < MIN_EVENTS || n_empty < MIN_EVENTS || n_tracked < MIN_EVENTS) begin
      $fatal(1, "tb_idn_fifo_sync: stimulus did not reach full, empty and tracked reads");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
