// idn_seq_die_frames: frame accounting of one die context. A read allocates its frames, one
// per plane, in one request granted whole when the die is ready; the data out writes into
// them; the PEV_DOUT_END events of each plane (one per sector whose codec job is certain)
// are counted, so a read ends once every sector is reported, and a read cut by a channel
// flush reports its frames and job counts. A program counts the PEV_DIN_END events of its
// sectors and releases plane 0's frame once every plane 0 sector has been sent, then
// plane 1's; after a channel flush (rel_all_i) the frames still held are released at once
// (the adapter dropped the data-in that was left).
// Latency: rd_frame_o holds the granted frames from the cycle after alloc_gnt_i; a frame is
// offered on free_valid_o the cycle after the DIN end that completes its plane.
// Handshakes: alloc_req_i is the flow's level request (ALLOC state), alloc_gnt_i a pulse;
// free_valid_o/free_ready_i valid/ready, held until accepted.
module idn_seq_die_frames #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   nand_op_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // The die's main operation (the program whose frames are released)
    input nand_op_t main_op_i,
    input logic pg_start_i,
    input logic evt_din_end_i,
    input logic rel_all_i,
    output logic free_pend_o,
    // Read frames: one request for the frames of every plane of the read
    input logic alloc_req_i,
    input logic alloc_gnt_i,
    input logic [1:0][idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    output logic alloc_done_o,
    output logic [1:0][idn_cfg_pkg::frame_bits(CFG)-1:0] rd_frame_o,
    // Read data out: the op of the data out, its sectors reported, the frames it holds
    input nand_op_t rd_op_i,
    input logic evt_dout_end_i,
    input logic [idn_cfg_pkg::tag_bits(CFG)-1:0] evt_tag_i,
    input logic rd_clear_i,  // the read's completions left
    output logic rd_alloc_o,  // the read holds its frames
    output logic rd_all_o,  // every sector of the read is reported
    output logic [1:0][idn_cfg_pkg::sector_bits(CFG):0] rd_jobs_o,
    // Frame release
    output logic free_valid_o,
    input logic free_ready_i,
    output logic [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o
);

  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned CNT_BITS = $clog2(2 * SECTORS + 1);
  localparam int unsigned FRAME_BITS = idn_cfg_pkg::frame_bits(CFG);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_frames: invalid configuration");
  end
  if ($bits(nand_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_frames: nand_op_t must be overridden");
  end

  function automatic logic [CNT_BITS-1:0] popcount(input logic [SECTORS-1:0] mask);
    logic [CNT_BITS-1:0] n;
    n = '0;
    for (int unsigned i = 0; i < SECTORS; i++) begin
      n = n + CNT_BITS'(mask[i]);
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Program data-in ends. A read's DOUT ends are not awaited: the adapter runs ops in
  // order, so whatever this die does next follows the data out on the bus, and the front
  // end learns that each sector is in the buffer from the codec.
  // ---------------------------------------------------------------------------------------
  logic [CNT_BITS-1:0] din_cnt_q;
  logic [CNT_BITS-1:0] cnt_p0;
  logic [CNT_BITS-1:0] cnt_total;

  assign cnt_p0 = popcount(main_op_i.plane[0].mask);
  assign cnt_total = cnt_p0 + (main_op_i.two_plane ? popcount(
      main_op_i.plane[1].mask
  ) : CNT_BITS'(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      din_cnt_q <= '0;
    end else if (pg_start_i) begin
      din_cnt_q <= '0;
    end else if (evt_din_end_i) begin
      din_cnt_q <= din_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Program frame release: plane 0's frame once its DINs ended, then plane 1's.
  // ---------------------------------------------------------------------------------------
  logic [         1:0] free_need_q;
  logic                free_p;
  logic                free_fire;
  logic [CNT_BITS-1:0] free_thresh;

  assign free_p      = !free_need_q[0];
  assign free_thresh = free_p ? cnt_total : cnt_p0;
  logic rel_all_q;  // release without the data-in count (after a flush)

  assign free_valid_o = (free_need_q != '0) && ((din_cnt_q >= free_thresh) || rel_all_q);
  assign free_frame_o = main_op_i.plane[free_p].frame;
  assign free_fire    = free_valid_o && free_ready_i;
  assign free_pend_o  = (free_need_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_need_q <= '0;
    end else if (pg_start_i) begin
      free_need_q <= {main_op_i.two_plane, 1'b1};
    end else if (free_fire) begin
      free_need_q[free_p] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_all_q <= 1'b0;
    end else if (pg_start_i) begin
      rel_all_q <= 1'b0;
    end else if (rel_all_i) begin
      rel_all_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read frame allocation: one grant carries the frame of each plane (plane 0 first; the
  // second is meaningful for a two-plane read only).
  // ---------------------------------------------------------------------------------------
  logic                       alloc_take;
  logic [1:0][FRAME_BITS-1:0] rd_frame_q;

  assign alloc_take   = alloc_req_i && alloc_gnt_i;
  assign alloc_done_o = alloc_take;
  assign rd_frame_o   = rd_frame_q;

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      rd_frame_q <= alloc_frame_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read data out: sectors reported per plane (PEV_DOUT_END of the plane's tag).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned JOB_BITS = idn_cfg_pkg::sector_bits(CFG) + 1;

  logic [1:0][JOB_BITS-1:0] rd_jobs_q;
  logic                     rd_alloc_q;
  logic [1:0]               rd_hit;

  assign rd_hit[0] = evt_dout_end_i && (evt_tag_i == rd_op_i.plane[0].tag);
  assign rd_hit[1] = evt_dout_end_i && rd_op_i.two_plane && !rd_hit[0] &&
                     (evt_tag_i == rd_op_i.plane[1].tag);
  assign rd_all_o = (32'(rd_jobs_q[0]) == 32'(popcount(
      rd_op_i.plane[0].mask
  ))) && (!rd_op_i.two_plane || (32'(rd_jobs_q[1]) == 32'(popcount(
      rd_op_i.plane[1].mask
  ))));
  assign rd_jobs_o = rd_jobs_q;
  assign rd_alloc_o = rd_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_jobs_q  <= '0;
      rd_alloc_q <= 1'b0;
    end else if (alloc_done_o) begin
      rd_jobs_q  <= '0;
      rd_alloc_q <= 1'b1;
    end else begin
      if (rd_clear_i) begin
        rd_alloc_q <= 1'b0;
      end
      for (int unsigned p = 0; p < 2; p++) begin
        if (rd_hit[p]) begin
          rd_jobs_q[p] <= rd_jobs_q[p] + 1'b1;
        end
      end
    end
  end

  // Fields of the operations that frame accounting does not use.
  logic unused_op;
  assign unused_op = ^{main_op_i, rd_op_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_free_valid_held :
  assert property (@(posedge clk_i) (free_valid_o && !free_ready_i) |=> free_valid_o);
  assert_free_frame_stable :
  assert property (@(posedge clk_i) (free_valid_o && !free_ready_i) |=> $stable(free_frame_o));
  assert_grant_only_when_requested :
  assert property (@(posedge clk_i) alloc_gnt_i |-> alloc_req_i);
  assert_din_count_within_program :
  assert property (@(posedge clk_i) evt_din_end_i |-> (din_cnt_q < cnt_total));
`endif

endmodule
