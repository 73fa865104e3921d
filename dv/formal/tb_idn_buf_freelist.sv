// tb_idn_buf_freelist: Verilator bench that runs the properties of idn_buf_freelist_props
// as concurrent SVA in the boot configuration under random legal stimulus: each port
// raises its allocation request at random and lowers it after a grant or keeps it (then
// it gets a frame every other cycle at most), asks for one or two frames (the count changes
// only after three cycles without a request), keeps the frames it was granted, and
// releases them after a random time, one release at a time per port with valid and frame
// held until ready; one reset under traffic (every port forgets its frames). Fixed seed
// (SEED), fixed cycle count (CYCLES). A failed assertion stops the run with an error; at
// the end the bench requires that grants, releases, an empty free list and waiting
// requests were seen, and prints "TEST PASSED".
module tb_idn_buf_freelist #(
    parameter int unsigned NUM_ALLOC = 3,
    parameter int unsigned SEED      = 1,
    parameter int unsigned CYCLES    = 20000
);

  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_BOOT;
  localparam int unsigned NUM_FRAMES = idn_cfg_pkg::num_frames(CFG);
  localparam int unsigned FRAME_W = idn_cfg_pkg::frame_bits(CFG);
  localparam int unsigned COUNT_W = $clog2(NUM_FRAMES + 1);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned MIN_EVENTS = 50;

  logic                              clk;
  logic                              rst_n;
  logic [NUM_ALLOC-1:0]              alloc_req;
  logic [NUM_ALLOC-1:0]              alloc_two;
  logic [NUM_ALLOC-1:0]              alloc_gnt;
  logic [          1:0][FRAME_W-1:0] alloc_frame;
  logic [NUM_ALLOC-1:0]              free_valid;
  logic [NUM_ALLOC-1:0]              free_ready;
  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame;
  logic [  COUNT_W-1:0]              free_frames;

  idn_buf_freelist_props #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_props (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_req_i  (alloc_req),
      .alloc_two_i  (alloc_two),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_frame_o(alloc_frame),
      .free_valid_i (free_valid),
      .free_ready_o (free_ready),
      .free_frame_i (free_frame),
      .free_frames_o(free_frames)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Handshakes of the last rising edge, read by the stimulus loop.
  logic [NUM_ALLOC-1:0] freed;
  logic                 waiting_seen;

  always_ff @(posedge clk) begin
    freed        <= rst_n ? (free_valid & free_ready) : '0;
    waiting_seen <= rst_n && (free_frames == '0) && (alloc_req != '0);
  end

  initial begin
    // Frames each port holds, the last entry is the one being released.
    automatic logic [FRAME_W-1:0] held[NUM_ALLOC][$];
    automatic int unsigned req_pct = 50;
    automatic int unsigned free_pct = 50;
    automatic int unsigned n_gnt = 0;
    automatic int unsigned n_free = 0;
    automatic int unsigned n_empty = 0;
    automatic int unsigned n_two = 0;
    // Cycles since each port last asked: its frame count changes only after three, so a
    // grant in flight (two cycles at most) keeps the count of its pick.
    automatic int unsigned idle[NUM_ALLOC] = '{default: 3};
    void'($urandom(SEED));
    rst_n      = 1'b0;
    alloc_req  = '0;
    alloc_two  = '0;
    free_valid = '0;
    free_frame = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_empty += 32'(waiting_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        req_pct  = $urandom_range(5, 95);
        free_pct = $urandom_range(5, 95);
      end
      for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
        if (!rst_n) begin
          held[a].delete();
          free_valid[a] = 1'b0;
          alloc_req[a]  = 1'b0;
          alloc_two[a]  = 1'b0;
          continue;
        end
        if (freed[a]) begin
          void'(held[a].pop_back());
          free_valid[a] = 1'b0;
          n_free++;
        end
        // The grant is seen in this cycle; the request may drop from the next cycle on.
        if (alloc_gnt[a]) begin
          held[a].push_front(alloc_frame[0]);
          if (alloc_two[a]) begin
            held[a].push_front(alloc_frame[1]);
            n_two++;
          end
          n_gnt++;
          alloc_req[a] = ($urandom_range(99) < 30);
        end else begin
          alloc_req[a] = ($urandom_range(99) < req_pct);
        end
        if (idle[a] >= 3) begin
          alloc_two[a] = ($urandom_range(99) < 50);
        end
        idle[a] = alloc_req[a] ? 0 : idle[a] + 1;
        if (!free_valid[a] && (held[a].size() > 0) && ($urandom_range(99) < free_pct)) begin
          free_valid[a] = 1'b1;
          free_frame[a] = held[a][held[a].size()-1];
        end
      end
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: grants %0d (two-frame %0d) releases %0d requests while none free %0d", n_gnt,
             n_two, n_free, n_empty);
    if (n_gnt < MIN_EVENTS || n_two < MIN_EVENTS || n_free < MIN_EVENTS ||
        n_empty < MIN_EVENTS) begin
      $fatal(1, "tb_idn_buf_freelist: stimulus did not reach grants, releases and waits");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
