// idn_fe_actq: the action queues of idn_fe_flow: buffer-to-host jobs, encode jobs, frame
// releases and completions, one idn_fifo_sync each, pushed by the event in the tag table's
// stage 1 (never refused: room_o admitted the event), and the space check for the event
// in stage 0 (room_o[kind]: an event of that kind may be taken, with space for it and for
// what the event in stage 1 may push, counted by that event's kind; EVT_INIT needs none).
// Buffer-to-host jobs leave only while fewer than dma_b2h_jobs are between this unit and
// their EVT_B2H in stage 1, so the DMA write engine always has an entry for the job.
// Latency: a push is at the queue output one cycle later. Handshakes: valid/ready on every
// queue output; the pushes are one-cycle events.
module idn_fe_actq #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   dma_wr_req_t = logic,
    parameter  type                   codec_job_t  = logic,
    localparam int unsigned           FRAME_W      = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // The event in stage 1 (its kind decides the space it may take)
    input  logic                                                s1_valid_i,
    input  idn_fe_pkg::fe_evt_e                                 s1_kind_i,
    // Pushes of that event
    input  logic                                                b2h_push_i,
    input  dma_wr_req_t                                         b2h_i,
    input  logic                                                enc_push_i,
    input  codec_job_t                                          enc_i,
    input  logic                                                free_push_i,
    input  logic                [                  FRAME_W-1:0] free_i,
    input  logic                                                cpl_push_i,
    input  idn_enc_pkg::cpl_t                                   cpl_i,
    // Space for the event in stage 0, by kind
    output logic                [idn_fe_pkg::NUM_EVT_KINDS-1:0] room_o,
    // Buffer-to-host jobs
    output logic                                                b2h_valid_o,
    input  logic                                                b2h_ready_i,
    output dma_wr_req_t                                         b2h_o,
    // Encode jobs
    output logic                                                enc_valid_o,
    input  logic                                                enc_ready_i,
    output codec_job_t                                          enc_o,
    // Frame releases
    output logic                                                free_valid_o,
    input  logic                                                free_ready_i,
    output logic                [                  FRAME_W-1:0] free_frame_o,
    // Completions
    output logic                                                cpl_valid_o,
    input  logic                                                cpl_ready_i,
    output idn_enc_pkg::cpl_t                                   cpl_o,
    // Status: every queue empty
    output logic                                                idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned Q_SMALL = 4;  // frames, completions
  localparam int unsigned Q_WIDE = 2;  // B2H jobs (scatter list) and encode jobs
  localparam int unsigned Q_SMALL_W = $clog2(Q_SMALL + 1);
  localparam int unsigned Q_WIDE_W = $clog2(Q_WIDE + 1);
  // Buffer-to-host jobs the DMA write engine holds at most (its B2H job entries).
  localparam int unsigned B2H_OUT = idn_cfg_pkg::dma_b2h_jobs(CFG);
  localparam int unsigned B2H_OUT_W = $clog2(B2H_OUT + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_actq: invalid configuration");
  end
  if ($bits(dma_wr_req_t) <= 1) begin : gen_wr_check
    $error("idn_fe_actq: dma_wr_req_t not overridden");
  end
  if ($bits(codec_job_t) <= 1) begin : gen_job_check
    $error("idn_fe_actq: codec_job_t not overridden");
  end

  logic [ Q_WIDE_W-1:0] b2h_cnt;
  logic [ Q_WIDE_W-1:0] enc_cnt;
  logic [Q_SMALL_W-1:0] free_cnt;
  logic [Q_SMALL_W-1:0] cpl_cnt;
  logic                 s1_codec;
  logic                 s1_h2b;
  logic                 s1_finish;
  logic                 common_room;
  logic                 b2h_q_valid;
  logic                 b2h_credit;
  logic                 b2h_fire;
  logic                 b2h_back;
  logic [B2H_OUT_W-1:0] b2h_out_q;
  logic                 b2h_room;
  logic                 enc_room;
  logic                 b2h_in_ready;
  logic                 enc_in_ready;
  logic                 free_in_ready;
  logic                 cpl_in_ready;

  idn_fifo_sync #(
      .T    (dma_wr_req_t),
      .DEPTH(Q_WIDE)
  ) u_b2h_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b2h_push_i),
      .in_ready_o (b2h_in_ready),
      .in_data_i  (b2h_i),
      .out_valid_o(b2h_q_valid),
      .out_ready_i(b2h_ready_i && b2h_credit),
      .out_data_o (b2h_o),
      .count_o    (b2h_cnt)
  );

  // Buffer-to-host jobs out: counted from the handshake to their response's event in stage
  // 1 (later than the engine frees the entry, so the count never falls below the engine's).
  // The credit only grows while a job waits, so a valid job stays valid until taken.
  assign b2h_credit  = (b2h_out_q < B2H_OUT_W'(B2H_OUT));
  assign b2h_valid_o = b2h_q_valid && b2h_credit;
  assign b2h_fire    = b2h_valid_o && b2h_ready_i;
  assign b2h_back    = s1_valid_i && (s1_kind_i == EVT_B2H);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2h_out_q <= '0;
    end else if (b2h_fire && !b2h_back) begin
      b2h_out_q <= b2h_out_q + 1'b1;
    end else if (b2h_back && !b2h_fire) begin
      b2h_out_q <= b2h_out_q - 1'b1;
    end
  end

  idn_fifo_sync #(
      .T    (codec_job_t),
      .DEPTH(Q_WIDE)
  ) u_enc_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (enc_push_i),
      .in_ready_o (enc_in_ready),
      .in_data_i  (enc_i),
      .out_valid_o(enc_valid_o),
      .out_ready_i(enc_ready_i),
      .out_data_o (enc_o),
      .count_o    (enc_cnt)
  );

  idn_fifo_sync #(
      .T    (logic [FRAME_W-1:0]),
      .DEPTH(Q_SMALL)
  ) u_free_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push_i),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_i),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .out_data_o (free_frame_o),
      .count_o    (free_cnt)
  );

  idn_fifo_sync #(
      .T    (cpl_t),
      .DEPTH(Q_SMALL)
  ) u_cpl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_push_i),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_i),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_cnt)
  );

  // Space for the event in stage 0, by kind. Every kind but EVT_INIT may finish a command
  // (push a frame release and a completion); EVT_INIT pushes only its scheduler command,
  // which is never refused, so it needs no room and is never held by a full completion
  // queue. The B2H queue is pushed only by sector results, the encode queue only by
  // host-to-buffer responses. The event in stage 1 counts by its kind (a registered
  // signal), not by its actual pushes, to keep this path short.
  assign s1_codec = s1_valid_i && (s1_kind_i == EVT_CODEC);
  assign s1_h2b = s1_valid_i && (s1_kind_i == EVT_H2B);
  assign s1_finish = s1_valid_i && (s1_kind_i != EVT_INIT);
  assign common_room = (32'(free_cnt) + 32'(s1_finish) + 1 <= Q_SMALL) &&
                       (32'(cpl_cnt) + 32'(s1_finish) + 1 <= Q_SMALL);
  assign b2h_room = (32'(b2h_cnt) + 32'(s1_codec) + 1 <= Q_WIDE);
  assign enc_room = (32'(enc_cnt) + 32'(s1_h2b) + 1 <= Q_WIDE);

  always_comb begin : proc_room
    for (int unsigned k = 0; k < NUM_EVT_KINDS; k++) begin
      room_o[k] = common_room;
    end
    room_o[EVT_INIT]  = 1'b1;
    room_o[EVT_CODEC] = common_room && b2h_room;
    room_o[EVT_H2B]   = common_room && enc_room;
  end

  assign idle_o = !b2h_q_valid && !enc_valid_o && !free_valid_o && !cpl_valid_o;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_b2h_queue_no_overflow :
  assert property (@(posedge clk_i) b2h_push_i |-> b2h_in_ready);
  assert_enc_queue_no_overflow :
  assert property (@(posedge clk_i) enc_push_i |-> enc_in_ready);
  assert_free_queue_no_overflow :
  assert property (@(posedge clk_i) free_push_i |-> free_in_ready);
  assert_cpl_queue_no_overflow :
  assert property (@(posedge clk_i) cpl_push_i |-> cpl_in_ready);
  assert_pushes_only_with_event :
  assert property (@(posedge clk_i)
    (b2h_push_i || enc_push_i || free_push_i || cpl_push_i) |-> s1_valid_i);
  assert_b2h_jobs_within_engine :
  assert property (@(posedge clk_i) 32'(b2h_out_q) <= B2H_OUT);
  assert_b2h_valid_held :
  assert property (@(posedge clk_i) (b2h_valid_o && !b2h_ready_i) |=> b2h_valid_o);
`endif

endmodule
