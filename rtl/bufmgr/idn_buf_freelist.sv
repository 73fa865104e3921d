// idn_buf_freelist: free list of buffer frames. A FIFO of frame ids, filled after reset by
// a counter with 0 .. num_frames-1 (one per cycle; no grant and no free during the fill).
// Allocation: alloc_req_i are levels, alloc_two_i says the request is for two frames (held
// with the request). One round-robin pick per cycle among the ports whose frame count is
// in the FIFO; a pick pops one id in its cycle and, for two frames, a second in the next
// (no pick meanwhile). The grant is registered: alloc_gnt_o is a one-cycle pulse one cycle
// after the last pop, with the ids on alloc_frame_o (index 0 the first, 1 the second of a
// two-frame grant). A port granted in this cycle is masked for one cycle, so a requester
// that lowers its level after seeing the grant receives exactly one grant.
// Release: free_valid_i/free_ready_o with free_frame_i, one accepted per cycle (round
// robin). free_frames_o counts the frames in the FIFO.
module idn_buf_freelist #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_ALLOC  = 2,
    localparam int unsigned           NUM_FRAMES = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           FRAME_W    = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           COUNT_W    = $clog2(NUM_FRAMES + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Allocation
    input  logic                            alloc_req_i  [NUM_ALLOC],
    input  logic                            alloc_two_i  [NUM_ALLOC],
    output logic                            alloc_gnt_o  [NUM_ALLOC],
    output logic [        1:0][FRAME_W-1:0] alloc_frame_o,
    // Release
    input  logic                            free_valid_i [NUM_ALLOC],
    output logic                            free_ready_o [NUM_ALLOC],
    input  logic [FRAME_W-1:0]              free_frame_i [NUM_ALLOC],
    // Status
    output logic [COUNT_W-1:0]              free_frames_o
);

  localparam int unsigned IDX_W = (NUM_ALLOC <= 2) ? 1 : $clog2(NUM_ALLOC);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_buf_freelist: invalid configuration");
  end
  if (NUM_ALLOC < 1) begin : gen_alloc_check
    $error("idn_buf_freelist: NUM_ALLOC must be at least 1");
  end

  typedef logic [FRAME_W-1:0] frame_t;

  // Reset fill: init_q is high until every frame id has been pushed once.
  logic                   init_q;
  logic   [  COUNT_W-1:0] init_cnt_q;
  logic                   init_last;

  // FIFO of free frame ids.
  logic                   fifo_push;
  frame_t                 fifo_push_frame;
  logic                   fifo_in_ready;
  logic                   fifo_out_valid;
  logic                   fifo_pop;
  frame_t                 fifo_head;
  logic   [  COUNT_W-1:0] fifo_count;

  // Release arbitration.
  logic   [NUM_ALLOC-1:0] free_valid;
  logic   [NUM_ALLOC-1:0] free_ready;
  logic                   free_out_valid;
  logic                   free_out_ready;
  frame_t                 free_out_frame;
  logic   [    IDX_W-1:0] free_out_idx;

  // Allocation arbitration.
  logic   [NUM_ALLOC-1:0] alloc_req;
  logic   [NUM_ALLOC-1:0] alloc_two;
  logic   [NUM_ALLOC-1:0] alloc_req_masked;
  logic   [NUM_ALLOC-1:0] alloc_gnt;
  logic   [NUM_ALLOC-1:0] alloc_gnt_q;
  logic   [    IDX_W-1:0] alloc_idx;
  logic                   alloc_any;
  logic                   alloc_fire;
  logic                   pick_two;  // the pick of this cycle is for two frames
  logic                   second_q;  // the second pop of a two-frame pick is due
  logic   [NUM_ALLOC-1:0] second_port_q;
  logic                   fifo_two;  // the FIFO holds two ids or more
  frame_t                 alloc_frame_q                                          [2];

  assign init_last = (init_cnt_q == COUNT_W'(NUM_FRAMES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_cnt_q <= '0;
    end else if (init_q) begin
      init_cnt_q <= init_cnt_q + 1'b1;
      if (init_last) begin
        init_q <= 1'b0;
      end
    end
  end

  // Releases are accepted only after the fill; an id that is freed is allocated, so the
  // FIFO has room for it (the ready also requires room, as a guard).
  always_comb begin
    for (int unsigned i = 0; i < NUM_ALLOC; i++) begin
      free_valid[i]   = free_valid_i[i];
      free_ready_o[i] = free_ready[i];
    end
  end

  assign free_out_ready = !init_q && fifo_in_ready;

  idn_stream_arb #(
      .T(frame_t),
      .N(NUM_ALLOC)
  ) u_free_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (free_valid),
      .in_ready_o (free_ready),
      .in_data_i  (free_frame_i),
      .out_valid_o(free_out_valid),
      .out_ready_i(free_out_ready),
      .out_data_o (free_out_frame),
      .out_idx_o  (free_out_idx)
  );

  assign fifo_push       = init_q || (free_out_valid && free_out_ready);
  assign fifo_push_frame = init_q ? frame_t'(init_cnt_q) : free_out_frame;

  idn_fifo_sync #(
      .T    (frame_t),
      .DEPTH(NUM_FRAMES)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_push_frame),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

  // Allocation: the port granted last cycle has not seen its grant before this cycle. A
  // port asking for two frames takes part only while the FIFO holds two, so its second pop
  // in the next cycle always finds an id (releases only add ids). No pick happens in the
  // cycle of a second pop.
  always_comb begin
    for (int unsigned i = 0; i < NUM_ALLOC; i++) begin
      alloc_req[i] = alloc_req_i[i];
      alloc_two[i] = alloc_two_i[i];
    end
  end

  assign fifo_two = (32'(fifo_count) >= 2);
  assign alloc_req_masked = alloc_req & ~alloc_gnt_q & ~(alloc_two & {NUM_ALLOC{!fifo_two}}) &
                            {NUM_ALLOC{fifo_out_valid && !init_q && !second_q}};
  assign alloc_fire = alloc_any;
  assign pick_two = alloc_fire && ((alloc_gnt & alloc_two) != '0);
  assign fifo_pop = alloc_fire || second_q;

  idn_rr_arb #(
      .N(NUM_ALLOC)
  ) u_alloc_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (alloc_req_masked),
      .ack_i  (alloc_fire),
      .gnt_o  (alloc_gnt),
      .idx_o  (alloc_idx),
      .valid_o(alloc_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_gnt_q   <= '0;
      second_q      <= 1'b0;
      second_port_q <= '0;
    end else begin
      second_q      <= pick_two;
      second_port_q <= pick_two ? alloc_gnt : '0;
      if (second_q) begin
        alloc_gnt_q <= second_port_q;
      end else begin
        alloc_gnt_q <= alloc_fire && !pick_two ? alloc_gnt : '0;
      end
    end
  end

  // Frame ids: datapath registers loaded with each pop (the first, then the second).
  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      alloc_frame_q[0] <= fifo_head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_q) begin
      alloc_frame_q[1] <= fifo_head;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_ALLOC; i++) begin
      alloc_gnt_o[i] = alloc_gnt_q[i];
    end
  end

  assign alloc_frame_o[0] = alloc_frame_q[0];
  assign alloc_frame_o[1] = alloc_frame_q[1];
  assign free_frames_o = fifo_count;

  logic unused_idx;
  assign unused_idx = ^{alloc_idx, free_out_idx};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Frames handed out and not yet returned.
  logic [NUM_FRAMES-1:0] allocated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      if (fifo_pop) begin
        allocated_q[fifo_head] <= 1'b1;
      end
      if (free_out_valid && free_out_ready) begin
        allocated_q[free_out_frame] <= 1'b0;
      end
    end
  end

  assert_no_double_free :
  assert property (@(posedge clk_i)
    (free_out_valid && free_out_ready) |-> allocated_q[free_out_frame]);
  assert_no_double_alloc :
  assert property (@(posedge clk_i) fifo_pop |-> !allocated_q[fifo_head]);
  assert_free_frame_in_range :
  assert property (@(posedge clk_i)
    (free_out_valid && free_out_ready) |-> (32'(free_out_frame) < NUM_FRAMES));
  assert_alloc_gnt_onehot :
  assert property (@(posedge clk_i) $onehot0(alloc_gnt_q));
  assert_alloc_only_when_free :
  assert property (@(posedge clk_i) fifo_pop |-> fifo_out_valid);
  assert_second_pop_alone :
  assert property (@(posedge clk_i) second_q |-> !alloc_fire);
  assert_second_pop_onehot :
  assert property (@(posedge clk_i) second_q |-> $onehot(second_port_q));
  assert_free_list_never_overflows :
  assert property (@(posedge clk_i) fifo_push |-> fifo_in_ready);
  assert_free_count_in_range :
  assert property (@(posedge clk_i) 32'(fifo_count) <= NUM_FRAMES);

  for (genvar i = 0; i < NUM_ALLOC; i++) begin : gen_free_hs
    // Release of the previous cycle, to check that a waiting release does not change.
    frame_t free_frame_q;
    logic   waiting_q;

    always_ff @(posedge clk_i) begin
      free_frame_q <= free_frame_i[i];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= free_valid_i[i] && !free_ready_o[i];
      end
    end

    assert_free_valid_held :
    assert property (@(posedge clk_i) waiting_q |-> free_valid_i[i]);
    assert_free_frame_stable :
    assert property (@(posedge clk_i) waiting_q |-> (free_frame_i[i] == free_frame_q));
  end
`endif

endmodule
