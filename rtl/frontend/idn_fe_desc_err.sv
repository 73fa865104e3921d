// idn_fe_desc_err: ring and index of a descriptor whose fetch failed. A failed descriptor's
// bytes are not trusted (its tag is unknown), so the front end cannot complete it; it
// reports where it sits instead. For each descriptor-fetch job issued (job id in the
// request's slot field) the unit keeps the ring and the ring index of the job's first
// descriptor (the request address minus the ring base, in descriptors); each descriptor
// response of the job advances a count. The first response of a job with SLVERR or DECERR
// (a time-out comes as SLVERR) gives a one-cycle err_valid_o with the ring and index of
// that descriptor (a job never crosses the ring wrap, so the index is first index plus
// count); the descriptors after it in the job are dropped too and counted by the fetch
// unit, not reported here. A descriptor the control unit drops for an uncorrectable
// header word (ecc_drop_i, its ring and index) is reported the same way, in a cycle
// without a fetch report (the fetch report wins a tie). The register file keeps the last
// report in REG_DESC_ERR.
// Latency: the report one cycle after the response. No handshakes: the inputs are
// observed transfers.
module idn_fe_desc_err #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   dma_rd_req_t = logic,
    parameter  type                   dma_rd_rsp_t = logic,
    localparam int unsigned           IDX_W        = idn_cfg_pkg::RING_IDX_BITS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Configuration
    input  idn_enc_pkg::idn_regs_t             regs_i,
    // Descriptor-fetch jobs accepted by the DMA, and their descriptor responses
    input  logic                               req_fire_i,
    input  dma_rd_req_t                        req_i,
    input  logic                               rsp_fire_i,
    input  dma_rd_rsp_t                        rsp_i,
    // Descriptor dropped for an untrusted header word
    input  logic                               ecc_drop_i,
    input  logic                   [      1:0] ecc_drop_ring_i,
    input  logic                   [IDX_W-1:0] ecc_drop_index_i,
    // Failed descriptor
    output logic                               err_valid_o,
    output logic                   [      1:0] err_ring_o,
    output logic                   [IDX_W-1:0] err_index_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NJOB = FETCH_JOBS;
  localparam int unsigned JOB_W = FETCH_JOB_BITS;
  localparam int unsigned DESC_SHIFT = $clog2(idn_cfg_pkg::DESC_BYTES);
  localparam int unsigned ADDR_W = idn_cfg_pkg::HOST_ADDR_BITS;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_desc_err: invalid configuration");
  end
  if ($bits(dma_rd_req_t) <= 1) begin : gen_req_check
    $error("idn_fe_desc_err: dma_rd_req_t not overridden");
  end
  if ($bits(dma_rd_rsp_t) <= 1) begin : gen_rsp_check
    $error("idn_fe_desc_err: dma_rd_rsp_t not overridden");
  end
  if ((1 << JOB_W) != NJOB) begin : gen_job_check
    $error("idn_fe_desc_err: job id width does not match the job count");
  end

  logic [ JOB_W-1:0] req_job;
  logic [ JOB_W-1:0] rsp_job;
  logic [ADDR_W-1:0] req_off;
  logic              rsp_err;
  logic              rsp_report;
  logic [  NJOB-1:0] job_err_q;

  logic [       1:0] job_ring_q  [NJOB];
  logic [ IDX_W-1:0] job_first_q [NJOB];
  logic [ IDX_W-1:0] job_cnt_q   [NJOB];
  logic [ IDX_W-1:0] job_len_q   [NJOB];

  logic              err_valid_q;
  logic [       1:0] err_ring_q;
  logic [ IDX_W-1:0] err_index_q;

  assign req_job = JOB_W'(req_i.slot);
  assign rsp_job = JOB_W'(rsp_i.slot);
  assign req_off = req_i.addr - regs_i.ring_base[req_i.ring];
  assign rsp_err = (rsp_i.resp == AXI_RESP_SLVERR) || (rsp_i.resp == AXI_RESP_DECERR);

  // Job table: ring and first index written at issue; the count is control state.
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < NJOB; j++) begin
      if (req_fire_i && (req_job == JOB_W'(j))) begin
        job_ring_q[j]  <= req_i.ring;
        job_first_q[j] <= IDX_W'(req_off >> DESC_SHIFT);
        job_len_q[j]   <= IDX_W'(req_i.count);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_err_q <= '0;
      for (int unsigned j = 0; j < NJOB; j++) begin
        job_cnt_q[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NJOB; j++) begin
        if (req_fire_i && (req_job == JOB_W'(j))) begin
          job_cnt_q[j] <= '0;
          job_err_q[j] <= 1'b0;
        end else if (rsp_fire_i && (rsp_job == JOB_W'(j))) begin
          job_cnt_q[j] <= job_cnt_q[j] + 1'b1;
          job_err_q[j] <= job_err_q[j] || rsp_err;
        end
      end
    end
  end

  // The first failed descriptor of its job.
  assign rsp_report = rsp_fire_i && rsp_err && !job_err_q[rsp_job];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= rsp_report || ecc_drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_report) begin
      err_ring_q  <= job_ring_q[rsp_job];
      err_index_q <= job_first_q[rsp_job] + job_cnt_q[rsp_job];
    end else if (ecc_drop_i) begin
      err_ring_q  <= ecc_drop_ring_i;
      err_index_q <= ecc_drop_index_i;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_ring_o  = err_ring_q;
  assign err_index_o = err_index_q;

  // Fields of the shared structs this unit does not read.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, req_i, rsp_i, req_off};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_only_descriptor_jobs :
  assert property (@(posedge clk_i) req_fire_i |-> (req_i.kind == DMA_DESC_RD));
  assert_only_descriptor_responses :
  assert property (@(posedge clk_i) rsp_fire_i |-> (rsp_i.kind == DMA_DESC_RD));
  assert_no_response_and_issue_same_job :
  assert property (@(posedge clk_i) (req_fire_i && rsp_fire_i) |-> (req_job != rsp_job));
  assert_responses_within_job :
  assert property (@(posedge clk_i) rsp_fire_i |-> (job_cnt_q[rsp_job] < job_len_q[rsp_job]));
`endif

endmodule
