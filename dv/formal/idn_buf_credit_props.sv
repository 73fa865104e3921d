// idn_buf_credit_props: proof wrapper of the buffer manager's frame economy, a reduced model
// of idn_bufmgr's allocation path: idn_buf_credit and the free list (the RTL, or with
// ABSTRACT its proved contract), per-port signals on packed ports. Port 0 is the front end
// (one program frame of die alloc_die_i per request), ports 1.. the channel sequencers (the
// one or two frames of a read). A model records the frames the requesters hold, of which
// kind (program with its die, or read), and checks: grants one-hot, only to a port that
// asks, whole (two distinct frames for two) and never of a held frame; program frames at
// most the program pool and, per die, prog_die_frames; the credit shown for a die never
// above what is left; a waiting request passed over by at most NUM_ALLOC - 1 grants (the
// front end's counted while its die and the pool have room); with WAITS, no read request
// waits READ_WAIT cycles and no program request PROG_WAIT cycles while it has room.
// Assumed: requests stay, with their frame count and die, until their grant; the front end
// asks for one frame; releases keep valid and frame until ready, release only held frames,
// never one frame on two ports; every read frame is offered for release within READ_HOLD
// cycles of its grant; program frames may be held for ever. Under FORMAL the checks are
// immediate assertions for Yosys read_slang; otherwise concurrent SVA for Verilator.
module idn_buf_credit_props #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_BOOT,
    parameter  int unsigned           NUM_ALLOC  = 3,
    parameter  int unsigned           READ_HOLD  = 8,
    parameter  int unsigned           READ_WAIT  = 96,
    parameter  int unsigned           PROG_WAIT  = 96,
    // Proof tasks: the waits (1) or the other properties (0); the bench checks all of them
    parameter  bit                    WAITS      = 1'b1,
    // The free list: the RTL (0), or its proved contract (1, for the proof tasks: a bitmap
    // of free frames, grants of frames chosen by nd_frame_i among the free ones, one or two
    // cycles after the pick, releases accepted where nd_rel_i says)
    parameter  bit                    ABSTRACT   = 1'b0,
    localparam int unsigned           NUM_FRAMES = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           NUM_DIES   = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned           FRAME_W    = idn_cfg_pkg::frame_bits(CFG),
    localparam int unsigned           DIE_W      = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           COUNT_W    = $clog2(NUM_FRAMES + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Frame requests and grants
    input  logic [NUM_ALLOC-1:0]              alloc_req_i,
    input  logic [NUM_ALLOC-1:0]              alloc_two_i,
    input  logic [    DIE_W-1:0]              alloc_die_i,
    output logic [NUM_ALLOC-1:0]              alloc_gnt_o,
    output logic [          1:0][FRAME_W-1:0] alloc_frame_o,
    // Releases
    input  logic [NUM_ALLOC-1:0]              free_valid_i,
    output logic [NUM_ALLOC-1:0]              free_ready_o,
    input  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame_i,
    // Choices of the abstract free list (unused with the RTL free list)
    input  logic [          1:0][FRAME_W-1:0] nd_frame_i,
    input  logic [NUM_ALLOC-1:0]              nd_rel_i,
    // Status
    output logic [ NUM_DIES-1:0]              prog_credit_o,
    output logic [  COUNT_W-1:0]              free_frames_o,
    output logic [  COUNT_W-1:0]              prog_frames_o
);

  localparam int unsigned DIE_CREDIT = CFG.prog_die_frames;
  localparam int unsigned PROG_POOL = idn_cfg_pkg::prog_pool_frames(CFG);
  localparam int unsigned AGE_W = $clog2(READ_HOLD + 1);
  localparam int unsigned WAIT_W = $clog2(((READ_WAIT > PROG_WAIT) ? READ_WAIT : PROG_WAIT) + 1);
  localparam int unsigned PORT_FE = 0;

  // ------------------------------------------------------------------------------------
  // Design: the allocation path of idn_bufmgr.
  // ------------------------------------------------------------------------------------
  logic               req         [NUM_ALLOC];
  logic               two         [NUM_ALLOC];
  logic               gnt         [NUM_ALLOC];
  logic               credit_req  [NUM_ALLOC];
  logic               credit_two  [NUM_ALLOC];
  logic               fvalid      [NUM_ALLOC];
  logic               fready      [NUM_ALLOC];
  logic [FRAME_W-1:0] fframe      [NUM_ALLOC];
  logic               rel_valid   [NUM_ALLOC];
  logic [COUNT_W-1:0] free_frames;

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_ports
    assign req[a]          = alloc_req_i[a];
    assign two[a]          = alloc_two_i[a];
    assign alloc_gnt_o[a]  = gnt[a];
    assign fvalid[a]       = free_valid_i[a];
    assign free_ready_o[a] = fready[a];
    assign fframe[a]       = free_frame_i[a];
    assign rel_valid[a]    = free_valid_i[a] && fready[a];
  end

  idn_buf_credit #(
      .CFG      (CFG),
      .NUM_ALLOC(NUM_ALLOC)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_req_i  (req),
      .alloc_two_i  (two),
      .alloc_die_i  (alloc_die_i),
      .alloc_req_o  (credit_req),
      .alloc_two_o  (credit_two),
      .alloc_gnt_i  (gnt),
      .alloc_frame_i(alloc_frame_o[0]),
      .free_frames_i(free_frames),
      .rel_valid_i  (rel_valid),
      .rel_frame_i  (fframe),
      .prog_credit_o(prog_credit_o),
      .prog_frames_o(prog_frames_o)
  );

  logic [1:0][FRAME_W-1:0] fl_frame;
  logic                    fl_choice_legal;  // abstract: the chosen frames free

  if (!ABSTRACT) begin : gen_rtl_freelist
    idn_buf_freelist #(
        .CFG      (CFG),
        .NUM_ALLOC(NUM_ALLOC)
    ) u_freelist (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_req_i  (credit_req),
        .alloc_two_i  (credit_two),
        .alloc_gnt_o  (gnt),
        .alloc_frame_o(fl_frame),
        .free_valid_i (fvalid),
        .free_ready_o (fready),
        .free_frame_i (fframe),
        .free_frames_o(free_frames)
    );

    assign fl_choice_legal = 1'b1;

    logic unused_choices;
    assign unused_choices = ^{nd_frame_i, nd_rel_i};
  end else begin : gen_abstract_freelist
    // The free list's contract (proved in idn_buf_freelist.sby): a request that fits is
    // picked (at most one passed at a time by the credit unit); its frames leave the free
    // set at the pick; the grant pulse follows one cycle later for one frame, two for two,
    // and the granted port is not picked again in its grant cycle; releases one per cycle.
    logic [NUM_FRAMES-1:0]              free_q;
    logic [ NUM_ALLOC-1:0]              pend_q;  // port of a grant in flight
    logic                               pend_two_q;
    logic                               pend_late_q;  // a two-frame grant one cycle away
    logic [           1:0][FRAME_W-1:0] pend_frame_q;
    logic [ NUM_ALLOC-1:0]              gnt_q;
    logic [ NUM_ALLOC-1:0]              ask;
    logic [ NUM_ALLOC-1:0]              rel_vec;
    logic                               pick;
    logic                               pick_two;
    logic [NUM_FRAMES-1:0]              take_vec;
    logic [NUM_FRAMES-1:0]              back_vec;
    logic [   COUNT_W-1:0]              free_count;

    always_comb begin
      free_count = '0;
      for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
        free_count = free_count + COUNT_W'(free_q[f]);
      end
      for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
        ask[a]     = credit_req[a] && !gnt_q[a] && (32'(free_count) >= (credit_two[a] ? 2 : 1));
        rel_vec[a] = nd_rel_i[a] && free_valid_i[a];
      end
    end

    logic [NUM_ALLOC-1:0] two_vec;

    always_comb begin
      for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
        two_vec[a] = credit_two[a];
      end
    end

    assign pick = (ask != '0) && (pend_q == '0);
    assign pick_two = pick && ((ask & two_vec) != '0);

    always_comb begin
      take_vec = '0;
      back_vec = '0;
      if (pick) begin
        take_vec[nd_frame_i[0]] = 1'b1;
        if (pick_two) begin
          take_vec[nd_frame_i[1]] = 1'b1;
        end
      end
      for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
        if (rel_vec[a]) begin
          back_vec[free_frame_i[a]] = 1'b1;
        end
      end
    end

    // The chosen frames are free and differ; the credit unit passes one request at a time.
    assign fl_choice_legal = !pick || (free_q[nd_frame_i[0]] && (!pick_two ||
                             (free_q[nd_frame_i[1]] && (nd_frame_i[1] != nd_frame_i[0])))) &&
                             ((ask & (ask - 1'b1)) == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q       <= '1;
        pend_q       <= '0;
        pend_two_q   <= 1'b0;
        pend_late_q  <= 1'b0;
        gnt_q        <= '0;
        pend_frame_q <= '0;
      end else begin
        free_q <= (free_q & ~take_vec) | back_vec;
        gnt_q  <= '0;
        if (pick) begin
          pend_q       <= ask;
          pend_two_q   <= pick_two;
          pend_late_q  <= pick_two;
          pend_frame_q <= nd_frame_i;
          if (!pick_two) begin
            gnt_q  <= ask;
            pend_q <= '0;
          end
        end else if (pend_late_q) begin
          pend_late_q <= 1'b0;
          gnt_q       <= pend_q;
          pend_q      <= '0;
        end
      end
    end

    logic [1:0][FRAME_W-1:0] gnt_frame_q;

    always_ff @(posedge clk_i) begin
      if (pick) begin
        gnt_frame_q <= nd_frame_i;
      end
    end

    for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_abs_ports
      assign gnt[a]    = gnt_q[a];
      assign fready[a] = rel_vec[a];
    end

    assign fl_frame    = gnt_frame_q;
    assign free_frames = free_count;

    logic unused_abs;
    assign unused_abs = ^{pend_two_q, pend_frame_q};
  end

  assign alloc_frame_o = fl_frame;
  assign free_frames_o = free_frames;

  // ------------------------------------------------------------------------------------
  // Reference model: frames held by the requesters, their kind, die and age.
  // ------------------------------------------------------------------------------------
  logic granted;
  logic gnt_fe;
  logic gnt_two;  // the grant of this cycle is for two frames
  logic [NUM_FRAMES-1:0] prog_q;  // held by a program
  logic [NUM_FRAMES-1:0] read_q;  // held by a read
  logic [DIE_W-1:0] die_q[NUM_FRAMES];
  logic [AGE_W-1:0] age_q[NUM_FRAMES];
  logic [NUM_FRAMES-1:0] granting;
  logic [NUM_FRAMES-1:0] releasing;
  logic [NUM_FRAMES-1:0] offered;  // on a release port with valid
  logic [NUM_ALLOC-1:0] free_fire;
  logic [NUM_ALLOC-1:0] gnt_vec;
  logic gnt_onehot0;
  logic gnt_asked;  // the granted port asks, for the count granted
  logic gnt_fresh;  // the granted frames are not held and differ
  logic [COUNT_W-1:0] prog_count;
  logic [COUNT_W-1:0] die_count[NUM_DIES];
  logic die_within;
  logic credit_right;
  logic fe_room;  // the front end's die and the pool have room (model)

  assign gnt_vec = alloc_gnt_o;
  assign granted = (gnt_vec != '0);
  assign gnt_fe = gnt_vec[PORT_FE];
  assign gnt_two = ((gnt_vec & alloc_two_i) != '0) && !gnt_fe;
  assign gnt_onehot0 = ((gnt_vec & (gnt_vec - 1'b1)) == '0);
  assign free_fire = free_valid_i & free_ready_o;
  assign gnt_asked = ((gnt_vec & ~alloc_req_i) == '0);
  assign gnt_fresh   = !granted ||
                       (!prog_q[alloc_frame_o[0]] && !read_q[alloc_frame_o[0]] &&
                        (!gnt_two || (!prog_q[alloc_frame_o[1]] && !read_q[alloc_frame_o[1]] &&
                                      (alloc_frame_o[1] != alloc_frame_o[0]))));

  always_comb begin
    granting  = '0;
    releasing = '0;
    offered   = '0;
    if (granted) begin
      granting[alloc_frame_o[0]] = 1'b1;
    end
    if (gnt_two) begin
      granting[alloc_frame_o[1]] = 1'b1;
    end
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      if (free_fire[a]) begin
        releasing[free_frame_i[a]] = 1'b1;
      end
      if (free_valid_i[a]) begin
        offered[free_frame_i[a]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
      read_q <= '0;
    end else begin
      prog_q <= (prog_q | (gnt_fe ? granting : '0)) & ~releasing;
      read_q <= (read_q | (gnt_fe ? '0 : granting)) & ~releasing;
    end
  end

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : gen_frame
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        die_q[f] <= '0;
        age_q[f] <= '0;
      end else if (granting[f]) begin
        die_q[f] <= alloc_die_i;
        age_q[f] <= '0;
      end else if (read_q[f] && (age_q[f] != AGE_W'(READ_HOLD))) begin
        age_q[f] <= age_q[f] + 1'b1;
      end
    end
  end

  always_comb begin
    prog_count = '0;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      die_count[d] = '0;
    end
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      prog_count = prog_count + COUNT_W'(prog_q[f]);
      for (int unsigned d = 0; d < NUM_DIES; d++) begin
        die_count[d] = die_count[d] + COUNT_W'(prog_q[f] && (32'(die_q[f]) == d));
      end
    end
    die_within   = 1'b1;
    credit_right = 1'b1;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      die_within   = die_within && (32'(die_count[d]) <= DIE_CREDIT);
      credit_right = credit_right && (!prog_credit_o[d] || (32'(die_count[d]) < DIE_CREDIT));
    end
    fe_room = (32'(die_count[alloc_die_i]) < DIE_CREDIT) && (32'(prog_count) < PROG_POOL);
  end

  // Waits: cycles a read request has waited, and cycles the front end's request has waited
  // while its die and the pool had room.
  logic [   WAIT_W-1:0] wait_q   [NUM_ALLOC];
  logic [NUM_ALLOC-1:0] wait_ok;

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_wait
    logic counting;

    if (a == PORT_FE) begin : gen_fe
      assign counting   = alloc_req_i[a] && !alloc_gnt_o[a] && fe_room;
      assign wait_ok[a] = (32'(wait_q[a]) < PROG_WAIT);
    end else begin : gen_rd
      assign counting   = alloc_req_i[a] && !alloc_gnt_o[a];
      assign wait_ok[a] = (32'(wait_q[a]) < READ_WAIT);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[a] <= '0;
      end else if (!counting) begin
        wait_q[a] <= '0;
      end else if (wait_q[a] != '1) begin
        wait_q[a] <= wait_q[a] + 1'b1;
      end
    end
  end

  // Grants to other ports while a request waits (the front end's only while its die and
  // the pool have room as the credit unit sees them): the round robin takes one request
  // at a time, so a waiting request sees the grant of the one taken before it and those of
  // the ports between in round-robin order, NUM_ALLOC - 1 at most.
  localparam int unsigned GWAIT_W = $clog2(NUM_ALLOC + 1);

  logic [  GWAIT_W-1:0] gwait_q    [NUM_ALLOC];
  logic [NUM_ALLOC-1:0] gwait_ok;
  logic                 fe_present;

  assign fe_present = prog_credit_o[alloc_die_i] && (32'(prog_frames_o) < PROG_POOL);

  for (genvar a = 0; a < NUM_ALLOC; a++) begin : gen_gwait
    logic waiting;

    if (a == PORT_FE) begin : gen_fe
      assign waiting = alloc_req_i[a] && !alloc_gnt_o[a] && fe_present;
    end else begin : gen_rd
      assign waiting = alloc_req_i[a] && !alloc_gnt_o[a];
    end

    assign gwait_ok[a] = (32'(gwait_q[a]) <= NUM_ALLOC - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gwait_q[a] <= '0;
      end else if (!waiting) begin
        gwait_q[a] <= '0;
      end else if (granted && (32'(gwait_q[a]) < NUM_ALLOC)) begin
        gwait_q[a] <= gwait_q[a] + 1'b1;
      end
    end
  end

  // Environment rules, checked as assumptions.
  logic [NUM_ALLOC-1:0]              req_q;
  logic [NUM_ALLOC-1:0]              two_q;
  logic [NUM_ALLOC-1:0]              gnt_q;
  logic [    DIE_W-1:0]              die_in_q;
  logic [NUM_ALLOC-1:0]              free_waiting_q;
  logic [NUM_ALLOC-1:0][FRAME_W-1:0] free_frame_q;
  logic [NUM_ALLOC-1:0]              env_kept;
  logic [NUM_ALLOC-1:0]              release_legal;
  logic                              die_kept;
  logic                              read_offered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q          <= '0;
      two_q          <= '0;
      gnt_q          <= '0;
      die_in_q       <= '0;
      free_waiting_q <= '0;
      free_frame_q   <= '0;
    end else begin
      req_q          <= alloc_req_i;
      two_q          <= alloc_two_i;
      gnt_q          <= alloc_gnt_o;
      die_in_q       <= alloc_die_i;
      free_waiting_q <= free_valid_i & ~free_ready_o;
      free_frame_q   <= free_frame_i;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_ALLOC; a++) begin
      env_kept[a] = !(req_q[a] && !gnt_q[a]) || (alloc_req_i[a] && (alloc_two_i[a] == two_q[a]));
      if (free_waiting_q[a]) begin
        env_kept[a] = env_kept[a] && free_valid_i[a] && (free_frame_i[a] == free_frame_q[a]);
      end
      release_legal[a] = !free_valid_i[a] ||
                         (prog_q[free_frame_i[a]] || read_q[free_frame_i[a]] ||
                          granting[free_frame_i[a]]);
      for (int unsigned b = 0; b < NUM_ALLOC; b++) begin
        if ((b != a) && free_valid_i[a] && free_valid_i[b] &&
            (free_frame_i[b] == free_frame_i[a])) begin
          release_legal[a] = 1'b0;
        end
      end
    end
    die_kept = !(req_q[PORT_FE] && !gnt_q[PORT_FE]) || (alloc_die_i == die_in_q);
    read_offered = 1'b1;
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      if (read_q[f] && (age_q[f] == AGE_W'(READ_HOLD))) begin
        read_offered = read_offered && offered[f];
      end
    end
  end

  logic all_held;
  logic read_waits_on_programs;

  assign all_held = ((prog_q | read_q) == '1);
  assign read_waits_on_programs = (32'(prog_count) == PROG_POOL) && (alloc_req_i[1] &&
                                                                     alloc_two_i[1]);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      assume_requests_and_releases_kept : assume (env_kept == '1);
      assume_front_end_die_kept : assume (die_kept);
      assume_front_end_one_frame : assume (!alloc_two_i[PORT_FE]);
      assume_release_held_frames : assume (release_legal == '1);
      assume_reads_released_in_time : assume (read_offered);
      assume_free_list_choices : assume (fl_choice_legal);
      assume_one_release_accepted : assume ((nd_rel_i & (nd_rel_i - 1'b1)) == '0);
    end
  end

  if (!WAITS) begin : gen_safety_check
    always_comb begin
      if (rst_ni) begin
        assert_gnt_onehot : assert (gnt_onehot0);
        assert_gnt_only_when_asked : assert (gnt_asked);
        assert_gnt_whole_and_fresh : assert (gnt_fresh);
        assert_program_frames_within_pool : assert (32'(prog_count) <= PROG_POOL);
        assert_program_frames_within_die_credit : assert (die_within);
        assert_credit_shown_only_when_left : assert (credit_right);
      end
    end
  end

  if (WAITS) begin : gen_wait_check
    always_comb begin
      if (rst_ni) begin
        assert_waits_bounded : assert (wait_ok == '1);
      end
    end
  end

  // Reachability (cover task): every frame held while a read asks, a two-frame read
  // waiting while programs fill the pool, and a grant of each kind.
  always_comb begin
    if (rst_ni) begin
      cover_all_frames_held : cover (all_held && (alloc_req_i[NUM_ALLOC-1:1] != '0));
      cover_read_waits_on_full_pool : cover (read_waits_on_programs);
      cover_two_frame_grant : cover (gnt_two);
      cover_program_grant_with_reads_held : cover (gnt_fe && (read_q != '0));
    end
  end
`else
  default disable iff (!rst_ni);

  // The bench checks every property; WAITS only splits the proof tasks.
  logic unused_waits;
  assign unused_waits = WAITS;

  // Concurrent form of the properties above, for Verilator.
  assume_requests_and_releases_kept :
  assume property (@(posedge clk_i) env_kept == '1);
  assume_front_end_die_kept :
  assume property (@(posedge clk_i) die_kept);
  assume_front_end_one_frame :
  assume property (@(posedge clk_i) !alloc_two_i[PORT_FE]);
  assume_release_held_frames :
  assume property (@(posedge clk_i) release_legal == '1);
  assume_reads_released_in_time :
  assume property (@(posedge clk_i) read_offered);
  assume_free_list_choices :
  assume property (@(posedge clk_i) fl_choice_legal);
  assume_one_release_accepted :
  assume property (@(posedge clk_i) (nd_rel_i & (nd_rel_i - 1'b1)) == '0);

  assert_gnt_onehot :
  assert property (@(posedge clk_i) gnt_onehot0);
  assert_gnt_only_when_asked :
  assert property (@(posedge clk_i) gnt_asked);
  assert_gnt_whole_and_fresh :
  assert property (@(posedge clk_i) gnt_fresh);
  assert_program_frames_within_pool :
  assert property (@(posedge clk_i) 32'(prog_count) <= PROG_POOL);
  assert_program_frames_within_die_credit :
  assert property (@(posedge clk_i) die_within);
  assert_credit_shown_only_when_left :
  assert property (@(posedge clk_i) credit_right);
  assert_waits_bounded :
  assert property (@(posedge clk_i) wait_ok == '1);
  assert_waiting_request_passed_over_at_most_others :
  assert property (@(posedge clk_i) gwait_ok == '1);

  cover_all_frames_held :
  cover property (@(posedge clk_i) all_held && (alloc_req_i[NUM_ALLOC-1:1] != '0));
  cover_read_waits_on_full_pool :
  cover property (@(posedge clk_i) read_waits_on_programs);
`endif

endmodule
