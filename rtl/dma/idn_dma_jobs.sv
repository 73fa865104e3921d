// idn_dma_jobs: job bookkeeping of one DMA engine, the same cell in the read and the write
// engine. It holds the AXI ID allocator, the per-ID job index, the response timers
// (idn_dma_tmo), the job table (NUM_K0 entries of kind 0, then NUM_K1 of kind 1; per entry
// the job's info, outstanding bursts, all-issued flag, worst response, time-out and a flag
// bit), the bounded ID waits (idn_dma_wait) and one done FIFO per kind.
// A job ends once: by the last response of its last outstanding burst after all its
// bursts were issued (or with end_i on that response), by a response time-out of one of
// its bursts, or by a waiter of the job that waited for an ID past the bound. A time-out
// or a wait end (kill) quarantines every outstanding ID of the job, the one issued in that
// cycle included, so their late responses are dropped (rsp_quar_o). At most one job enters
// the done FIFOs per cycle: a burst's end goes first, then a time-out, then a wait end.
// An ID without a job (issue_has_job_i low, a descriptor burst) times out on its own:
// tmo_o with tmo_has_job_o low; a waiter without a job likewise ends with wait_end_o.
// Response timers start once the host has taken the transaction (acc_i, idn_dma_tmo). An
// ID wait is timed only while no transaction of the engine waits for that: until then the
// IDs are held by transactions queued towards the host, a ready wait that the bridge
// times and reports, which frees them once the host takes them.
// Latency: an entry is free the cycle after its response is taken; done_valid_o the cycle
// after the job ends. Handshakes: done_valid_o/done_ready_i per kind; the rest are events.
module idn_dma_jobs #(
    parameter  int unsigned NUM_IDS   = 32,
    parameter  int unsigned NUM_K0    = 32,
    parameter  int unsigned NUM_K1    = 0,
    parameter  int unsigned NUM_WAITS = 1,
    parameter  int unsigned TICKS     = 8,
    // Width of the host-side address handshake count
    parameter  int unsigned ACC_BITS  = 7,
    // What a job's response carries from its request (tag, slot, ...)
    parameter  type         info_t    = logic,
    localparam int unsigned IDX_BITS  = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS),
    localparam int unsigned NUM_JOBS  = NUM_K0 + NUM_K1,
    localparam int unsigned JOB_BITS  = (NUM_JOBS <= 2) ? 1 : $clog2(NUM_JOBS),
    localparam int unsigned KINDS     = (NUM_K1 > 0) ? 2 : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Shared prescaler tick
    input  logic                  tick_i,
    // Entry allocation: the lowest free entry of the job's kind
    input  logic                  alloc_kind_i,
    output logic                  alloc_valid_o,
    output logic  [ JOB_BITS-1:0] alloc_job_o,
    input  logic                  alloc_i,
    input  info_t                 alloc_info_i,
    // IDs: the lowest free ID, taken by a burst issue (the AR or AW register loaded)
    output logic                  id_valid_o,
    output logic  [ IDX_BITS-1:0] id_o,
    output logic  [  NUM_IDS-1:0] id_busy_o,
    input  logic                  issue_i,
    input  logic                  issue_has_job_i,
    input  logic  [ JOB_BITS-1:0] issue_job_i,
    input  logic                  issue_last_i,
    // Address handshake with the bridge, and the host-side handshakes of the channel
    // (binary): the burst's timer starts once the host has accepted its address
    input  logic                  addr_i,
    input  logic  [ IDX_BITS-1:0] addr_id_i,
    input  logic  [ ACC_BITS-1:0] acc_i,
    // The response in the engine's R or B register, and its lookups
    input  logic                  rsp_valid_i,
    input  logic  [ IDX_BITS-1:0] rsp_id_i,
    output logic                  rsp_quar_o,
    output logic                  rsp_has_job_o,
    output logic  [ JOB_BITS-1:0] rsp_job_o,
    output logic                  rsp_only_o,
    output logic  [          1:0] rsp_worst_o,
    // That response taken (beat_last_i: the burst's last), and the job ended by it although
    // not all its bursts were issued (end_i, only on a last beat)
    input  logic                  beat_i,
    input  logic  [          1:0] beat_resp_i,
    input  logic                  beat_last_i,
    input  logic                  end_i,
    output logic                  job_done_o,
    // Flag bit of a job (buffer ECC)
    input  logic                  flag_i,
    input  logic  [ JOB_BITS-1:0] flag_job_i,
    // ID waits: per waiter a level and its job; the waiter whose job ended now
    input  logic  [NUM_WAITS-1:0] wait_i,
    input  logic  [NUM_WAITS-1:0] wait_has_job_i,
    input  logic  [ JOB_BITS-1:0] wait_job_i     [NUM_WAITS],
    output logic  [NUM_WAITS-1:0] wait_end_o,
    // Response time-out taken now (its ID and whether it has a job), and the job ended by
    // a time-out or a wait end
    output logic                  tmo_o,
    output logic  [ IDX_BITS-1:0] tmo_id_o,
    output logic                  tmo_has_job_o,
    output logic                  kill_o,
    output logic  [ JOB_BITS-1:0] kill_job_o,
    output logic  [  NUM_IDS-1:0] quar_o,
    // Entries with nothing outstanding and not all issued (a job between two bursts)
    output logic  [ NUM_JOBS-1:0] job_idle_o,
    // Finished jobs, one queue per kind, in finishing order; the entry is freed when taken
    output logic  [    KINDS-1:0] done_valid_o,
    input  logic  [    KINDS-1:0] done_ready_i,
    output logic  [ JOB_BITS-1:0] done_job_o     [    KINDS],
    output info_t                 done_info_o    [    KINDS],
    output logic  [          1:0] done_resp_o    [    KINDS],
    output logic  [    KINDS-1:0] done_tmo_o,
    output logic  [    KINDS-1:0] done_flag_o
);

  import idn_enc_pkg::*;

  localparam int unsigned CNT_BITS = $clog2(NUM_IDS + 1);
  localparam int unsigned WIDX_BITS = (NUM_WAITS <= 2) ? 1 : $clog2(NUM_WAITS);
  localparam logic [NUM_JOBS-1:0] K1_JOBS = ~(NUM_JOBS'({NUM_JOBS{1'b1}}) >> NUM_K1);

  if (NUM_K0 < 1 || NUM_IDS < 1 || NUM_WAITS < 1 || $bits(info_t) <= 1) begin : gen_param_check
    $error("idn_dma_jobs: NUM_K0, NUM_IDS, NUM_WAITS at least 1; info_t must be overridden");
  end

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic kind_of(input logic [JOB_BITS-1:0] j);
    return (NUM_K1 > 0) && (32'(j) >= NUM_K0);
  endfunction

  logic  [ NUM_JOBS-1:0] busy_q;
  logic  [ NUM_JOBS-1:0] cand;
  logic  [ NUM_JOBS-1:0] cand_lowest;
  logic  [ CNT_BITS-1:0] cnt_q         [NUM_JOBS];
  logic  [ NUM_JOBS-1:0] issued_q;
  logic  [          1:0] resp_q        [NUM_JOBS];
  logic  [ NUM_JOBS-1:0] tmo_q;
  logic  [ NUM_JOBS-1:0] flag_q;
  info_t                 info_q        [NUM_JOBS];
  logic  [ NUM_JOBS-1:0] inc;
  logic  [ NUM_JOBS-1:0] dec;
  logic  [ NUM_JOBS-1:0] freed;
  logic  [  NUM_IDS-1:0] ctx_has_q;
  logic  [ JOB_BITS-1:0] ctx_job_q     [ NUM_IDS];
  logic                  rsp_end;
  logic                  rsp_live;
  logic                  exp_valid;
  logic  [ IDX_BITS-1:0] exp_id;
  logic                  exp_has_job;
  logic  [ JOB_BITS-1:0] exp_job;
  logic                  await_any;
  logic  [NUM_WAITS-1:0] wait_timed;
  logic  [NUM_WAITS-1:0] wait_exp;
  logic  [NUM_WAITS-1:0] wait_lowest;
  logic  [NUM_WAITS-1:0] wait_pulse;
  logic  [WIDX_BITS-1:0] wait_sel;
  logic                  wait_take;
  logic  [  NUM_IDS-1:0] quar_set;
  logic  [    KINDS-1:0] done_in_valid;
  logic  [    KINDS-1:0] done_in_ready;
  logic  [ JOB_BITS-1:0] done_in_job;

  // ---------------------------------------------------------------------------------------
  // Entry allocation: the lowest free entry of the job's kind, AND-OR to index.
  // ---------------------------------------------------------------------------------------
  assign cand          = ~busy_q & (alloc_kind_i ? K1_JOBS : ~K1_JOBS);
  assign cand_lowest   = cand & (~cand + 1'b1);
  assign alloc_valid_o = (cand != '0);

  always_comb begin
    alloc_job_o = '0;
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      alloc_job_o |= cand_lowest[j] ? JOB_BITS'(j) : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // IDs, their job index and their timers.
  // ---------------------------------------------------------------------------------------
  assign rsp_end = beat_i && beat_last_i;

  idn_dma_id_alloc #(
      .NUM_IDS(NUM_IDS)
  ) u_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_o(id_valid_o),
      .alloc_id_o   (id_o),
      .alloc_i      (issue_i),
      .free_i       (rsp_end),
      .free_id_i    (rsp_id_i),
      .busy_o       (id_busy_o)
  );

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      ctx_has_q[id_o] <= issue_has_job_i;
      ctx_job_q[id_o] <= issue_job_i;
    end
  end

  idn_dma_tmo #(
      .NUM_IDS (NUM_IDS),
      .TICKS   (TICKS),
      .ACC_BITS(ACC_BITS)
  ) u_tmo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tick_i),
      .addr_i     (addr_i),
      .addr_id_i  (addr_id_i),
      .acc_i      (acc_i),
      .end_i      (rsp_end),
      .end_id_i   (rsp_id_i),
      .quar_i     (quar_set),
      .exp_valid_o(exp_valid),
      .exp_id_o   (exp_id),
      .quar_o     (quar_o),
      .await_any_o(await_any)
  );

  // ---------------------------------------------------------------------------------------
  // The response in the engine's register: its job, and whether it ends the job.
  // ---------------------------------------------------------------------------------------
  assign rsp_quar_o = quar_o[rsp_id_i];
  assign rsp_has_job_o = ctx_has_q[rsp_id_i];
  assign rsp_job_o = ctx_job_q[rsp_id_i];
  assign rsp_only_o = (cnt_q[rsp_job_o] == CNT_BITS'(1));
  assign rsp_worst_o = worst(resp_q[rsp_job_o], beat_resp_i);
  assign rsp_live = beat_i && !rsp_quar_o && rsp_has_job_o;
  assign job_done_o = rsp_live && beat_last_i && rsp_only_o && (issued_q[rsp_job_o] || end_i);

  // ---------------------------------------------------------------------------------------
  // Job ends by a time-out or a wait. The lowest expired ID is taken unless its own
  // response is in the engine's register (that response goes first; a last one ends the
  // transaction) or a burst ends a job now; a wait end only in a cycle with neither a
  // time-out take nor such a burst end. None of these lasts, so the delay is a few cycles.
  // ---------------------------------------------------------------------------------------
  assign exp_has_job = ctx_has_q[exp_id];
  assign exp_job = ctx_job_q[exp_id];
  assign tmo_o       = exp_valid && !(rsp_valid_i && (rsp_id_i == exp_id)) &&
                       !(job_done_o && exp_has_job);
  assign tmo_id_o = exp_id;
  assign tmo_has_job_o = exp_has_job;

  // An ID wait restarts once every transaction of the engine has been taken by the host.
  assign wait_timed = await_any ? '0 : wait_i;

  idn_dma_wait #(
      .NUM  (NUM_WAITS),
      .TICKS(TICKS)
  ) u_waits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tick_i),
      .wait_i     (wait_timed),
      .clr_i      (wait_end_o),
      .exp_o      (wait_exp),
      .exp_pulse_o(wait_pulse)
  );

  // A wait is ended from its level; its pulse is not needed.
  logic unused_wait_pulse;
  assign unused_wait_pulse = ^wait_pulse;

  assign wait_lowest = wait_exp & (~wait_exp + 1'b1);

  always_comb begin
    wait_sel = '0;
    for (int unsigned w = 0; w < NUM_WAITS; w++) begin
      wait_sel |= wait_lowest[w] ? WIDX_BITS'(w) : '0;
    end
  end

  assign wait_take  = (wait_exp != '0) && !tmo_o && !(job_done_o && wait_has_job_i[wait_sel]);
  assign wait_end_o = wait_take ? wait_lowest : '0;
  assign kill_o     = (tmo_o && exp_has_job) || (wait_take && wait_has_job_i[wait_sel]);
  assign kill_job_o = tmo_o ? exp_job : wait_job_i[wait_sel];

  // Quarantine: the expired ID, and every outstanding ID of a killed job.
  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      quar_set[i] = (tmo_o && (exp_id == IDX_BITS'(i))) ||
                    (kill_o && id_busy_o[i] && ctx_has_q[i] && (ctx_job_q[i] == kill_job_o)) ||
                    (kill_o && issue_i && issue_has_job_i && (issue_job_i == kill_job_o) &&
                     (id_o == IDX_BITS'(i)));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job table: outstanding bursts (issued minus finished), all-issued flag, worst response.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      inc[j] = issue_i && issue_has_job_i && (issue_job_i == JOB_BITS'(j));
      dec[j] = rsp_live && beat_last_i && (rsp_job_o == JOB_BITS'(j));
    end
    freed = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        freed[j] |= done_valid_o[k] && done_ready_i[k] && (done_job_o[k] == JOB_BITS'(j));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      issued_q <= '0;
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        cnt_q[j]  <= '0;
        resp_q[j] <= AXI_RESP_OKAY;
      end
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (alloc_i && cand_lowest[j]) begin
          busy_q[j]   <= 1'b1;
          issued_q[j] <= 1'b0;
          cnt_q[j]    <= '0;
          resp_q[j]   <= AXI_RESP_OKAY;
        end else begin
          if (freed[j]) begin
            busy_q[j] <= 1'b0;
          end
          if (inc[j] && issue_last_i) begin
            issued_q[j] <= 1'b1;
          end
          if (inc[j] && !dec[j]) begin
            cnt_q[j] <= cnt_q[j] + 1'b1;
          end else if (dec[j] && !inc[j]) begin
            cnt_q[j] <= cnt_q[j] - 1'b1;
          end
          if (rsp_live && (rsp_job_o == JOB_BITS'(j))) begin
            resp_q[j] <= worst(resp_q[j], beat_resp_i);
          end
        end
      end
    end
  end

  // Time-out and flag bits of each job; its info, written when the entry is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_q  <= '0;
      flag_q <= '0;
    end else begin
      for (int unsigned j = 0; j < NUM_JOBS; j++) begin
        if (alloc_i && cand_lowest[j]) begin
          tmo_q[j]  <= 1'b0;
          flag_q[j] <= 1'b0;
        end else begin
          if (kill_o && (kill_job_o == JOB_BITS'(j))) begin
            tmo_q[j] <= 1'b1;
          end
          if (flag_i && (flag_job_i == JOB_BITS'(j))) begin
            flag_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      info_q[alloc_job_o] <= alloc_info_i;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      job_idle_o[j] = (cnt_q[j] == '0) && !issued_q[j];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Done FIFOs, one per kind, each as deep as its kind's entries: a job enters once, so
  // neither overflows. The response carries SLVERR at least after a time-out.
  // ---------------------------------------------------------------------------------------
  assign done_in_job = job_done_o ? rsp_job_o : kill_job_o;

  for (genvar k = 0; k < KINDS; k++) begin : gen_done
    localparam int unsigned DEPTH = (k == 0) ? NUM_K0 : NUM_K1;

    logic [$clog2(DEPTH+1)-1:0] count;

    assign done_in_valid[k] = (job_done_o || kill_o) && (kind_of(done_in_job) == (k != 0));

    idn_fifo_sync #(
        .T    (logic [JOB_BITS-1:0]),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (done_in_valid[k]),
        .in_ready_o (done_in_ready[k]),
        .in_data_i  (done_in_job),
        .out_valid_o(done_valid_o[k]),
        .out_ready_i(done_ready_i[k]),
        .out_data_o (done_job_o[k]),
        .count_o    (count)
    );

    assign done_info_o[k] = info_q[done_job_o[k]];
    assign done_tmo_o[k] = tmo_q[done_job_o[k]];
    assign done_flag_o[k] = flag_q[done_job_o[k]];
    assign done_resp_o[k] = tmo_q[done_job_o[k]] ? worst(
        resp_q[done_job_o[k]], AXI_RESP_SLVERR
    ) : resp_q[done_job_o[k]];

`ifndef SYNTHESIS
    assert_done_fifo_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_in_valid[k] |-> done_in_ready[k]);
    assert_done_jobs_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o[k] |-> busy_q[done_job_o[k]] && (kind_of(
        done_job_o[k]
    ) == (k != 0)));
    assert_done_within_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= DEPTH);
`endif
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_alloc_only_with_free_entry :
  assert property (@(posedge clk_i) alloc_i |-> alloc_valid_o);
  assert_issue_only_with_free_id :
  assert property (@(posedge clk_i) issue_i |-> id_valid_o);
  assert_issue_of_live_job :
  assert property (@(posedge clk_i)
    (issue_i && issue_has_job_i) |-> (busy_q[issue_job_i] && !issued_q[issue_job_i]));
  assert_response_of_busy_id :
  assert property (@(posedge clk_i) rsp_valid_i |-> id_busy_o[rsp_id_i]);
  assert_beat_is_the_registered_response :
  assert property (@(posedge clk_i) beat_i |-> rsp_valid_i);
  assert_end_only_on_last_beat :
  assert property (@(posedge clk_i) end_i |-> (beat_i && beat_last_i));
  assert_job_ends_once :
  assert property (@(posedge clk_i) !(job_done_o && kill_o));
  assert_killed_job_live_and_once :
  assert property (@(posedge clk_i) kill_o |-> (busy_q[kill_job_o] && !tmo_q[kill_job_o]));
  assert_finished_job_not_timed_out :
  assert property (@(posedge clk_i) job_done_o |-> (busy_q[rsp_job_o] && !tmo_q[rsp_job_o]));
  assert_flag_of_busy_job :
  assert property (@(posedge clk_i) flag_i |-> busy_q[flag_job_i]);
  assert_one_wait_end :
  assert property (@(posedge clk_i) $onehot0(wait_end_o));
  assert_wait_job_live :
  assert property (@(posedge clk_i)
    (wait_take && wait_has_job_i[wait_sel]) |-> busy_q[wait_job_i[wait_sel]]);
  assert_no_underflow :
  assert property (@(posedge clk_i) (rsp_live && beat_last_i) |-> (cnt_q[rsp_job_o] != '0));
`endif

endmodule
