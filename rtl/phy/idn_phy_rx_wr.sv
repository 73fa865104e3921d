// idn_phy_rx_wr: write side of the PHY adapter's receive path. Takes the packed buffer
// words of a sector (never stalled: the transmit side strobes a new word only while
// reserve_ok_o, one word of write queue space reserved per word being received), writes
// them through the buffer port in order, then reads word 0 of the sector's slot (a write
// fence). The port is the adapter's one-entry register slice: when the fence enters it,
// the sector's last write has been accepted by the buffer manager, which makes an
// accepted write visible to every port. From then on, when the job queue has room, the
// sector's codec job enters the job queue (job_valid_o/job_ready_i); the fence's response
// is still awaited before the port is idle. At most FENCE_MAX fences are outstanding.
// The sector's event (PEV_DOUT_END, one cycle on evt_valid_o, always accepted) leaves with
// its last word. The end queue holds the jobs of up to END_DEPTH sectors from their last
// word on; end_count_o lets the receive side start a sector only with room counted for
// it. kill_i (the receive context
// was ended) only resets the space reservations once the write queue is empty: reported
// sectors still finish. discard_i enters a CODEC_DISCARD job (end_job_i) into the end
// queue behind the reported sectors; it has no word and no fence. Nothing drops a job:
// every reported sector's job leaves for the codec. idle_o: no word, fence or job left to
// send (the job queue may still hold jobs).
module idn_phy_rx_wr #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   phy_evt_t   = logic,
    parameter type                   buf_req_t   = logic,
    parameter type                   codec_job_t = logic,
    // End-of-sector queue depth (sectors between their last word and their job)
    parameter int unsigned           END_DEPTH   = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Packed words and the end of a sector
    input  logic                                 word_valid_i,
    input  buf_req_t                             word_i,
    input  logic                                 word_last_i,
    input  logic                                 kill_i,
    input  logic                                 discard_i,
    input  codec_job_t                           end_job_i,
    input  phy_evt_t                             end_evt_i,
    output logic       [$clog2(END_DEPTH+1)-1:0] end_count_o,
    // Write queue space
    input  logic                                 reserve_i,
    output logic                                 reserve_ok_o,
    output logic                                 idle_o,
    // Buffer port (writes and fence reads)
    output logic                                 buf_req_valid_o,
    input  logic                                 buf_req_ready_i,
    output buf_req_t                             buf_req_o,
    input  logic                                 buf_rsp_valid_i,
    // Events and codec jobs
    output logic                                 evt_valid_o,
    output phy_evt_t                             evt_o,
    output logic                                 job_valid_o,
    input  logic                                 job_ready_i,
    output codec_job_t                           job_o
);

  localparam int unsigned WORD_BYTES = idn_cfg_pkg::buf_word_bytes(CFG);
  localparam int unsigned BEATS = CFG.dq_beats;
  localparam int unsigned GROUPS = WORD_BYTES / BEATS;
  localparam int unsigned SLOT_W = idn_cfg_pkg::slot_bits(CFG);
  // Write queue: covers the strobe-to-word round trip (PHY transmit FIFO, PHY and the
  // receive pipeline, RX_LAT_BUDGET cycles) at one group per cycle, plus two words.
  localparam int unsigned RX_LAT_BUDGET = 24;
  localparam int unsigned WQ_CALC = (RX_LAT_BUDGET + GROUPS - 1) / GROUPS + 2;
  localparam int unsigned WQ_DEPTH = (WQ_CALC < 4) ? 4 : WQ_CALC;
  localparam int unsigned WQ_CNT_BITS = $clog2(WQ_DEPTH + 1);
  localparam int unsigned END_CNT_BITS = $clog2(END_DEPTH + 1);
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned JOB_CNT_BITS = $clog2(JOB_DEPTH + 1);
  localparam int unsigned FENCE_MAX = 4;
  localparam int unsigned FENCE_CNT_BITS = $clog2(FENCE_MAX + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_phy_rx_wr: invalid configuration");
  end
  if ($bits(phy_evt_t) <= 1) begin : gen_evt_type_check
    $error("idn_phy_rx_wr: phy_evt_t must be overridden");
  end
  if ($bits(buf_req_t) <= 1) begin : gen_req_type_check
    $error("idn_phy_rx_wr: buf_req_t must be overridden");
  end
  if ($bits(codec_job_t) <= 1) begin : gen_job_type_check
    $error("idn_phy_rx_wr: codec_job_t must be overridden");
  end

  typedef enum logic {
    WR_DATA,
    WR_FENCE
  } wr_state_e;

  typedef struct packed {
    buf_req_t req;
    logic     last;
  } wq_entry_t;

  typedef struct packed {
    codec_job_t job;
    logic       fenced;  // a reported sector (not a discard): waits for its fence
  } end_entry_t;

  // ---------------------------------------------------------------------------------------
  // Write queue with its space reservation.
  // ---------------------------------------------------------------------------------------
  wq_entry_t                   wq_in;
  logic                        wq_in_ready;
  logic                        wq_valid;
  logic                        wq_pop;
  wq_entry_t                   wq_head;
  logic      [WQ_CNT_BITS-1:0] wq_count;
  logic      [WQ_CNT_BITS-1:0] rsv_q;

  assign wq_in.req  = word_i;
  assign wq_in.last = word_last_i;

  idn_fifo_sync #(
      .T    (wq_entry_t),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (word_valid_i),
      .in_ready_o (wq_in_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_head),
      .count_o    (wq_count)
  );

  // A word of queue space is reserved with the first strobe of the word and returned when
  // the word leaves for the buffer.
  // A killed receive context leaves reservations of words it will never deliver: once the
  // queue is empty the count restarts from zero (no strobe is issued while killed; the
  // last word of a sector ended by the kill may still enter in the kill's first cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_q <= '0;
    end else if (kill_i && !wq_valid && !word_valid_i) begin
      rsv_q <= '0;
    end else if (reserve_i && !wq_pop) begin
      rsv_q <= rsv_q + 1'b1;
    end else if (wq_pop && !reserve_i) begin
      rsv_q <= rsv_q - 1'b1;
    end
  end

  assign reserve_ok_o = (32'(rsv_q) < WQ_DEPTH);

  // ---------------------------------------------------------------------------------------
  // End queue: event and job of each sector from its last word on.
  // ---------------------------------------------------------------------------------------
  end_entry_t                    end_in;
  logic                          end_in_ready;
  logic                          end_valid;
  logic                          end_pop;
  end_entry_t                    end_head;
  logic       [END_CNT_BITS-1:0] end_count;

  assign end_in.job    = end_job_i;
  assign end_in.fenced = !discard_i;

  idn_fifo_sync #(
      .T    (end_entry_t),
      .DEPTH(END_DEPTH)
  ) u_end_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i ((word_valid_i && word_last_i) || discard_i),
      .in_ready_o (end_in_ready),
      .in_data_i  (end_in),
      .out_valid_o(end_valid),
      .out_ready_i(end_pop),
      .out_data_o (end_head),
      .count_o    (end_count)
  );

  assign end_count_o = end_count;

  // ---------------------------------------------------------------------------------------
  // Buffer port: the words of a sector, then one fence read of slot word 0.
  // ---------------------------------------------------------------------------------------
  wr_state_e                      wr_state_q;
  logic      [        SLOT_W-1:0] fence_slot_q;
  logic      [FENCE_CNT_BITS-1:0] fence_out_q;
  logic      [  END_CNT_BITS-1:0] fence_done_q;
  logic                           fence_room;
  logic                           fence_issue;

  assign fence_room = (32'(fence_out_q) < FENCE_MAX);

  always_comb begin
    buf_req_o = '0;
    if (wr_state_q == WR_FENCE) begin
      buf_req_valid_o = fence_room;
      buf_req_o.we    = 1'b0;
      buf_req_o.slot  = fence_slot_q;
      buf_req_o.word  = '0;
    end else begin
      buf_req_valid_o = wq_valid;
      buf_req_o       = wq_head.req;
    end
  end

  assign wq_pop      = (wr_state_q == WR_DATA) && wq_valid && buf_req_ready_i;
  assign fence_issue = (wr_state_q == WR_FENCE) && fence_room && buf_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_DATA;
    end else begin
      unique case (wr_state_q)
        WR_DATA: begin
          if (wq_pop && wq_head.last) begin
            wr_state_q <= WR_FENCE;
          end
        end
        WR_FENCE: begin
          if (fence_issue) begin
            wr_state_q <= WR_DATA;
          end
        end
        default: begin
          wr_state_q <= WR_DATA;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_pop && wq_head.last) begin
      fence_slot_q <= wq_head.req.slot;
    end
  end

  // Fences whose response is outstanding, and fences issued (their sector's writes
  // accepted) but not yet reported, in sector order, so the head of the end queue
  // belongs to the oldest issued fence.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_out_q  <= '0;
      fence_done_q <= '0;
    end else begin
      fence_out_q <= fence_out_q + FENCE_CNT_BITS'(fence_issue) - FENCE_CNT_BITS'(buf_rsp_valid_i);
      fence_done_q <= fence_done_q + END_CNT_BITS'(fence_issue) -
          END_CNT_BITS'(end_pop && end_head.fenced);
    end
  end

  // ---------------------------------------------------------------------------------------
  // End of sector: event and codec job.
  // ---------------------------------------------------------------------------------------
  logic                    job_in_ready;
  logic [JOB_CNT_BITS-1:0] job_count;

  // A discard at the head follows every reported sector ahead of it in the queue.
  assign end_pop = end_valid && (!end_head.fenced || (fence_done_q != '0)) && job_in_ready;

  idn_fifo_sync #(
      .T    (codec_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (end_pop),
      .in_ready_o (job_in_ready),
      .in_data_i  (end_head.job),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (job_o),
      .count_o    (job_count)
  );

  // The event leaves when the sector's last word is received, so a sector is reported if
  // and only if its job will be issued, whatever happens afterwards (a flush ends only
  // the sectors not yet reported, and their jobs are never issued).
  assign evt_valid_o = word_valid_i && word_last_i;
  assign evt_o = end_evt_i;

  assign idle_o = !wq_valid && (wr_state_q == WR_DATA) && (fence_out_q == '0) &&
                  (fence_done_q == '0) && !end_valid;

  logic unused_counts;
  assign unused_counts = ^{wq_count, job_count};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_write_queue_never_overflows :
  assert property (@(posedge clk_i) word_valid_i |-> wq_in_ready);
  assert_end_queue_never_overflows :
  assert property (@(posedge clk_i) ((word_valid_i && word_last_i) || discard_i) |-> end_in_ready);
  assert_discard_not_with_a_sector_end :
  assert property (@(posedge clk_i) discard_i |-> !word_valid_i);
  assert_reserve_within_space :
  assert property (@(posedge clk_i) reserve_i |-> reserve_ok_o);
  assert_reservations_cover_queue :
  assert property (@(posedge clk_i) 32'(wq_count) <= 32'(rsv_q));
  assert_fence_response_expected :
  assert property (@(posedge clk_i) buf_rsp_valid_i |-> (fence_out_q != '0));
  assert_fences_bounded :
  assert property (@(posedge clk_i) 32'(fence_done_q) <= 32'(end_count));
  assert_fence_responses_bounded :
  assert property (@(posedge clk_i) 32'(fence_out_q) <= FENCE_MAX);
  assert_buf_req_held :
  assert property (@(posedge clk_i) (buf_req_valid_o && !buf_req_ready_i) |=> buf_req_valid_o);
  assert_buf_req_stable :
  assert property (@(posedge clk_i) (buf_req_valid_o && !buf_req_ready_i) |=> $stable(buf_req_o));
`endif

endmodule
