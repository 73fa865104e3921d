// idn_dma_walk: scatter-list walker of the DMA engines. Takes one job (up to SG_SEGMENTS
// segments, a start offset and a length, all in 64-byte granules, and optionally one
// metadata granule at a second offset), and emits the job's AXI bursts in address order,
// the metadata granule's burst after the data: each burst lies inside one segment, never
// crosses a 4 KiB boundary and has at most 256 beats of the full data width.
// Pipeline: the job is registered (IDLE), the segment prefix sums are computed once
// (PREFIX), the start segment is found by comparing the offset with all prefix sums in
// parallel (LOCATE), the first granule address is formed (LOAD), then one burst is offered
// per cycle (WALK). The first burst is offered four cycles after the job handshake, then
// one burst per cycle (the metadata burst three cycles after the last data burst, through
// LOCATE and LOAD); the next job is taken in the cycle after the last burst.
// Handshakes: valid/ready on the job input (ready only in IDLE) and on the burst output;
// the burst payload is stable while valid and not ready.
module idn_dma_walk #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned OFF_BITS = idn_cfg_pkg::sg_off_bits(CFG),
    localparam int unsigned GADDR_BITS = idn_cfg_pkg::HOST_ADDR_BITS - $clog2(
        idn_cfg_pkg::GRANULE_BYTES
    ),
    localparam int unsigned BEAT_BITS = 9
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Job input
    input  logic                                                job_valid_i,
    output logic                                                job_ready_o,
    input  idn_enc_pkg::sg_seg_t [idn_cfg_pkg::SG_SEGMENTS-1:0] job_sg_i,
    input  logic                 [                OFF_BITS-1:0] job_off_i,
    input  logic                 [                OFF_BITS-1:0] job_len_i,
    input  logic                                                job_meta_i,
    input  logic                 [                OFF_BITS-1:0] job_meta_off_i,
    // Burst output
    output logic                                                burst_valid_o,
    input  logic                                                burst_ready_i,
    output logic                 [              GADDR_BITS-1:0] burst_gaddr_o,
    output logic                 [               BEAT_BITS-1:0] burst_beats_o,
    output logic                                                burst_first_o,
    output logic                                                burst_last_o
);

  import idn_cfg_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_walk: invalid configuration");
  end

  localparam int unsigned SEGS = SG_SEGMENTS;
  localparam int unsigned SEG_IDX_BITS = $clog2(SEGS);
  localparam int unsigned SEG_LEN_BITS = $clog2(SEG_MAX_GRAN + 1);
  localparam int unsigned LOW_BITS = $clog2(SEG_MAX_GRAN);
  localparam int unsigned SUM_BITS = $clog2(SEGS * SEG_MAX_GRAN + 1);
  localparam int unsigned BEAT_BYTES = CFG.axi_data_bits / 8;
  localparam int unsigned GRAN_BEATS = GRANULE_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_SHIFT = $clog2(GRAN_BEATS);
  localparam int unsigned PAGE_BYTES = 4096;  // AXI bursts never cross this boundary
  localparam int unsigned PAGE_GRANS = PAGE_BYTES / GRANULE_BYTES;
  localparam int unsigned AXI_MAX_LEN = 256;
  localparam int unsigned LEN_GRANS = AXI_MAX_LEN / GRAN_BEATS;
  localparam int unsigned MAX_GRANS = (LEN_GRANS < PAGE_GRANS) ? LEN_GRANS : PAGE_GRANS;

  if (SEG_MAX_GRAN != PAGE_GRANS || GRANULE_BYTES < BEAT_BYTES) begin : gen_size_check
    $error("idn_dma_walk: a segment is one 4 KiB page of granules at most, a granule whole beats");
  end

  typedef enum logic [2:0] {
    W_IDLE   = 3'd0,
    W_PREFIX = 3'd1,
    W_LOCATE = 3'd2,
    W_LOAD   = 3'd3,
    W_WALK   = 3'd4
  } walk_state_e;

  walk_state_e                           state_q;
  walk_state_e                           state_d;

  // Job registers (datapath, loaded in IDLE).
  logic        [         GADDR_BITS-1:0] seg_addr_q  [SEGS];
  logic        [       SEG_LEN_BITS-1:0] seg_len_q   [SEGS];
  logic        [           OFF_BITS-1:0] off_q;
  // Metadata granule still to walk after the data, and its scatter offset.
  logic                                  meta_q;
  logic        [           OFF_BITS-1:0] meta_off_q;
  logic                                  meta_start;
  logic        [           SUM_BITS-1:0] prefix_q    [SEGS];
  logic        [           SUM_BITS-1:0] prefix_d    [SEGS];
  logic        [       SEG_IDX_BITS-1:0] seg_idx_q;
  logic        [       SEG_IDX_BITS-1:0] seg_idx_d;
  logic        [           LOW_BITS-1:0] in_seg_q;
  logic        [           LOW_BITS-1:0] in_seg_d;
  logic                                  locate_hit;

  // Walk registers.
  logic        [         GADDR_BITS-1:0] cur_gaddr_q;
  logic        [         GADDR_BITS-1:0] cur_gaddr_d;
  logic        [       SEG_LEN_BITS-1:0] seg_rem_q;
  logic        [       SEG_LEN_BITS-1:0] seg_rem_d;
  logic        [           SUM_BITS-1:0] job_rem_q;
  logic        [           SUM_BITS-1:0] job_rem_d;
  logic                                  first_q;

  // Burst of this cycle.
  logic        [       SEG_LEN_BITS-1:0] to_page;
  logic        [       SEG_LEN_BITS-1:0] grans;
  logic                                  seg_end;
  logic                                  job_end;
  logic                                  burst_fire;
  logic        [             LOW_BITS:0] low_sum;
  logic        [GADDR_BITS-LOW_BITS-1:0] page_next;

  assign job_ready_o   = (state_q == W_IDLE);
  assign burst_valid_o = (state_q == W_WALK);
  assign burst_fire    = burst_valid_o && burst_ready_i;
  // The data range is walked; the metadata granule is located in the same scatter list.
  assign meta_start    = burst_fire && job_end && meta_q;

  // A length field of zero means a whole segment (SEG_MAX_GRAN granules).
  function automatic logic [SEG_LEN_BITS-1:0] seg_len(input logic [LOW_BITS-1:0] len_gran);
    return (len_gran == '0) ? SEG_LEN_BITS'(SEG_MAX_GRAN) : SEG_LEN_BITS'(len_gran);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Set-up: prefix sums of the segment lengths, start segment and offset within it.
  // prefix[i] is the granule offset of the end of segment i.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [SUM_BITS-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < SEGS; i++) begin
      sum         = sum + SUM_BITS'(seg_len_q[i]);
      prefix_d[i] = sum;
    end
  end

  // The prefix sums increase, so the hits form a thermometer; the start segment is the
  // first one that ends past the offset.
  always_comb begin
    logic [SUM_BITS-1:0] seg_start;
    seg_idx_d  = '0;
    seg_start  = '0;
    locate_hit = 1'b0;
    for (int i = SEGS - 1; i >= 0; i--) begin
      if (SUM_BITS'(off_q) < prefix_q[i]) begin
        seg_idx_d  = SEG_IDX_BITS'(i);
        seg_start  = (i == 0) ? '0 : prefix_q[(i==0)?0 : i-1];
        locate_hit = 1'b1;
      end
    end
    in_seg_d = LOW_BITS'(SUM_BITS'(off_q) - seg_start);
  end

  // ---------------------------------------------------------------------------------------
  // Burst size: the smallest of the rest of the job, the rest of the segment, the rest of
  // the 4 KiB page and the 256-beat limit.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    to_page = SEG_LEN_BITS'(PAGE_GRANS) - SEG_LEN_BITS'(cur_gaddr_q[LOW_BITS-1:0]);
    grans   = to_page;
    if (seg_rem_q < grans) begin
      grans = seg_rem_q;
    end
    if (job_rem_q < SUM_BITS'(grans)) begin
      grans = SEG_LEN_BITS'(job_rem_q);
    end
    if (grans > SEG_LEN_BITS'(MAX_GRANS)) begin
      grans = SEG_LEN_BITS'(MAX_GRANS);
    end
    seg_end = (grans == seg_rem_q);
    job_end = (SUM_BITS'(grans) == job_rem_q);
  end

  // The burst ends at or before the page end, so the low granule bits plus the burst carry
  // at most into the page number, which is incremented in parallel.
  assign low_sum   = {1'b0, cur_gaddr_q[LOW_BITS-1:0]} + (LOW_BITS + 1)'(grans);
  assign page_next = cur_gaddr_q[GADDR_BITS-1:LOW_BITS] + 1'b1;

  // ---------------------------------------------------------------------------------------
  // Next state and walk registers.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      W_IDLE: begin
        if (job_valid_i) begin
          state_d = W_PREFIX;
        end
      end
      W_PREFIX: state_d = W_LOCATE;
      W_LOCATE: state_d = W_LOAD;
      W_LOAD:   state_d = W_WALK;
      W_WALK: begin
        if (meta_start) begin
          state_d = W_LOCATE;
        end else if (burst_fire && job_end) begin
          state_d = W_IDLE;
        end
      end
      default:  state_d = W_IDLE;
    endcase
  end

  always_comb begin
    cur_gaddr_d = cur_gaddr_q;
    seg_rem_d   = seg_rem_q;
    job_rem_d   = job_rem_q;
    if (state_q == W_LOAD) begin
      cur_gaddr_d = seg_addr_q[seg_idx_q] + GADDR_BITS'(in_seg_q);
      seg_rem_d   = seg_len_q[seg_idx_q] - SEG_LEN_BITS'(in_seg_q);
    end else if (burst_fire) begin
      job_rem_d = job_rem_q - SUM_BITS'(grans);
      if (seg_end) begin
        cur_gaddr_d = seg_addr_q[seg_idx_q+1'b1];
        seg_rem_d   = seg_len_q[seg_idx_q+1'b1];
      end else begin
        seg_rem_d = seg_rem_q - grans;
        if (low_sum[LOW_BITS]) begin
          cur_gaddr_d = {page_next, LOW_BITS'(0)};
        end else begin
          cur_gaddr_d = {cur_gaddr_q[GADDR_BITS-1:LOW_BITS], low_sum[LOW_BITS-1:0]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      first_q <= 1'b0;
      meta_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (job_valid_i && job_ready_o) begin
        first_q <= 1'b1;
        meta_q  <= job_meta_i;
      end else begin
        if (burst_fire) begin
          first_q <= 1'b0;
        end
        if (meta_start) begin
          meta_q <= 1'b0;
        end
      end
    end
  end

  // Datapath registers: job capture, set-up results and walk position.
  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      for (int unsigned i = 0; i < SEGS; i++) begin
        seg_addr_q[i] <= job_sg_i[i].addr_gran;
        seg_len_q[i]  <= seg_len(job_sg_i[i].len_gran);
      end
      off_q      <= job_off_i;
      meta_off_q <= job_meta_off_i;
      job_rem_q  <= SUM_BITS'(job_len_i);
    end else if (meta_start) begin
      off_q     <= meta_off_q;
      job_rem_q <= SUM_BITS'(1);
    end else begin
      job_rem_q <= job_rem_d;
    end
    if (state_q == W_PREFIX) begin
      prefix_q <= prefix_d;
    end
    if (state_q == W_LOCATE) begin
      seg_idx_q <= seg_idx_d;
      in_seg_q  <= in_seg_d;
    end else if (burst_fire && seg_end && !job_end) begin
      seg_idx_q <= seg_idx_q + 1'b1;
    end
    cur_gaddr_q <= cur_gaddr_d;
    seg_rem_q   <= seg_rem_d;
  end

  assign burst_gaddr_o = cur_gaddr_q;
  assign burst_beats_o = BEAT_BITS'(grans) << BEAT_SHIFT;
  assign burst_first_o = first_q;
  assign burst_last_o  = job_end && !meta_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_job_valid_held_until_ready :
  assert property (@(posedge clk_i) (job_valid_i && !job_ready_o) |=> job_valid_i);
  assert_job_length_not_zero :
  assert property (@(posedge clk_i) (job_valid_i && job_ready_o) |-> (job_len_i != '0));
  assert_offset_inside_scatter_list :
  assert property (@(posedge clk_i) (state_q == W_LOCATE) |-> locate_hit);
  assert_job_inside_scatter_list :
  assert property (@(posedge clk_i)
    (burst_fire && seg_end && !job_end) |-> (32'(seg_idx_q) < SEGS - 1));
  assert_burst_not_empty :
  assert property (@(posedge clk_i) burst_valid_o |-> (grans != '0));
  assert_burst_inside_page :
  assert property (@(posedge clk_i)
    burst_valid_o |-> (32'(cur_gaddr_q[LOW_BITS-1:0]) + 32'(grans) <= PAGE_GRANS));
  assert_burst_at_most_256_beats :
  assert property (@(posedge clk_i) burst_valid_o |-> (32'(grans) * GRAN_BEATS <= AXI_MAX_LEN));
  assert_burst_payload_stable :
  assert property (@(posedge clk_i) (burst_valid_o && !burst_ready_i) |=> (burst_valid_o && $stable(
      cur_gaddr_q
  ) && $stable(
      grans
  ) && $stable(
      job_end
  )));
`endif

endmodule
