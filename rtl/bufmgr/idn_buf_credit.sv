// idn_buf_credit: frame credits of the buffer manager. Passes at most one frame request at
// a time to the free list and decides which: programs (port 0, the front end) hold at most
// num_frames - READ_RESERVE frames before their ops leave the die scheduler, and the channel
// sequencers (ports 1..NUM_ALLOC-1, reads) allocate under a lock that lets one channel at a
// time finish a two-plane allocation, so the reserve always completes one read.
// Lock: a channel granted a frame outside a lock takes the lock for one more grant, its
// two-plane read's second frame (asked for at once); the lock ends at that grant, or when
// the channel has not asked for LOCK_GAP cycles. A channel whose reads may not come in
// pairs (alloc_chain_i: a one-plane read of it is in flight) keeps the lock over every
// grant while it keeps asking. During the lock no other channel is passed, and a program
// only while two frames or more are free. So at most one read holds part of its frames.
// Latency: a request is chosen one cycle after it is seen and passed to the free list in
// the next; the free list grants it a cycle later. One grant every three cycles at most.
// Handshakes: alloc_req_i levels held until granted; alloc_gnt_i the free list's grant
// pulse; prog_disp_valid_i one-cycle events (a program op accepted by its sequencer).
module idn_buf_credit #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_ALLOC  = 2,
    localparam int unsigned           NUM_CH     = NUM_ALLOC - 1,
    localparam int unsigned           NUM_FRAMES = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           FRAME_W    = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           COUNT_W    = $clog2(NUM_FRAMES + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Frame requests of the requesters, and as passed to the free list
    input  logic                            alloc_req_i      [NUM_ALLOC],
    output logic                            alloc_req_o      [NUM_ALLOC],
    // Grants of the free list and the free frame count
    input  logic                            alloc_gnt_i      [NUM_ALLOC],
    input  logic [FRAME_W-1:0]              alloc_frame_i,
    input  logic [COUNT_W-1:0]              free_frames_i,
    // Channels whose frame requests may not come in pairs (a one-plane read in flight)
    input  logic                            alloc_chain_i    [   NUM_CH],
    // Frame releases accepted by the free list
    input  logic                            rel_valid_i      [NUM_ALLOC],
    input  logic [FRAME_W-1:0]              rel_frame_i      [NUM_ALLOC],
    // Program ops accepted by the channel sequencers, with their frames
    input  logic                            prog_disp_valid_i[   NUM_CH],
    input  logic                            prog_disp_two_i  [   NUM_CH],
    input  logic [        1:0][FRAME_W-1:0] prog_disp_frame_i[   NUM_CH],
    // Frames held by programs not yet dispatched
    output logic [COUNT_W-1:0]              prog_frames_o
);

  // Frames kept from programs: one two-plane read.
  localparam int unsigned READ_RESERVE = 2;
  localparam int unsigned PROG_MAX = NUM_FRAMES - READ_RESERVE;
  // Cycles after its grant in which a channel asks again to keep the lock.
  localparam int unsigned LOCK_GAP = 2;
  localparam int unsigned GAP_W = $clog2(LOCK_GAP + 1);
  localparam int unsigned IDX_W = (NUM_ALLOC <= 2) ? 1 : $clog2(NUM_ALLOC);
  localparam int unsigned PORT_FE = 0;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_buf_credit: invalid configuration");
  end
  if (NUM_ALLOC < 2) begin : gen_alloc_check
    $error("idn_buf_credit: NUM_ALLOC must count the front end and at least one channel");
  end
  if (NUM_FRAMES <= READ_RESERVE) begin : gen_frames_check
    $error("idn_buf_credit: the buffer must hold more frames than the read reserve");
  end

  typedef logic [NUM_FRAMES-1:0] frame_vec_t;

  logic [NUM_ALLOC-1:0] req;
  logic [NUM_ALLOC-1:0] gnt;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      req[a] = alloc_req_i[a];
      gnt[a] = alloc_gnt_i[a];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frames of programs not yet dispatched: set at the front end's grant, cleared when a
  // program op carrying the frame is accepted by a sequencer, or when the frame is released
  // (a program dropped before dispatch). Clears are registered first; a frame counts one
  // cycle longer, which only delays the next program grant.
  // ---------------------------------------------------------------------------------------
  frame_vec_t               held_q;
  frame_vec_t               clr_d;
  frame_vec_t               clr_q;
  frame_vec_t               set_vec;
  logic       [COUNT_W-1:0] prog_cnt_q;
  logic       [COUNT_W-1:0] prog_cnt_d;
  logic       [COUNT_W-1:0] clr_cnt;

  always_comb begin
    clr_d = '0;
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      if (prog_disp_valid_i[c]) begin
        clr_d[prog_disp_frame_i[c][0]] = 1'b1;
        if (prog_disp_two_i[c]) begin
          clr_d[prog_disp_frame_i[c][1]] = 1'b1;
        end
      end
    end
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      if (rel_valid_i[a]) begin
        clr_d[rel_frame_i[a]] = 1'b1;
      end
    end
  end

  always_comb begin
    set_vec = '0;
    if (gnt[PORT_FE]) begin
      set_vec[alloc_frame_i] = 1'b1;
    end
  end

  always_comb begin
    clr_cnt = '0;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      clr_cnt = clr_cnt + COUNT_W'(held_q[f] && clr_q[f]);
    end
  end

  assign prog_cnt_d = prog_cnt_q + COUNT_W'(gnt[PORT_FE]) - clr_cnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      clr_q      <= '0;
      prog_cnt_q <= '0;
    end else begin
      held_q     <= (held_q & ~clr_q) | set_vec;
      clr_q      <= clr_d;
      prog_cnt_q <= prog_cnt_d;
    end
  end

  assign prog_frames_o = prog_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Read lock: a grant outside the lock locks its channel for the next grant; the grant
  // under the lock ends it (a lock chained over the channel's later requests would give one
  // channel every returned frame while the others' buses idle). A channel that stops asking
  // for LOCK_GAP cycles has no partial allocation left and ends the lock too. When a
  // channel mixes one-plane and two-plane reads, a pair of grants can be a one-plane read's
  // frame and the first of a two-plane read: ending the lock there would let another
  // channel take the last free frame while two reads each wait for a frame that the
  // programs' frames never return. A lock that saw the channel's alloc_chain_i at a grant
  // is therefore chained until the channel stops asking (the pair count is then unknown).
  // ---------------------------------------------------------------------------------------
  logic             lock_q;
  logic             lock_chain_q;
  logic [IDX_W-1:0] lock_idx_q;
  logic [GAP_W-1:0] gap_q;
  logic             rd_gnt;
  logic [IDX_W-1:0] rd_gnt_idx;
  logic             gnt_chain;  // the granted channel's reads may not come in pairs
  logic             lock_req;  // the holder asks for a frame

  always_comb begin
    rd_gnt     = 1'b0;
    rd_gnt_idx = '0;
    gnt_chain  = 1'b0;
    lock_req   = 1'b0;
    for (int unsigned a = 1; a < NUM_ALLOC; a++) begin
      if (gnt[a]) begin
        rd_gnt     = 1'b1;
        rd_gnt_idx = rd_gnt_idx | IDX_W'(a);
        gnt_chain  = gnt_chain | alloc_chain_i[a-1];
      end
      if (32'(lock_idx_q) == a) begin
        lock_req = lock_req | req[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q       <= 1'b0;
      lock_chain_q <= 1'b0;
      lock_idx_q   <= '0;
      gap_q        <= '0;
    end else if (rd_gnt) begin
      lock_q       <= !lock_q || lock_chain_q || gnt_chain;
      lock_chain_q <= (lock_q && lock_chain_q) || gnt_chain;
      lock_idx_q   <= rd_gnt_idx;
      gap_q        <= '0;
    end else if (lock_q) begin
      if (lock_req) begin
        gap_q <= '0;
      end else if (gap_q == GAP_W'(LOCK_GAP - 1)) begin
        lock_q       <= 1'b0;
        lock_chain_q <= 1'b0;
        gap_q        <= '0;
      end else begin
        gap_q <= gap_q + 1'b1;
      end
    end else begin
      lock_chain_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Choice: one request in work at a time, from its choice until its grant, so the frame
  // count and the lock that the choice used cannot change under it (frames only return).
  // ---------------------------------------------------------------------------------------
  logic [NUM_ALLOC-1:0] elig;
  logic [NUM_ALLOC-1:0] choice;
  logic [    IDX_W-1:0] choice_idx;
  logic                 choice_valid;
  logic                 cur_valid_q;
  logic [NUM_ALLOC-1:0] cur_q;

  always_comb begin
    elig[PORT_FE] = req[PORT_FE] && (32'(prog_cnt_q) < PROG_MAX) &&
                    (32'(free_frames_i) >= (lock_q ? 2 : 1));
    for (int unsigned a = 1; a < NUM_ALLOC; a++) begin
      elig[a] = req[a] && (free_frames_i != '0) && (!lock_q || (32'(lock_idx_q) == a));
    end
  end

  idn_rr_arb #(
      .N(NUM_ALLOC)
  ) u_choice_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (elig & {NUM_ALLOC{!cur_valid_q}}),
      .ack_i  (choice_valid),
      .gnt_o  (choice),
      .idx_o  (choice_idx),
      .valid_o(choice_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
    end else if (cur_valid_q) begin
      // Granted, or withdrawn by its requester: a grant follows a take one cycle later and
      // no take happens while the request is low, so a low request with no grant has none
      // in flight.
      if (((gnt & cur_q) != '0) || ((req & cur_q) == '0)) begin
        cur_valid_q <= 1'b0;
        cur_q       <= '0;
      end
    end else if (choice_valid) begin
      cur_valid_q <= 1'b1;
      cur_q       <= choice;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      alloc_req_o[a] = cur_valid_q && cur_q[a] && req[a];
    end
  end

  logic unused_idx;
  assign unused_idx = ^choice_idx;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  logic [NUM_ALLOC-1:0] req_out;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      req_out[a] = alloc_req_o[a];
    end
  end

  assert_one_request_passed :
  assert property (@(posedge clk_i) $onehot0(req_out));
  assert_grant_only_when_passed :
  assert property (@(posedge clk_i) (gnt & ~cur_q) == '0);
  assert_current_choice_onehot :
  assert property (@(posedge clk_i) cur_valid_q |-> $onehot(cur_q));
  assert_program_frames_within_credit :
  assert property (@(posedge clk_i) 32'(prog_cnt_q) <= PROG_MAX);
  assert_program_frame_granted_once :
  assert property (@(posedge clk_i) gnt[PORT_FE] |-> !(held_q[alloc_frame_i] && !clr_q[alloc_frame_i]));
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_disp_assert
    assert_dispatched_program_frame_held :
    assert property (@(posedge clk_i)
      prog_disp_valid_i[c] |-> held_q[prog_disp_frame_i[c][0]] &&
                               (!prog_disp_two_i[c] || held_q[prog_disp_frame_i[c][1]]));
  end
  assert_lock_holder_is_channel :
  assert property (@(posedge clk_i) lock_q |-> (lock_idx_q != IDX_W'(PORT_FE)));
  assert_no_other_channel_during_lock :
  assert property (@(posedge clk_i) (lock_q && rd_gnt) |-> (rd_gnt_idx == lock_idx_q));
  assert_chain_only_in_lock :
  assert property (@(posedge clk_i) lock_chain_q |-> lock_q);
`endif

endmodule
