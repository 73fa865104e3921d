// idn_buf_freelist_props: proof wrapper of idn_buf_freelist (per-port signals on packed
// ports, passed to the free list's unpacked ones). Keeps a reference set of the frames
// held by the users (granted and not yet released) and a fill counter, and checks the
// contract of doc/units/bufmgr.rst: no grant and no release during the fill, which counts
// free_frames_o up to num_frames; afterwards free_frames_o is num_frames minus the frames
// held or being granted; a granted frame is never one that is held; the first num_frames
// grants after reset give frames 0, 1, 2, ... in order; grants are one-hot, registered
// (only to a port that requested in the cycle before), never to one port in two cycles in a
// row, and given whenever a port asks (and was not granted in this cycle) while a frame is
// free; a port that keeps asking waits at most NUM_ALLOC - 1 grants to others; at most one
// release is accepted per cycle and a pending release is never refused after the fill.
// Assumed: releases keep valid and frame until ready, release only held frames (from the
// grant pulse on), and no two
// ports release the same frame at once. Under FORMAL the checks are immediate assertions
// for Yosys read_slang; otherwise the same properties are concurrent SVA for Verilator.
module idn_buf_freelist_props #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_BOOT,
    parameter  int unsigned           NUM_ALLOC  = 3,
    localparam int unsigned           NUM_FRAMES = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           FRAME_W    = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           COUNT_W    = $clog2(NUM_FRAMES + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Allocation
    input  logic [NUM_ALLOC-1:0]              alloc_req_i,
    output logic [NUM_ALLOC-1:0]              alloc_gnt_o,
    output logic [  FRAME_W-1:0]              alloc_frame_o,
    // Release
    input  logic [NUM_ALLOC-1:0]              free_valid_i,
    output logic [NUM_ALLOC-1:0]              free_ready_o,
    input  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame_i,
    // Status
    output logic [  COUNT_W-1:0]              free_frames_o
);

  // The fill counter stops at num_frames; the wait counters count to NUM_ALLOC - 1 and
  // have one more bit to show a count past the bound.
  localparam int unsigned FILL_W = COUNT_W;
  localparam int unsigned WAIT_W = $clog2(NUM_ALLOC + 1) + 1;
  localparam int unsigned WAIT_MAX = NUM_ALLOC - 1;

  logic               alloc_req [NUM_ALLOC];
  logic               alloc_gnt [NUM_ALLOC];
  logic               free_valid[NUM_ALLOC];
  logic               free_ready[NUM_ALLOC];
  logic [FRAME_W-1:0] free_frame[NUM_ALLOC];

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_ports
    assign alloc_req[a]    = alloc_req_i[a];
    assign alloc_gnt_o[a]  = alloc_gnt[a];
    assign free_valid[a]   = free_valid_i[a];
    assign free_ready_o[a] = free_ready[a];
    assign free_frame[a]   = free_frame_i[a];
  end

  idn_buf_freelist #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (alloc_req),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_frame_o(alloc_frame_o),
      .free_valid_i (free_valid),
      .free_ready_o (free_ready),
      .free_frame_i (free_frame),
      .free_frames_o(free_frames_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  logic                  granted;
  logic [    FILL_W-1:0] fill_q;
  logic                  filling;
  logic [NUM_FRAMES-1:0] held_q;
  logic [   COUNT_W-1:0] held_count;
  logic [   COUNT_W-1:0] free_count;
  logic [    FILL_W-1:0] seq_q;
  logic [ NUM_ALLOC-1:0] req_q;
  logic [ NUM_ALLOC-1:0] free_fire;
  logic                  alloc_onehot0;
  logic                  free_onehot0;
  logic                  grant_due;
  logic                  frame_fresh;
  logic                  frame_in_order;
  logic                  release_taken;

  assign granted = (alloc_gnt_o != '0);
  assign filling = (fill_q != FILL_W'(NUM_FRAMES));
  assign free_fire = free_valid_i & free_ready_o;
  assign alloc_onehot0 = ((alloc_gnt_o & (alloc_gnt_o - 1'b1)) == '0);
  assign free_onehot0 = ((free_ready_o & (free_ready_o - 1'b1)) == '0);
  assign free_count = COUNT_W'(NUM_FRAMES) - held_count - COUNT_W'(granted);
  assign grant_due = !filling && (free_count != '0) && ((alloc_req_i & ~alloc_gnt_o) != '0);
  assign frame_fresh = !granted || ((32'(alloc_frame_o) < NUM_FRAMES) && !held_q[alloc_frame_o]);
  assign frame_in_order = !granted || (seq_q == FILL_W'(NUM_FRAMES)) ||
                          (FILL_W'(alloc_frame_o) == seq_q);
  assign release_taken = filling || (free_valid_i == '0) || (free_fire != '0);

  always_comb begin
    held_count = '0;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      held_count = held_count + COUNT_W'(held_q[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      seq_q  <= '0;
      req_q  <= '0;
    end else begin
      req_q <= alloc_req_i;
      if (filling) begin
        fill_q <= fill_q + 1'b1;
      end
      if (granted && (seq_q != FILL_W'(NUM_FRAMES))) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // A user holds a frame from its grant pulse on (it may release it in that cycle) until
  // its release is accepted.
  logic [NUM_FRAMES-1:0] granting;
  logic [NUM_FRAMES-1:0] releasing;
  logic [NUM_FRAMES-1:0] holding;

  always_comb begin
    granting  = '0;
    releasing = '0;
    if (granted && (32'(alloc_frame_o) < NUM_FRAMES)) begin
      granting[alloc_frame_o] = 1'b1;
    end
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      if (free_fire[a] && (32'(free_frame_i[a]) < NUM_FRAMES)) begin
        releasing[free_frame_i[a]] = 1'b1;
      end
    end
  end

  assign holding = held_q | granting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= holding & ~releasing;
    end
  end

  // Release rules of the users: only held frames, never one frame on two ports at once.
  logic [NUM_ALLOC-1:0] release_legal;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      release_legal[a] = !free_valid_i[a] ||
                         ((32'(free_frame_i[a]) < NUM_FRAMES) && holding[free_frame_i[a]]);
      for (int unsigned b = 0; b < NUM_ALLOC; b++) begin
        if ((b != a) && free_valid_i[a] && free_valid_i[b] &&
            (free_frame_i[b] == free_frame_i[a])) begin
          release_legal[a] = 1'b0;
        end
      end
    end
  end

  // Grants to other ports while a port keeps asking (its request of the decision cycle).
  logic [WAIT_W-1:0]    wait_q  [NUM_ALLOC];
  logic [NUM_ALLOC-1:0] wait_grant;
  logic [NUM_ALLOC-1:0] wait_below;

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_wait
    assign wait_grant[a] = granted && !alloc_gnt_o[a] && req_q[a];
    assign wait_below[a] = (wait_q[a] < WAIT_W'(WAIT_MAX));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[a] <= '0;
      end else if (!req_q[a] || alloc_gnt_o[a]) begin
        wait_q[a] <= '0;
      end else if (granted && (wait_q[a] != '1)) begin
        wait_q[a] <= wait_q[a] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
  logic [NUM_ALLOC-1:0] free_waiting;

  assign free_waiting = free_valid_i & ~free_ready_o;

`ifdef FORMAL
  logic                              init_q = 1'b1;
  logic                              past_q;
  logic                              grant_due_q;
  logic [NUM_ALLOC-1:0]              gnt_q;
  logic [NUM_ALLOC-1:0]              free_waiting_q;
  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame_q;

  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    free_frame_q <= free_frame_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q         <= 1'b0;
      grant_due_q    <= 1'b0;
      gnt_q          <= '0;
      free_waiting_q <= '0;
    end else begin
      past_q         <= 1'b1;
      grant_due_q    <= grant_due;
      gnt_q          <= alloc_gnt_o;
      free_waiting_q <= free_waiting;
    end
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      assume_release_held_frames : assume (release_legal == '1);
    end
  end

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_check
    always_comb begin
      if (rst_ni && past_q && free_waiting_q[a]) begin
        assume_free_valid_held : assume (free_valid_i[a]);
        assume_free_frame_stable : assume (free_frame_i[a] == free_frame_q[a]);
      end
      if (rst_ni && past_q && !req_q[a]) begin
        assert_gnt_only_after_request : assert (!alloc_gnt_o[a]);
      end
      if (rst_ni && past_q && gnt_q[a]) begin
        assert_no_gnt_in_two_cycles_in_a_row : assert (!alloc_gnt_o[a]);
      end
      if (rst_ni && wait_grant[a]) begin
        assert_wait_within_other_ports : assert (wait_below[a]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_no_gnt_no_release_during_fill : assert (!filling || (!granted && !free_ready_o));
      assert_free_frames_count_during_fill : assert (!filling || (free_frames_o == fill_q));
      assert_free_frames_after_fill : assert (filling || (free_frames_o == free_count));
      assert_gnt_onehot : assert (alloc_onehot0);
      assert_granted_frame_not_held : assert (frame_fresh);
      assert_first_frames_in_order : assert (frame_in_order);
      assert_one_release_per_cycle : assert (free_onehot0);
      assert_pending_release_taken : assert (release_taken);
    end
    if (rst_ni && past_q && grant_due_q) begin
      assert_gnt_when_requested_and_free : assert (granted);
    end
  end

  // Reachability (cover task): every frame held while a port asks, and a released frame
  // granted again.
  always_comb begin
    if (rst_ni) begin
      cover_all_frames_held :
      cover (!filling && (held_count == COUNT_W'(NUM_FRAMES)) && (alloc_req_i != '0));
      cover_released_frame_granted : cover (granted && (seq_q == FILL_W'(NUM_FRAMES)));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_release_held_frames :
  assume property (@(posedge clk_i) release_legal == '1);

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_check
    assume_free_valid_held :
    assume property (@(posedge clk_i) free_waiting[a] |=> free_valid_i[a]);
    assume_free_frame_stable :
    assume property (@(posedge clk_i) free_waiting[a] |=> $stable(free_frame_i[a]));
    assert_gnt_only_after_request :
    assert property (@(posedge clk_i) !alloc_req_i[a] |=> !alloc_gnt_o[a]);
    assert_no_gnt_in_two_cycles_in_a_row :
    assert property (@(posedge clk_i) alloc_gnt_o[a] |=> !alloc_gnt_o[a]);
    assert_wait_within_other_ports :
    assert property (@(posedge clk_i) wait_grant[a] |-> wait_below[a]);
  end

  assert_no_gnt_no_release_during_fill :
  assert property (@(posedge clk_i) filling |-> (!granted && (free_ready_o == '0)));
  assert_free_frames_count_during_fill :
  assert property (@(posedge clk_i) filling |-> (free_frames_o == fill_q));
  assert_free_frames_after_fill :
  assert property (@(posedge clk_i) !filling |-> (free_frames_o == free_count));
  assert_gnt_onehot :
  assert property (@(posedge clk_i) alloc_onehot0);
  assert_granted_frame_not_held :
  assert property (@(posedge clk_i) frame_fresh);
  assert_first_frames_in_order :
  assert property (@(posedge clk_i) frame_in_order);
  assert_one_release_per_cycle :
  assert property (@(posedge clk_i) free_onehot0);
  assert_pending_release_taken :
  assert property (@(posedge clk_i) release_taken);
  assert_gnt_when_requested_and_free :
  assert property (@(posedge clk_i) grant_due |=> granted);
`endif

endmodule
