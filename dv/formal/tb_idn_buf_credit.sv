// tb_idn_buf_credit: Verilator bench that runs the properties of idn_buf_credit_props as
// concurrent SVA in the boot configuration under random legal stimulus: the front end asks
// for one program frame of a random die and holds the request until its grant; each
// channel port asks for one or two read frames and holds the request until its grant, and
// asks again only once its read frames are released; read frames are offered for release
// at once on their own port, one at a time; program frames are held for a
// random time, in phases that hold them for ever (the pool fills and stays full) and
// phases that release them quickly. One reset under traffic (every port forgets its
// frames). Fixed seed (SEED), fixed cycle count (CYCLES). A failed assertion stops the run
// with an error; at the end the bench requires that program grants, one- and two-frame read
// grants, read requests while the program pool was full and requests while no frame was
// free were seen, and prints
// "TEST PASSED".
module tb_idn_buf_credit #(
    parameter int unsigned NUM_ALLOC = 3,
    parameter int unsigned SEED      = 1,
    parameter int unsigned CYCLES    = 20000
);

  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_BOOT;
  localparam int unsigned NUM_FRAMES = idn_cfg_pkg::num_frames(CFG);
  localparam int unsigned NUM_DIES = idn_cfg_pkg::num_dies(CFG);
  localparam int unsigned FRAME_W = idn_cfg_pkg::frame_bits(CFG);
  localparam int unsigned DIE_W = idn_cfg_pkg::die_bits(CFG);
  localparam int unsigned COUNT_W = $clog2(NUM_FRAMES + 1);
  localparam int unsigned PROG_POOL = idn_cfg_pkg::prog_pool_frames(CFG);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 200;
  localparam int unsigned MIN_EVENTS = 50;

  logic                              clk;
  logic                              rst_n;
  logic [NUM_ALLOC-1:0]              alloc_req;
  logic [NUM_ALLOC-1:0]              alloc_two;
  logic [    DIE_W-1:0]              alloc_die;
  logic [NUM_ALLOC-1:0]              alloc_gnt;
  logic [          1:0][FRAME_W-1:0] alloc_frame;
  logic [NUM_ALLOC-1:0]              free_valid;
  logic [NUM_ALLOC-1:0]              free_ready;
  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame;
  logic [ NUM_DIES-1:0]              prog_credit;
  logic [  COUNT_W-1:0]              free_frames;
  logic [  COUNT_W-1:0]              prog_frames;

  idn_buf_credit_props #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_props (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_req_i  (alloc_req),
      .alloc_two_i  (alloc_two),
      .alloc_die_i  (alloc_die),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_frame_o(alloc_frame),
      .free_valid_i (free_valid),
      .free_ready_o (free_ready),
      .free_frame_i (free_frame),
      .nd_frame_i   ('0),
      .nd_rel_i     ('0),
      .prog_credit_o(prog_credit),
      .free_frames_o(free_frames),
      .prog_frames_o(prog_frames)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Handshakes of the last rising edge, read by the stimulus loop.
  logic [NUM_ALLOC-1:0] freed;
  logic                 pool_full_seen;
  logic                 none_free_seen;

  always_ff @(posedge clk) begin
    freed          <= rst_n ? (free_valid & free_ready) : '0;
    pool_full_seen <= rst_n && (32'(prog_frames) == PROG_POOL) && (alloc_req[NUM_ALLOC-1:1] != '0);
    none_free_seen <= rst_n && (free_frames == '0) && (alloc_req != '0);
  end

  initial begin
    // Frames each port holds (front of the queue released first) and, for program frames,
    // the cycle each may be released.
    automatic logic [FRAME_W-1:0] held[NUM_ALLOC][$];
    automatic int unsigned prog_until[$];
    automatic int unsigned prog_hold = 10;
    automatic bit prog_forever = 0;
    automatic int unsigned req_pct = 50;
    automatic int unsigned n_prog = 0;
    automatic int unsigned n_one = 0;
    automatic int unsigned n_two = 0;
    automatic int unsigned n_full = 0;
    automatic int unsigned n_none = 0;
    // A request stays high in its grant cycle and drops in the next, as the requesters'
    // state machines leave their request state at the grant.
    automatic logic [NUM_ALLOC-1:0] drop = '0;
    void'($urandom(SEED));
    rst_n      = 1'b0;
    alloc_req  = '0;
    alloc_two  = '0;
    alloc_die  = '0;
    free_valid = '0;
    free_frame = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      n_full += 32'(pool_full_seen);
      n_none += 32'(none_free_seen);
      if (cyc % PHASE_CYCLES == 0) begin
        req_pct      = $urandom_range(10, 95);
        prog_hold    = $urandom_range(1, 60);
        prog_forever = ($urandom_range(99) < 30);
      end
      for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
        if (!rst_n) begin
          held[a].delete();
          if (a == 0) prog_until.delete();
          free_valid[a] = 1'b0;
          alloc_req[a]  = 1'b0;
          alloc_two[a]  = 1'b0;
          drop[a]       = 1'b0;
          continue;
        end
        if (freed[a]) begin
          void'(held[a].pop_front());
          if (a == 0) void'(prog_until.pop_front());
          free_valid[a] = 1'b0;
        end
        if (alloc_gnt[a]) begin
          held[a].push_back(alloc_frame[0]);
          if (a == 0) begin
            prog_until.push_back(cyc + $urandom_range(0, prog_hold));
            n_prog++;
          end else if (alloc_two[a]) begin
            held[a].push_back(alloc_frame[1]);
            n_two++;
          end else begin
            n_one++;
          end
          drop[a] = 1'b1;
        end else if (drop[a]) begin
          alloc_req[a] = 1'b0;
          drop[a] = 1'b0;
        end else if (!alloc_req[a] && ($urandom_range(
                99
            ) < req_pct) && ((a == 0) || (held[a].size() == 0))) begin
          // A new request: the front end for a random die, a channel for one or two frames.
          alloc_req[a] = 1'b1;
          if (a == 0) begin
            // Mostly a die with credit, as the front end picks, sometimes any die.
            alloc_die = DIE_W'($urandom_range(NUM_DIES - 1));
            for (int unsigned k = 0; k < NUM_DIES; k++) begin
              if (prog_credit[alloc_die] || ($urandom_range(99) < 20)) break;
              alloc_die = alloc_die + 1'b1;
            end
          end else begin
            alloc_two[a] = ($urandom_range(99) < 60);
          end
        end
        // Releases: read frames at once; program frames when their time
        // has come, unless the phase holds them.
        if (!free_valid[a] && (held[a].size() > 0)) begin
          if (a != 0) begin
            free_valid[a] = 1'b1;
          end else begin
            free_valid[a] = !prog_forever && (cyc >= prog_until[0]);
          end
          free_frame[a] = held[a][0];
        end
      end
      rst_n = (cyc != RESET_CYCLE);
    end
    $display(
        "figure: program grants %0d, read grants %0d one-frame %0d two-frame, %0d cycles %s %0d %s",
        n_prog, n_one, n_two, n_full, "of read requests with the program pool full,", n_none,
        "of requests with no frame free");
    if (n_prog < MIN_EVENTS || n_one < MIN_EVENTS || n_two < MIN_EVENTS ||
        n_full < MIN_EVENTS || n_none < MIN_EVENTS) begin
      $fatal(1, "tb_idn_buf_credit: stimulus did not reach every kind of grant and wait");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
