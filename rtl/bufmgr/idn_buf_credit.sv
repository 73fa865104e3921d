// idn_buf_credit: frame credits of the buffer manager. Passes at most one frame request at
// a time to the free list and decides which. Port 0 (the front end) asks for one frame of
// a program of die alloc_die_i; ports 1..NUM_ALLOC-1 (the channel sequencers) ask for the
// one or two frames of a read (alloc_two_i), granted whole in one pulse by the free list.
// Program credits: the frames of a die's programs not yet through data-in (granted and not
// released) number at most CFG.prog_die_frames, and those of all dies at most the program
// pool (num_frames - read_frames), so programs never hold the read share.
// Order: the requests present (for port 0 only while its die and the pool have room) are
// taken one at a time in round-robin order; a taken request waits only until the free list
// holds its frame count, and nothing else is taken meanwhile, so the count it waits for
// only grows (frames only return) and no request is passed over for ever.
// Latency: a request is taken one cycle after it is seen and passed to the free list in the
// next cycle that has its frames; the free list grants one frame a cycle later, two frames
// two cycles later. One grant every three cycles at most.
// Handshakes: alloc_req_i levels held (with alloc_two_i, and alloc_die_i for port 0) until
// granted; alloc_gnt_i the free list's grant pulse; rel_valid_i the releases accepted by the
// free list, one per cycle at most.
module idn_buf_credit #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           NUM_ALLOC  = 2,
    localparam int unsigned           NUM_DIES   = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned           NUM_FRAMES = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           FRAME_W    = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           DIE_W      = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           COUNT_W    = $clog2(NUM_FRAMES + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Frame requests of the requesters, and as passed to the free list
    input  logic                alloc_req_i  [NUM_ALLOC],
    input  logic                alloc_two_i  [NUM_ALLOC],
    input  logic [   DIE_W-1:0] alloc_die_i,
    output logic                alloc_req_o  [NUM_ALLOC],
    output logic                alloc_two_o  [NUM_ALLOC],
    // Grants of the free list and the free frame count
    input  logic                alloc_gnt_i  [NUM_ALLOC],
    input  logic [ FRAME_W-1:0] alloc_frame_i,             // frame of a program grant
    input  logic [ COUNT_W-1:0] free_frames_i,
    // Frame releases accepted by the free list
    input  logic                rel_valid_i  [NUM_ALLOC],
    input  logic [ FRAME_W-1:0] rel_frame_i  [NUM_ALLOC],
    // Program credits: die d may take a program frame; frames held by programs
    output logic [NUM_DIES-1:0] prog_credit_o,
    output logic [ COUNT_W-1:0] prog_frames_o
);

  localparam int unsigned DIE_CREDIT = CFG.prog_die_frames;
  localparam int unsigned PROG_POOL = idn_cfg_pkg::prog_pool_frames(CFG);
  localparam int unsigned DCNT_W = 2;  // frames per die, 0 .. prog_die_frames (3 at most)
  localparam int unsigned IDX_W = (NUM_ALLOC <= 2) ? 1 : $clog2(NUM_ALLOC);
  localparam int unsigned PORT_FE = 0;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_buf_credit: invalid configuration");
  end
  if (NUM_ALLOC < 2) begin : gen_alloc_check
    $error("idn_buf_credit: NUM_ALLOC must count the front end and at least one channel");
  end
  if (DIE_CREDIT >= (1 << DCNT_W)) begin : gen_credit_check
    $error("idn_buf_credit: prog_die_frames does not fit the per-die counters");
  end

  typedef logic [NUM_FRAMES-1:0] frame_vec_t;

  logic [NUM_ALLOC-1:0] req;
  logic [NUM_ALLOC-1:0] two;
  logic [NUM_ALLOC-1:0] gnt;
  logic [NUM_ALLOC-1:0] rel;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      req[a] = alloc_req_i[a];
      two[a] = alloc_two_i[a] && (a != PORT_FE);
      gnt[a] = alloc_gnt_i[a];
      rel[a] = rel_valid_i[a];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Program frames: set at the front end's grant with the program's die, cleared when the
  // frame is released (after the data-in of its plane, or a program dropped before its
  // data-in). The release is registered first; a frame counts one cycle longer, which only
  // delays the next program grant. A released frame reaches the free list's tail in the
  // release cycle and is granted two cycles later at the earliest, after its clear.
  // ---------------------------------------------------------------------------------------
  frame_vec_t held_q;
  logic [DIE_W-1:0] frame_die_q[NUM_FRAMES];
  logic rel_q;
  logic [FRAME_W-1:0] rel_frame_q;
  logic [FRAME_W-1:0] rel_frame;
  logic fe_gnt;
  logic [FRAME_W-1:0] fe_frame;
  logic clr;  // the registered release is a program frame
  logic [DIE_W-1:0] clr_die;
  logic [NUM_DIES-1:0][DCNT_W-1:0] die_cnt_q;
  logic [COUNT_W-1:0] prog_cnt_q;

  assign fe_gnt   = gnt[PORT_FE];
  assign fe_frame = alloc_frame_i;

  // One release per cycle (the free list's release arbiter): an OR of the ports' frames.
  always_comb begin
    rel_frame = '0;
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      rel_frame = rel_frame | (rel[a] ? rel_frame_i[a] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= 1'b0;
    end else begin
      rel_q <= (rel != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel != '0) begin
      rel_frame_q <= rel_frame;
    end
  end

  assign clr     = rel_q && held_q[rel_frame_q];
  assign clr_die = frame_die_q[rel_frame_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (clr) begin
        held_q[rel_frame_q] <= 1'b0;
      end
      if (fe_gnt) begin
        held_q[fe_frame] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fe_gnt) begin
      frame_die_q[fe_frame] <= alloc_die_i;
    end
  end

  for (genvar d = 0; d < NUM_DIES; d++) begin : gen_die_cnt
    logic inc;
    logic dec;

    assign inc = fe_gnt && (32'(alloc_die_i) == d);
    assign dec = clr && (32'(clr_die) == d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        die_cnt_q[d] <= '0;
      end else if (inc != dec) begin
        die_cnt_q[d] <= inc ? die_cnt_q[d] + 1'b1 : die_cnt_q[d] - 1'b1;
      end
    end

    assign prog_credit_o[d] = (32'(die_cnt_q[d]) < DIE_CREDIT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_cnt_q <= '0;
    end else if (fe_gnt != clr) begin
      prog_cnt_q <= fe_gnt ? prog_cnt_q + 1'b1 : prog_cnt_q - 1'b1;
    end
  end

  assign prog_frames_o = prog_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Order: one request taken at a time, from its take until its grant. A taken request of
  // the front end had its die's credit and pool room at the take; only program grants use
  // them, and none happens meanwhile.
  // ---------------------------------------------------------------------------------------
  logic [NUM_ALLOC-1:0] present;
  logic [NUM_ALLOC-1:0] take;
  logic [    IDX_W-1:0] take_idx;
  logic                 take_valid;
  logic                 cur_valid_q;
  logic [NUM_ALLOC-1:0] cur_q;
  logic                 cur_two_q;
  logic                 cur_frames;  // the free list holds the taken request's frames
  logic                 fe_room;

  assign fe_room = (32'(die_cnt_q[alloc_die_i]) < DIE_CREDIT) && (32'(prog_cnt_q) < PROG_POOL);

  always_comb begin
    present = req;
    present[PORT_FE] = req[PORT_FE] && fe_room;
  end

  idn_rr_arb #(
      .N(NUM_ALLOC)
  ) u_take_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (present & {NUM_ALLOC{!cur_valid_q}}),
      .ack_i  (take_valid),
      .gnt_o  (take),
      .idx_o  (take_idx),
      .valid_o(take_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      cur_two_q   <= 1'b0;
    end else if (cur_valid_q) begin
      if ((gnt & cur_q) != '0) begin
        cur_valid_q <= 1'b0;
        cur_q       <= '0;
        cur_two_q   <= 1'b0;
      end
    end else if (take_valid) begin
      cur_valid_q <= 1'b1;
      cur_q       <= take;
      cur_two_q   <= ((take & two) != '0);
    end
  end

  assign cur_frames = (32'(free_frames_i) >= (cur_two_q ? 2 : 1));

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      alloc_req_o[a] = cur_valid_q && cur_q[a] && cur_frames;
      alloc_two_o[a] = cur_two_q;
    end
  end

  logic unused_idx;
  assign unused_idx = ^take_idx;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  logic [NUM_ALLOC-1:0] req_out;
  logic [  COUNT_W-1:0] held_count;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      req_out[a] = alloc_req_o[a];
    end
    held_count = '0;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      held_count = held_count + COUNT_W'(held_q[f]);
    end
  end

  assert_one_request_passed :
  assert property (@(posedge clk_i) $onehot0(req_out));
  assert_grant_only_when_taken :
  assert property (@(posedge clk_i) (gnt & ~cur_q) == '0);
  assert_current_take_onehot :
  assert property (@(posedge clk_i) cur_valid_q |-> $onehot(cur_q));
  assert_one_release_per_cycle :
  assert property (@(posedge clk_i) $onehot0(rel));
  assert_program_frames_within_pool :
  assert property (@(posedge clk_i) 32'(prog_cnt_q) <= PROG_POOL);
  assert_program_count_matches_frames :
  assert property (@(posedge clk_i) prog_cnt_q == held_count);
  assert_program_frame_granted_once :
  assert property (@(posedge clk_i) fe_gnt |-> !held_q[fe_frame]);
  assert_program_grant_within_credit :
  assert property (@(posedge clk_i) fe_gnt |-> fe_room);
  assert_taken_request_held :
  assert property (@(posedge clk_i) cur_valid_q |-> ((req & cur_q) == cur_q));
  assert_taken_two_stable :
  assert property (@(posedge clk_i) cur_valid_q |-> (((two & cur_q) != '0) == cur_two_q));
  assert_taken_die_stable :
  assert property (@(posedge clk_i) (cur_valid_q && cur_q[PORT_FE] && !gnt[PORT_FE]) |=> $stable(
      alloc_die_i
  ));
  for (genvar d = 0; d < NUM_DIES; d++) begin : gen_die_assert
    assert_die_frames_within_credit :
    assert property (@(posedge clk_i) 32'(die_cnt_q[d]) <= DIE_CREDIT);
  end
`endif

endmodule
