// idn_fe_prog: program data issue. Accepted programs are parked by tag in a list per die
// (pushed by the control unit once the EVT_INIT has entered the tag table's queue); the
// lists share a next-tag table of num_tags entries and a parked program holds a busy tag,
// so they never fill and the control unit never waits. A program is taken from a die's
// list head while the buffer manager shows the die's program credit (credit_i): round
// robin over the dies in channel-interleaved order, and the take after a round-robin take
// stays with its die while it can (the two programs of a pair stay together). So a die
// whose programs hold frames never keeps one of an idle die waiting; a die's programs keep
// their order. For the program taken: its static fields are read from the tag table
// (st_rd_req_o), a frame of its die is allocated (alloc_req_o, alloc_die_o until
// alloc_gnt_i), one DMA_H2B job per sector k goes into slot {frame, k} at scatter offset
// k * sector granules (slot granules raw) while the command is not stopped, then
// EVT_ISSUED carries the count issued and the frame. A program stopped before its request
// takes no frame; one stopped while it waits keeps the request until the grant (which may
// be on its way) and posts the frame with no job.
// The credit is registered before the pick (a take sees it one cycle late).
// Latency: push to alloc_req_o four cycles at best; one H2B job per cycle while the DMA
// accepts; EVT_ISSUED one cycle after the last job. Handshakes: push_valid_i a one-cycle
// event; st_rd_req_o served in its cycle (data the next); h2b and evt valid/ready with
// output registers; alloc_req_o a level held until the grant.
module idn_fe_prog #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   dma_rd_req_t = logic,
    parameter  type                   fe_evt_t     = logic,
    parameter  type                   fe_static_t  = logic,
    localparam int unsigned           TAG_W        = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W        = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           ND           = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned           FRAME_W      = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Accepted programs from the control unit
    input  logic                           push_valid_i,
    input  logic        [       TAG_W-1:0] push_tag_i,
    input  logic        [       DIE_W-1:0] push_die_i,
    output logic                           push_room_o,
    // Tag state
    input  logic        [CFG.num_tags-1:0] stop_i,
    // Static fields of the head program from the tag table (read slot)
    output logic                           st_rd_req_o,
    output logic        [       TAG_W-1:0] st_rd_tag_o,
    input  fe_static_t                     st_rd_data_i,
    input  logic                           st_rd_err_i,    // the static word uncorrectable
    // EVT_ISSUED into the tag table
    output logic                           evt_valid_o,
    input  logic                           evt_ready_i,
    output fe_evt_t                        evt_o,
    // Host-to-buffer jobs
    output logic                           h2b_valid_o,
    input  logic                           h2b_ready_i,
    output dma_rd_req_t                    h2b_o,
    // Frame allocation: the die's program credit, the request with its die
    input  logic        [          ND-1:0] credit_i,
    output logic                           alloc_req_o,
    output logic        [       DIE_W-1:0] alloc_die_o,
    input  logic                           alloc_gnt_i,
    input  logic        [     FRAME_W-1:0] alloc_frame_i,
    // Status
    output logic                           idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned PS = CFG.page_sectors;
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned SGOFF_W = idn_cfg_pkg::sg_off_bits(CFG);
  localparam int unsigned CNT_W = idn_cfg_pkg::clog2_min1(PS + 1);
  localparam int unsigned SEC_GRAN = CFG.sector_bytes / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned SLOT_GRAN = idn_cfg_pkg::slot_bytes(CFG) / idn_cfg_pkg::GRANULE_BYTES;
  // One parking entry per tag: every parked program holds a busy tag.
  localparam int unsigned PARK_DEPTH = NT;
  localparam int unsigned PARK_CNT_W = $clog2(PARK_DEPTH + 1);
  localparam int unsigned NCH = CFG.num_channels;
  localparam int unsigned DPC = CFG.dies_per_channel;
  localparam int unsigned DIE_IDX_W = (ND <= 2) ? 1 : $clog2(ND);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_prog: invalid configuration");
  end
  if ($bits(dma_rd_req_t) <= 1) begin : gen_req_check
    $error("idn_fe_prog: dma_rd_req_t not overridden");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_prog: fe_evt_t not overridden");
  end
  if ($bits(fe_static_t) <= 1) begin : gen_static_check
    $error("idn_fe_prog: fe_static_t not overridden");
  end

  typedef enum logic [2:0] {
    P_IDLE,   // waiting for a parked program of a die with credit
    P_READ,   // static fields read from the tag table
    P_LOAD,   // static fields taken from the RAM's read register
    P_ALLOC,  // waiting for a frame
    P_ISSUE,  // host-to-buffer jobs
    P_POST    // EVT_ISSUED
  } pstate_e;

  // Fields of the head program that its data jobs carry.
  typedef struct packed {
    sg_seg_t [idn_cfg_pkg::SG_SEGMENTS-1:0] sg;
    logic [1:0]                             ring;
    logic                                   raw;
    logic                                   meta_en;
  } head_t;

  pstate_e                      state_q;
  pstate_e                      state_d;

  // Parked programs (tags, in lists per die); the head register holds the program being
  // issued.
  logic                         park_pop;
  logic        [     TAG_W-1:0] park_tag;
  logic        [PARK_CNT_W-1:0] park_count_q;
  logic        [     TAG_W-1:0] tag_q;
  logic        [     DIE_W-1:0] die_q;
  head_t                        head_q;

  logic                         head_stop;
  logic        [   FRAME_W-1:0] frame_q;
  logic                         frame_valid_q;
  logic        [       SEC_W:0] sec_q;
  logic        [     CNT_W-1:0] issued_q;
  logic                         issue_fire;
  logic                         issue_end;
  logic                         alloc_fire;
  logic                         post_fire;

  logic                         evt_valid_q;
  fe_evt_t                      evt_q;
  logic                         h2b_valid_q;
  dma_rd_req_t                  h2b_q;
  logic                         evt_free;
  logic                         h2b_free;

  // ---------------------------------------------------------------------------------------
  // Parking lists: head, tail and a non-empty flag per die, and the next tag of each parked
  // tag. Tags are unique, so a list holds one program when its head is its tail. A push
  // and a pop of one list in one cycle: the pop takes the old head, the push links after
  // the old tail (or becomes head and tail when the pop empties the list).
  // ---------------------------------------------------------------------------------------
  logic        [     TAG_W-1:0] next_q        [NT];
  logic        [     TAG_W-1:0] list_head_q   [ND];
  logic        [     TAG_W-1:0] list_tail_q   [ND];
  logic        [        ND-1:0] list_busy_q;

  // Pick order: position i is die (i mod channels) * dies per channel + i / channels, so
  // consecutive positions are on different channels.
  function automatic int unsigned pos_die(input int unsigned pos);
    return (pos % NCH) * DPC + (pos / NCH);
  endfunction

  logic [       ND-1:0] pick_req;
  logic [       ND-1:0] pick_gnt;
  logic [DIE_IDX_W-1:0] pick_idx;
  logic                 pick_valid;
  logic [       ND-1:0] pop_die_vec;  // one-hot die of the pop
  logic [    DIE_W-1:0] pop_die;
  logic [    TAG_W-1:0] pop_next;  // the tag behind the popped head
  // Pairs: the take after a round-robin take goes to the same die while it has a parked
  // program and credit, so the two programs of a two-plane pair (posted one after the
  // other) reach the die scheduler together and merge; then the round robin moves on.
  logic                 pair_q;
  logic [    DIE_W-1:0] pair_die_q;
  logic                 pair_take;
  logic                 rr_take;

  // The buffer manager's credit, registered: its port path (the buffer manager's frame
  // counts and compares) and the pick, the head-tag select and the next-tag read behind it
  // do not fit in one cycle. A credit one cycle old is safe: it falls only by a grant of
  // this unit, and a take is at least three cycles after the previous grant (P_ISSUE,
  // P_POST, then P_IDLE), so the registered credit has caught up by then; a credit that
  // rises is seen one cycle later.
  logic [       ND-1:0] credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_i;
    end
  end

  assign pair_take = (state_q == P_IDLE) && pair_q && list_busy_q[pair_die_q] &&
                     credit_q[pair_die_q];

  always_comb begin
    for (int unsigned i = 0; i < ND; i++) begin
      pick_req[i] = list_busy_q[pos_die(i)] && credit_q[pos_die(i)];
    end
  end

  idn_rr_arb #(
      .N(ND)
  ) u_pick_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pick_req & {ND{(state_q == P_IDLE) && !pair_take}}),
      .ack_i  (rr_take),
      .gnt_o  (pick_gnt),
      .idx_o  (pick_idx),
      .valid_o(pick_valid)
  );

  assign rr_take = pick_valid && !pair_take;

  always_comb begin
    pop_die_vec = '0;
    if (pair_take) begin
      pop_die_vec[pair_die_q] = 1'b1;
    end else begin
      for (int unsigned i = 0; i < ND; i++) begin
        pop_die_vec[pos_die(i)] = pick_gnt[i];
      end
    end
  end

  always_comb begin
    pop_die  = '0;
    park_tag = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      pop_die  = pop_die | (pop_die_vec[d] ? DIE_W'(d) : '0);
      park_tag = park_tag | (pop_die_vec[d] ? list_head_q[d] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q     <= 1'b0;
      pair_die_q <= '0;
    end else if (park_pop) begin
      pair_q     <= !pair_take;
      pair_die_q <= pop_die;
    end
  end

  assign pop_next = next_q[park_tag];

  for (genvar d = 0; d < ND; d++) begin : gen_list
    logic push_d;
    logic pop_d;
    logic last_d;  // the list holds one program

    assign push_d = push_valid_i && (32'(push_die_i) == d);
    assign pop_d  = park_pop && pop_die_vec[d];
    assign last_d = (list_head_q[d] == list_tail_q[d]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_busy_q[d] <= 1'b0;
      end else if (push_d) begin
        list_busy_q[d] <= 1'b1;
      end else if (pop_d && last_d) begin
        list_busy_q[d] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_d && (!list_busy_q[d] || (pop_d && last_d))) begin
        list_head_q[d] <= push_tag_i;
      end else if (pop_d) begin
        list_head_q[d] <= pop_next;
      end
      if (push_d) begin
        list_tail_q[d] <= push_tag_i;
      end
    end
  end

  // Link of a push behind a list's tail (datapath: read only behind a non-last head).
  always_ff @(posedge clk_i) begin
    if (push_valid_i && list_busy_q[push_die_i]) begin
      next_q[list_tail_q[push_die_i]] <= push_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_count_q <= '0;
    end else if (push_valid_i != park_pop) begin
      park_count_q <= push_valid_i ? park_count_q + 1'b1 : park_count_q - 1'b1;
    end
  end

  // Every parked program holds a busy tag: the lists have room for each one.
  assign push_room_o = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Issue of the head program
  // ---------------------------------------------------------------------------------------
  assign evt_free    = !evt_valid_q || evt_ready_i;
  assign h2b_free    = !h2b_valid_q || h2b_ready_i;
  assign park_pop    = pair_take || ((state_q == P_IDLE) && pick_valid);
  assign head_stop   = stop_i[tag_q];
  assign st_rd_req_o = (state_q == P_READ);
  assign st_rd_tag_o = tag_q;
  assign alloc_req_o = (state_q == P_ALLOC);
  assign alloc_die_o = die_q;
  assign alloc_fire  = alloc_req_o && alloc_gnt_i;
  assign issue_end   = (sec_q == (SEC_W + 1)'(PS)) || head_stop;
  assign issue_fire  = (state_q == P_ISSUE) && h2b_free && !issue_end;
  assign post_fire   = (state_q == P_POST) && evt_free;

  always_comb begin : proc_state
    state_d = state_q;
    unique case (state_q)
      P_IDLE: begin
        if (park_pop) begin
          state_d = P_READ;
        end
      end
      P_READ: begin
        state_d = P_LOAD;
      end
      P_LOAD: begin
        // A static word with an uncorrectable error: no frame, no data job (the tag table
        // sets the tag's stop bit in the next cycle).
        state_d = (head_stop || st_rd_err_i) ? P_POST : P_ALLOC;
      end
      P_ALLOC: begin
        // A program stopped while it waits keeps its request: the buffer manager may have
        // taken it, and its grant is then on its way. The frame is posted with no job.
        if (alloc_fire) begin
          state_d = P_ISSUE;
        end
      end
      P_ISSUE: begin
        if (issue_end) begin
          state_d = P_POST;
        end
      end
      P_POST: begin
        if (post_fire) begin
          state_d = P_IDLE;
        end
      end
      default: begin
        state_d = P_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_pop) begin
      tag_q <= park_tag;
      die_q <= pop_die;
    end
  end

  // The tag table read the static fields in the P_READ cycle; its RAM's read register
  // holds them in P_LOAD.
  always_ff @(posedge clk_i) begin
    if (state_q == P_LOAD) begin
      head_q.sg      <= st_rd_data_i.sg;
      head_q.ring    <= st_rd_data_i.ring;
      head_q.raw     <= st_rd_data_i.raw;
      head_q.meta_en <= st_rd_data_i.meta_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      frame_q <= alloc_frame_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q         <= '0;
      issued_q      <= '0;
      frame_valid_q <= 1'b0;
    end else if (state_q == P_IDLE) begin
      sec_q         <= '0;
      issued_q      <= '0;
      frame_valid_q <= 1'b0;
    end else begin
      if (alloc_fire) begin
        frame_valid_q <= 1'b1;
      end
      if (issue_fire) begin
        sec_q    <= sec_q + 1'b1;
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      h2b_valid_q <= 1'b0;
    end else begin
      if (post_fire) begin
        evt_valid_q <= 1'b1;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
      if (issue_fire) begin
        h2b_valid_q <= 1'b1;
      end else if (h2b_ready_i) begin
        h2b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_fire) begin
      evt_q             <= '0;
      evt_q.kind        <= EVT_ISSUED;
      evt_q.tag         <= tag_q;
      evt_q.count       <= issued_q;
      evt_q.frame       <= frame_q;
      evt_q.frame_valid <= frame_valid_q;
    end
  end

  // Sector k of a program sits at scatter offset k * sector granules (the mask is full);
  // with host metadata, its metadata granule follows the data of all sectors.
  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      h2b_q <= '0;
      h2b_q.kind <= DMA_H2B;
      h2b_q.tag <= tag_q;
      h2b_q.ring <= head_q.ring;
      h2b_q.slot <= SLOT_W'({frame_q, SEC_W'(sec_q)});
      h2b_q.sg <= head_q.sg;
      h2b_q.sg_off <= head_q.raw ? SGOFF_W'(SEC_W'(sec_q) * SLOT_GRAN) :
                                 SGOFF_W'(SEC_W'(sec_q) * SEC_GRAN);
      h2b_q.len <= head_q.raw ? SGOFF_W'(SLOT_GRAN) : SGOFF_W'(SEC_GRAN);
      h2b_q.meta <= head_q.meta_en;
      h2b_q.meta_off <= SGOFF_W'(PS * SEC_GRAN) + SGOFF_W'(sec_q);
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign h2b_valid_o = h2b_valid_q;
  assign h2b_o       = h2b_q;
  assign idle_o      = (state_q == P_IDLE) && (list_busy_q == '0) && !evt_valid_q && !h2b_valid_q;

  // The parking level is only needed by the assertions; the head takes only the fields
  // of the static entry that its data jobs carry.
  logic unused_inputs;
  assign unused_inputs = ^{park_count_q, st_rd_data_i, pick_idx};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_push_die_in_range :
  assert property (@(posedge clk_i) push_valid_i |-> (32'(push_die_i) < ND));
  assert_pop_die_onehot :
  assert property (@(posedge clk_i) $onehot0(pop_die_vec));
  // The registered credit is still the buffer manager's at a take (see credit_q).
  assert_pop_with_credit :
  assert property (@(posedge clk_i) park_pop |-> credit_i[pop_die] && credit_q[pop_die]);
  assert_alloc_held_until_grant :
  assert property (@(posedge clk_i) (alloc_req_o && !alloc_gnt_i) |=> alloc_req_o);
  assert_evt_valid_held :
  assert property (@(posedge clk_i) (evt_valid_o && !evt_ready_i) |=> (evt_valid_o && $stable(
      evt_o
  )));
  assert_h2b_valid_held :
  assert property (@(posedge clk_i) (h2b_valid_o && !h2b_ready_i) |=> (h2b_valid_o && $stable(
      h2b_o
  )));
  assert_alloc_grant_only_when_requested :
  assert property (@(posedge clk_i) alloc_gnt_i |-> alloc_req_o);
  assert_program_issues_at_most_a_page :
  assert property (@(posedge clk_i) issue_fire |-> (sec_q < (SEC_W + 1)'(PS)));
  assert_jobs_only_with_frame :
  assert property (@(posedge clk_i) issue_fire |-> frame_valid_q);
  assert_parked_programs_bounded :
  assert property (@(posedge clk_i) 32'(park_count_q) <= PARK_DEPTH);
  assert_static_read_one_cycle :
  assert property (@(posedge clk_i) st_rd_req_o |=> (state_q == P_LOAD));
`endif

endmodule
