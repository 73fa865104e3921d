// idn_dma_wr_cpl: completion path of the DMA write engine's AW stage. CPL_WR jobs wait in
// the completion job queue (two entries: one is taken while the other waits for the AW
// register) until their first burst is loaded (pop_i) or their wait for an ID ends them
// (drop_i). On a narrow bus (CPL_SPLIT) the first burst carries the beats after dword 0;
// each job keeps its address and data here, and when the last B of that burst is OKAY
// the job enters the dword-0 FIFO (tail_*), whose head the AW stage loads (tail_pop_i) or
// drops after its ID wait (tail_drop_i). An error B ends the job instead (end_o), so the
// entry keeps its old phase. head_o marks the jobs whose first burst is issued and whose
// dword-0 burst is not yet due.
// Latency: a job is at the queue head the cycle after it is taken; a dword-0 burst is at
// the FIFO head the cycle after its B. Handshakes: job_ready_o for the job push; the
// head and tail are valid/level with pop or drop as the take.
module idn_dma_wr_cpl #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    // Completion job waiting for the AW register (entry index, addr, data)
    parameter  type                   cpl_job_t = logic,
    localparam int unsigned           NUM_B2H   = idn_cfg_pkg::dma_b2h_jobs(CFG),
    localparam int unsigned           NUM_CJ    = idn_cfg_pkg::dma_cpl_jobs(CFG),
    localparam int unsigned           NUM_JOBS  = NUM_B2H + NUM_CJ,
    localparam int unsigned           JOB_BITS  = $clog2(NUM_JOBS),
    localparam int unsigned           CPL_BITS  = 8 * idn_cfg_pkg::CPL_BYTES,
    localparam int unsigned           ADDR_BITS = idn_cfg_pkg::HOST_ADDR_BITS,
    localparam bit                    CPL_SPLIT = (CFG.axi_data_bits / 8) < idn_cfg_pkg::CPL_BYTES
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // CPL_WR jobs taken by the engine (their job entry already allocated)
    input  logic                    job_valid_i,
    output logic                    job_ready_o,
    input  cpl_job_t                job_i,
    // Head of the completion job queue: its first burst loaded, or the job dropped
    output logic                    head_valid_o,
    output cpl_job_t                head_o,
    input  logic                    pop_i,
    input  logic                    drop_i,
    // The last B of an entry's only outstanding burst (not a late one), and its worst
    // response over the job
    input  logic                    b_last_i,
    input  logic     [JOB_BITS-1:0] b_job_i,
    input  logic     [         1:0] b_worst_i,
    // The job of that B ends now, without its dword-0 burst (an error response)
    output logic                    end_o,
    // Dword-0 bursts due: entry, address and data of the head; loaded or dropped
    output logic                    tail_valid_o,
    output cpl_job_t                tail_o,
    input  logic                    tail_pop_i,
    input  logic                    tail_drop_i,
    // Jobs with their first burst issued and their dword-0 burst not yet due
    output logic     [NUM_JOBS-1:0] job_head_o
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG) || $bits(cpl_job_t) <= 1) begin : gen_param_check
    $error("idn_dma_wr_cpl: invalid configuration or cpl_job_t not overridden");
  end

  logic [1:0] cjq_count;
  logic       head_b_last;
  logic       head_err;

  // Completion jobs in acceptance order.
  idn_fifo_sync #(
      .T    (cpl_job_t),
      .DEPTH(2)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i || drop_i),
      .out_data_o (head_o),
      .count_o    (cjq_count)
  );

  // The completion job queue is read through its valid only.
  logic unused_cjq_count;
  assign unused_cjq_count = ^cjq_count;

  // The last B of a narrow completion's first burst: its dword-0 burst follows, unless the
  // response was an error (then the job ends: the entry is not made visible).
  assign head_b_last      = b_last_i && job_head_o[b_job_i];
  assign head_err         = (b_worst_i == AXI_RESP_SLVERR) || (b_worst_i == AXI_RESP_DECERR);
  assign end_o            = head_b_last && head_err;

  if (CPL_SPLIT) begin : gen_cpl_tail
    localparam int unsigned CJ_BITS = (NUM_CJ <= 2) ? 1 : $clog2(NUM_CJ);

    logic [       ADDR_BITS-1:0] cj_addr_q     [NUM_CJ];
    logic [        CPL_BITS-1:0] cj_data_q     [NUM_CJ];
    logic [         CJ_BITS-1:0] new_cj;
    logic [         CJ_BITS-1:0] tail_cj;
    logic [$clog2(NUM_CJ+1)-1:0] tail_count;
    logic                        tail_in_ready;
    logic [        NUM_JOBS-1:0] head_q;
    logic [        JOB_BITS-1:0] tail_job;

    assign new_cj  = CJ_BITS'(job_i.job - JOB_BITS'(NUM_B2H));
    assign tail_cj = CJ_BITS'(tail_job - JOB_BITS'(NUM_B2H));

    always_ff @(posedge clk_i) begin
      for (int unsigned c = 0; c < NUM_CJ; c++) begin
        if (job_valid_i && job_ready_o && (new_cj == CJ_BITS'(c))) begin
          cj_addr_q[c] <= job_i.addr;
          cj_data_q[c] <= job_i.data;
        end
      end
    end

    // Cleared when the entry takes a job (a job that timed out leaves it set), set when the
    // first burst is loaded, cleared by its last B.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q <= '0;
      end else begin
        for (int unsigned j = 0; j < NUM_JOBS; j++) begin
          if (job_valid_i && job_ready_o && (job_i.job == JOB_BITS'(j))) begin
            head_q[j] <= 1'b0;
          end else if (pop_i && (head_o.job == JOB_BITS'(j))) begin
            head_q[j] <= 1'b1;
          end else if (head_b_last && (b_job_i == JOB_BITS'(j))) begin
            head_q[j] <= 1'b0;
          end
        end
      end
    end

    assign job_head_o = head_q;
    assign tail_o     = '{job: tail_job, addr: cj_addr_q[tail_cj], data: cj_data_q[tail_cj]};

    // The FIFO holds one entry per completion job at most (asserted at the push).
    logic unused_tail_count;
    assign unused_tail_count = ^tail_count;

    idn_fifo_sync #(
        .T    (logic [JOB_BITS-1:0]),
        .DEPTH(NUM_CJ)
    ) u_tail_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (head_b_last && !head_err),
        .in_ready_o (tail_in_ready),
        .in_data_i  (b_job_i),
        .out_valid_o(tail_valid_o),
        .out_ready_i(tail_pop_i || tail_drop_i),
        .out_data_o (tail_job),
        .count_o    (tail_count)
    );

`ifndef SYNTHESIS
    assert_tail_fifo_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_b_last && !head_err) |-> tail_in_ready);
    assert_first_burst_of_idle_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !head_q[head_o.job]);
`endif
  end else begin : gen_cpl_whole_job
    assign job_head_o   = '0;
    assign tail_o       = '0;
    assign tail_valid_o = 1'b0;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_job_queue_no_overflow :
  assert property (@(posedge clk_i) job_valid_i |-> job_ready_o);
  assert_head_taken_once :
  assert property (@(posedge clk_i) !(pop_i && drop_i));
  assert_head_taken_while_valid :
  assert property (@(posedge clk_i) (pop_i || drop_i) |-> head_valid_o);
  assert_tail_taken_once :
  assert property (@(posedge clk_i) !(tail_pop_i && tail_drop_i));
  assert_tail_taken_while_valid :
  assert property (@(posedge clk_i) (tail_pop_i || tail_drop_i) |-> tail_valid_o);
`endif

endmodule
