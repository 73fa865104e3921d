// idn_buf_freelist_props: proof wrapper of idn_buf_freelist (per-port signals on packed
// ports, passed to the free list's unpacked ones). Keeps a reference set of the frames
// held by the users (granted and not yet released) and a fill counter, and checks the
// contract of doc/units/bufmgr.rst: no grant and no release during the fill, which counts
// free_frames_o up to num_frames; afterwards free_frames_o is num_frames minus the frames
// held, being granted or popped for a two-frame grant; a granted frame is never one that is
// held, and the two frames of a two-frame grant differ; the first num_frames frames granted
// after reset are 0, 1, 2, ... in order; grants are one-hot, registered (one frame only to
// a port that asked for one a cycle before, two only to one that asked for two two cycles
// before), never to one port in two cycles in a row, and some grant follows within two
// cycles whenever a port asks (and was not granted in this cycle) for no more frames than
// are free; a port that keeps asking for one frame waits at most NUM_ALLOC - 1 grants to
// others; at most one release is accepted per cycle and a pending release is never refused
// after the fill. Assumed: releases keep valid and frame until ready, release only held
// frames (from the grant pulse on), and no two ports release the same frame at once; a
// port changes its frame count only after three cycles without a request. Under FORMAL
// the checks are immediate assertions for Yosys read_slang; otherwise concurrent SVA.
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
    input  logic [NUM_ALLOC-1:0]              alloc_two_i,
    output logic [NUM_ALLOC-1:0]              alloc_gnt_o,
    output logic [          1:0][FRAME_W-1:0] alloc_frame_o,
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
  logic               alloc_two [NUM_ALLOC];
  logic               alloc_gnt [NUM_ALLOC];
  logic               free_valid[NUM_ALLOC];
  logic               free_ready[NUM_ALLOC];
  logic [FRAME_W-1:0] free_frame[NUM_ALLOC];

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_ports
    assign alloc_req[a]    = alloc_req_i[a];
    assign alloc_two[a]    = alloc_two_i[a];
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
      .alloc_two_i  (alloc_two),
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
  logic                  granted_two;  // the grant of this cycle carries two frames
  logic [           1:0] gnt_frames;  // frames granted in this cycle
  logic [    FILL_W-1:0] fill_q;
  logic                  filling;
  logic [NUM_FRAMES-1:0] held_q;
  logic [   COUNT_W-1:0] held_count;
  logic [   COUNT_W-1:0] free_exp;  // free frames but those granted or popped for a grant
  logic [   COUNT_W-1:0] free_exp_q;
  logic [   COUNT_W-1:0] free_frames_q;
  logic                  count_checked_q;
  logic [    FILL_W-1:0] seq_q;
  logic [ NUM_ALLOC-1:0] req_q;
  logic [ NUM_ALLOC-1:0] req_qq;
  logic [ NUM_ALLOC-1:0] req_qqq;
  logic [ NUM_ALLOC-1:0] two_q;
  logic [ NUM_ALLOC-1:0] two_qq;
  logic [ NUM_ALLOC-1:0] two_held;  // the port asked in one of the last three cycles
  logic [ NUM_ALLOC-1:0] gnt_two;  // per port: the grant of this cycle is a two-frame one
  logic [ NUM_ALLOC-1:0] gnt_legal;
  logic [ NUM_ALLOC-1:0] ask_fits;  // asks for no more frames than are free, not granted
  logic [ NUM_ALLOC-1:0] free_fire;
  logic                  alloc_onehot0;
  logic                  free_onehot0;
  logic                  grant_due;
  logic                  grant_due_q;
  logic                  grant_due_qq;
  logic                  granted_q;
  logic                  frame_fresh;
  logic                  frame_in_order;
  logic                  release_taken;

  // A port's count is stable from a request for three cycles, so the count of a grant (two
  // cycles after its pick at most) is the one of the cycle before.
  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      two_held[a] = req_q[a] || req_qq[a] || req_qqq[a];
      gnt_two[a] = alloc_gnt_o[a] && two_q[a];
      gnt_legal[a] = !alloc_gnt_o[a] || (req_q[a] && !two_q[a]) || (req_qq[a] && two_qq[a]);
      ask_fits[a]  = alloc_req_i[a] && !alloc_gnt_o[a] &&
                     (32'(free_frames_o) >= (alloc_two_i[a] ? 2 : 1));
    end
  end

  assign granted = (alloc_gnt_o != '0);
  assign granted_two = (gnt_two != '0);
  assign gnt_frames = granted ? (granted_two ? 2'd2 : 2'd1) : 2'd0;
  assign filling = (fill_q != FILL_W'(NUM_FRAMES));
  assign free_fire = free_valid_i & free_ready_o;
  assign alloc_onehot0 = ((alloc_gnt_o & (alloc_gnt_o - 1'b1)) == '0);
  assign free_onehot0 = ((free_ready_o & (free_ready_o - 1'b1)) == '0);
  assign free_exp = COUNT_W'(NUM_FRAMES) - held_count - COUNT_W'(gnt_frames);
  assign grant_due = !filling && (ask_fits != '0);
  assign frame_fresh = !granted ||
                       ((32'(alloc_frame_o[0]) < NUM_FRAMES) && !held_q[alloc_frame_o[0]] &&
                        (!granted_two || ((32'(alloc_frame_o[1]) < NUM_FRAMES) &&
                                          !held_q[alloc_frame_o[1]] &&
                                          (alloc_frame_o[1] != alloc_frame_o[0]))));
  assign frame_in_order = !granted || (seq_q == FILL_W'(NUM_FRAMES)) ||
                          ((FILL_W'(alloc_frame_o[0]) == seq_q) &&
                           (!granted_two || (seq_q + 1'b1 == FILL_W'(NUM_FRAMES)) ||
                            (FILL_W'(alloc_frame_o[1]) == seq_q + 1'b1)));
  assign release_taken = filling || (free_valid_i == '0) || (free_fire != '0);

  always_comb begin
    held_count = '0;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      held_count = held_count + COUNT_W'(held_q[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q          <= '0;
      seq_q           <= '0;
      req_q           <= '0;
      req_qq          <= '0;
      req_qqq         <= '0;
      two_q           <= '0;
      two_qq          <= '0;
      free_exp_q      <= '0;
      free_frames_q   <= '0;
      count_checked_q <= 1'b0;
      grant_due_q     <= 1'b0;
      grant_due_qq    <= 1'b0;
      granted_q       <= 1'b0;
    end else begin
      granted_q       <= granted;
      req_q           <= alloc_req_i;
      req_qq          <= req_q;
      req_qqq         <= req_qq;
      two_q           <= alloc_two_i;
      two_qq          <= two_q;
      free_exp_q      <= free_exp;
      free_frames_q   <= free_frames_o;
      count_checked_q <= !filling;
      grant_due_q     <= grant_due;
      grant_due_qq    <= grant_due_q;
      if (filling) begin
        fill_q <= fill_q + 1'b1;
      end
      if (granted && (seq_q != FILL_W'(NUM_FRAMES))) begin
        seq_q <= ((32'(seq_q) + 32'(gnt_frames)) >= NUM_FRAMES) ? FILL_W'(NUM_FRAMES) :
                 seq_q + FILL_W'(gnt_frames);
      end
    end
  end

  // The free count of the cycle before is the expected one of that cycle less the frame
  // popped then for a two-frame grant of this cycle (popped two cycles before this grant).
  logic count_right;
  assign count_right = !count_checked_q || (free_frames_q == free_exp_q - COUNT_W'(granted_two));

  // A user holds a frame from its grant pulse on (it may release it in that cycle) until
  // its release is accepted.
  logic [NUM_FRAMES-1:0] granting;
  logic [NUM_FRAMES-1:0] releasing;
  logic [NUM_FRAMES-1:0] holding;

  always_comb begin
    granting  = '0;
    releasing = '0;
    if (granted && (32'(alloc_frame_o[0]) < NUM_FRAMES)) begin
      granting[alloc_frame_o[0]] = 1'b1;
    end
    if (granted_two && (32'(alloc_frame_o[1]) < NUM_FRAMES)) begin
      granting[alloc_frame_o[1]] = 1'b1;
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
    assign wait_grant[a] = granted && !alloc_gnt_o[a] && req_q[a] && !two_q[a];
    assign wait_below[a] = (wait_q[a] < WAIT_W'(WAIT_MAX));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[a] <= '0;
      end else if (!req_q[a] || two_q[a] || alloc_gnt_o[a]) begin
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
      gnt_q          <= '0;
      free_waiting_q <= '0;
    end else begin
      past_q         <= 1'b1;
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
      if (rst_ni && past_q && two_held[a]) begin
        assume_two_stable_while_asking : assume (alloc_two_i[a] == two_q[a]);
      end
      if (rst_ni && past_q) begin
        assert_gnt_only_after_request : assert (gnt_legal[a]);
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
      assert_free_frames_after_fill : assert (count_right);
      assert_gnt_onehot : assert (alloc_onehot0);
      assert_granted_frame_not_held : assert (frame_fresh);
      assert_first_frames_in_order : assert (frame_in_order);
      assert_one_release_per_cycle : assert (free_onehot0);
      assert_pending_release_taken : assert (release_taken);
    end
    if (rst_ni && past_q && grant_due_qq) begin
      assert_gnt_when_requested_and_free : assert (granted || granted_q);
    end
  end

  // Reachability (cover task): every frame held while a port asks, and a released frame
  // granted again.
  always_comb begin
    if (rst_ni) begin
      cover_all_frames_held :
      cover (!filling && (held_count == COUNT_W'(NUM_FRAMES)) && (alloc_req_i != '0));
      cover_released_frame_granted : cover (granted && (seq_q == FILL_W'(NUM_FRAMES)));
      cover_two_frame_grant : cover (granted_two && (seq_q == FILL_W'(NUM_FRAMES)));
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
    assume_two_stable_while_asking :
    assume property (@(posedge clk_i) two_held[a] |-> (alloc_two_i[a] == two_q[a]));
    assert_gnt_only_after_request :
    assert property (@(posedge clk_i) gnt_legal[a]);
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
  assert property (@(posedge clk_i) count_right);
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
  assert property (@(posedge clk_i) grant_due_qq |-> (granted || granted_q));
`endif

endmodule
