// idn_fe_prog: program data issue. Accepted programs are parked in a queue of PJOB_Q
// entries (pushed by the control unit once the program's EVT_INIT has entered the tag
// table's queue), so validation and other rings go on while a program waits for a
// frame. For the program at the head: a frame is allocated (alloc_req_o until
// alloc_gnt_i), one DMA_H2B job per sector k goes into slot {frame, k} at scatter offset
// k * sector granules (slot granules raw) while the command is not stopped (abort or AXI
// error), then EVT_ISSUED carries the count issued and the frame. A program already
// stopped at the head or while it waits for a frame allocates none and posts EVT_ISSUED
// with no job and no frame.
// Programs are issued in acceptance order.
// Latency: push to alloc_req_o one cycle; one H2B job per cycle while the DMA accepts;
// EVT_ISSUED one cycle after the last job. Handshakes: push_valid_i is a one-cycle event
// allowed only while push_room_o; h2b and evt are valid/ready with output registers;
// alloc_req_o is a level.
module idn_fe_prog #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   dma_rd_req_t = logic,
    parameter  type                   fe_evt_t     = logic,
    parameter  type                   fe_pjob_t    = logic,
    localparam int unsigned           FRAME_W      = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Accepted programs from the control unit
    input  logic                           push_valid_i,
    input  fe_pjob_t                       push_i,
    output logic                           push_room_o,
    // Tag state
    input  logic        [CFG.num_tags-1:0] stop_i,
    // EVT_ISSUED into the tag table
    output logic                           evt_valid_o,
    input  logic                           evt_ready_i,
    output fe_evt_t                        evt_o,
    // Host-to-buffer jobs
    output logic                           h2b_valid_o,
    input  logic                           h2b_ready_i,
    output dma_rd_req_t                    h2b_o,
    // Frame allocation
    output logic                           alloc_req_o,
    input  logic                           alloc_gnt_i,
    input  logic        [     FRAME_W-1:0] alloc_frame_i,
    // Status
    output logic                           idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned PS = CFG.page_sectors;
  localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  localparam int unsigned SGOFF_W = idn_cfg_pkg::sg_off_bits(CFG);
  localparam int unsigned CNT_W = idn_cfg_pkg::clog2_min1(PS + 1);
  localparam int unsigned SEC_GRAN = CFG.sector_bytes / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned SLOT_GRAN = idn_cfg_pkg::slot_bytes(CFG) / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned PJOB_Q = 2;  // parked programs
  localparam int unsigned PJOB_Q_W = $clog2(PJOB_Q + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_prog: invalid configuration");
  end
  if ($bits(dma_rd_req_t) <= 1) begin : gen_req_check
    $error("idn_fe_prog: dma_rd_req_t not overridden");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_prog: fe_evt_t not overridden");
  end
  if ($bits(fe_pjob_t) <= 1) begin : gen_pjob_check
    $error("idn_fe_prog: fe_pjob_t not overridden");
  end

  typedef enum logic [1:0] {
    P_IDLE,   // waiting for a parked program
    P_ALLOC,  // waiting for a frame
    P_ISSUE,  // host-to-buffer jobs
    P_POST    // EVT_ISSUED
  } pstate_e;

  pstate_e                    state_q;
  pstate_e                    state_d;

  // Parked programs; the head is the program being issued.
  logic                       head_valid;
  logic                       head_pop;
  fe_pjob_t                   head;
  logic                       push_ready;
  logic        [PJOB_Q_W-1:0] pq_count;

  logic                       head_stop;
  logic        [ FRAME_W-1:0] frame_q;
  logic                       frame_valid_q;
  logic        [     SEC_W:0] sec_q;
  logic        [   CNT_W-1:0] issued_q;
  logic                       issue_fire;
  logic                       issue_end;
  logic                       alloc_fire;
  logic                       post_fire;

  logic                       evt_valid_q;
  fe_evt_t                    evt_q;
  logic                       h2b_valid_q;
  dma_rd_req_t                h2b_q;
  logic                       evt_free;
  logic                       h2b_free;

  idn_fifo_sync #(
      .T    (fe_pjob_t),
      .DEPTH(PJOB_Q)
  ) u_pjob_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_valid_i),
      .in_ready_o (push_ready),
      .in_data_i  (push_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (pq_count)
  );

  assign push_room_o = push_ready;

  // ---------------------------------------------------------------------------------------
  // Issue of the head program
  // ---------------------------------------------------------------------------------------
  assign evt_free    = !evt_valid_q || evt_ready_i;
  assign h2b_free    = !h2b_valid_q || h2b_ready_i;
  assign head_stop   = stop_i[head.tag];
  assign alloc_req_o = (state_q == P_ALLOC);
  assign alloc_fire  = alloc_req_o && alloc_gnt_i;
  assign issue_end   = (sec_q == (SEC_W + 1)'(PS)) || head_stop;
  assign issue_fire  = (state_q == P_ISSUE) && h2b_free && !issue_end;
  assign post_fire   = (state_q == P_POST) && evt_free;
  assign head_pop    = post_fire;

  always_comb begin : proc_state
    state_d = state_q;
    unique case (state_q)
      P_IDLE: begin
        if (head_valid) begin
          state_d = head_stop ? P_POST : P_ALLOC;
        end
      end
      P_ALLOC: begin
        // A program stopped while it waits for a frame gives up the wait (a grant comes
        // only while the request is high, so none can arrive after it drops).
        if (alloc_fire) begin
          state_d = P_ISSUE;
        end else if (head_stop) begin
          state_d = P_POST;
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
      evt_q.tag         <= head.tag;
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
      h2b_q.tag <= TAG_W'(head.tag);
      h2b_q.ring <= head.ring;
      h2b_q.slot <= SLOT_W'({frame_q, SEC_W'(sec_q)});
      h2b_q.sg <= head.sg;
      h2b_q.sg_off <= head.raw ? SGOFF_W'(SEC_W'(sec_q) * SLOT_GRAN) :
                                 SGOFF_W'(SEC_W'(sec_q) * SEC_GRAN);
      h2b_q.len <= head.raw ? SGOFF_W'(SLOT_GRAN) : SGOFF_W'(SEC_GRAN);
      h2b_q.meta <= head.meta_en;
      h2b_q.meta_off <= SGOFF_W'(PS * SEC_GRAN) + SGOFF_W'(sec_q);
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign h2b_valid_o = h2b_valid_q;
  assign h2b_o       = h2b_q;
  assign idle_o      = (state_q == P_IDLE) && !head_valid && !evt_valid_q && !h2b_valid_q;

  // The queue level is only needed by the assertions.
  logic unused_count;
  assign unused_count = ^pq_count;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_push_only_with_room :
  assert property (@(posedge clk_i) push_valid_i |-> push_ready);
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
  assert property (@(posedge clk_i) 32'(pq_count) <= PJOB_Q);
`endif

endmodule
