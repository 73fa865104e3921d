// idn_dma_desc_rob: descriptor reorder buffer of the DMA read engine. Each DESC_RD job
// reserves count descriptor entries in job order (alloc_*); R beats of the job's bursts,
// which may return in any order across bursts, are written at their word address
// (wr_*); an entry is complete when its final bus word is written (a descriptor never
// spans two bursts: bursts split on 64-byte multiples). Complete entries are read out in
// order, word by word, into the output register and leave as one dma_rd_rsp_t per
// descriptor, last on the job's final one, resp = worst response of the job so far.
// A burst that timed out marks its descriptors not yet complete (tmo_*, a range of
// entries) complete and timed out: they leave with SLVERR, timeout set and zero data, and
// so does every later descriptor of the job (the time-out is accumulated like resp).
// Storage: idn_ram_2p of DESCS * (64 bytes / bus word) words plus the response code.
// Latency: a descriptor leaves two cycles after its entry is complete (plus one cycle per
// further bus word). Throughput: one descriptor per two cycles (wide bus).
// Handshakes: alloc is valid/ready; the write port is always accepted; the output is
// valid/ready and stable while valid.
module idn_dma_desc_rob #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type dma_rd_rsp_t = logic,
    parameter int unsigned DESCS = 16,
    localparam int unsigned DATA_BITS = CFG.axi_data_bits,
    localparam int unsigned WORDS = DESCS * idn_cfg_pkg::DESC_BYTES * 8 / DATA_BITS,
    localparam int unsigned ABITS = $clog2(WORDS),
    localparam int unsigned DBITS = $clog2(DESCS),
    localparam int unsigned COUNT_BITS = 3,
    localparam int unsigned TAG_BITS = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned SLOT_BITS = idn_cfg_pkg::slot_bits(CFG)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Reservation, one per DESC_RD job
    input  logic                         alloc_valid_i,
    output logic                         alloc_ready_o,
    input  logic        [COUNT_BITS-1:0] alloc_count_i,
    input  logic        [  TAG_BITS-1:0] alloc_tag_i,
    input  logic        [           1:0] alloc_ring_i,
    input  logic        [ SLOT_BITS-1:0] alloc_slot_i,
    output logic        [     ABITS-1:0] alloc_base_o,
    // R beats
    input  logic                         wr_valid_i,
    input  logic        [     ABITS-1:0] wr_addr_i,
    input  logic        [ DATA_BITS-1:0] wr_data_i,
    input  logic        [           1:0] wr_resp_i,
    // A burst that timed out: its descriptors from tmo_first_i to tmo_last_i (mod DESCS)
    input  logic                         tmo_valid_i,
    input  logic        [     DBITS-1:0] tmo_first_i,
    input  logic        [     DBITS-1:0] tmo_last_i,
    // Descriptor responses
    output logic                         rsp_valid_o,
    input  logic                         rsp_ready_i,
    output dma_rd_rsp_t                  rsp_o
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma_desc_rob: invalid configuration");
  end
  if ($bits(dma_rd_rsp_t) <= 1) begin : gen_type_check
    $error("idn_dma_desc_rob: dma_rd_rsp_t must be overridden");
  end
  if (DESCS < (1 << COUNT_BITS) || (DESCS & (DESCS - 1)) != 0) begin : gen_descs_check
    $error("idn_dma_desc_rob: DESCS must be a power of two covering the largest count");
  end

  localparam int unsigned DESC_WORDS = DESC_BYTES * 8 / DATA_BITS;
  localparam int unsigned DESC_SHIFT = $clog2(DESC_WORDS);
  localparam int unsigned WIDX_BITS = (DESC_WORDS <= 2) ? 1 : $clog2(DESC_WORDS);
  localparam int unsigned RAM_WIDTH = 2 + DATA_BITS;

  // A reserved job, in job order, for the tag, ring, slot and the last flag.
  typedef struct packed {
    logic [TAG_BITS-1:0]   tag;
    logic [1:0]            ring;
    logic [SLOT_BITS-1:0]  slot;
    logic [COUNT_BITS-1:0] count;
  } desc_job_t;

  function automatic logic [1:0] worst(input logic [1:0] a, input logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  logic                                           alloc_fire;
  logic                                           job_in_ready;
  logic                                           job_valid;
  desc_job_t                                      job_in;
  desc_job_t                                      job;
  logic      [$clog2(DESCS+1)-1:0]                job_count;
  logic      [          DBITS-1:0]                alloc_q;
  logic      [            DBITS:0]                used_q;
  logic      [            DBITS:0]                free_cnt;
  logic      [          DESCS-1:0]                full_q;
  logic      [          DESCS-1:0]                tmo_q;
  logic      [          DESCS-1:0]                tmo_mark;
  logic      [          DBITS-1:0]                rd_q;
  logic                                           fill;
  logic      [          DBITS-1:0]                fill_desc;
  logic                                           ram_rd_en;
  logic      [          ABITS-1:0]                ram_rd_addr;
  logic      [      RAM_WIDTH-1:0]                ram_rd_data;
  logic                                           start;
  logic                                           issuing_q;
  logic      [      WIDX_BITS-1:0]                issue_word_q;
  logic      [      WIDX_BITS-1:0]                rd_word;
  logic                                           pend_q;
  logic      [      WIDX_BITS-1:0]                pend_word_q;
  logic                                           land_last;
  logic                                           out_valid_q;
  logic      [     DESC_WORDS-1:0][DATA_BITS-1:0] out_data_q;
  logic      [                1:0]                out_resp_q;
  logic                                           out_tmo_q;
  logic      [                1:0]                out_resp;
  logic                                           acc_tmo_q;
  logic                                           rsp_tmo;
  logic      [     COUNT_BITS-1:0]                num_q;
  logic      [                1:0]                acc_q;
  logic                                           rsp_fire;
  logic                                           rsp_last;

  // ---------------------------------------------------------------------------------------
  // Reservation
  // ---------------------------------------------------------------------------------------
  assign free_cnt      = (DBITS + 1)'(DESCS) - used_q;
  assign alloc_ready_o = ((DBITS + 1)'(alloc_count_i) <= free_cnt) && job_in_ready;
  assign alloc_fire    = alloc_valid_i && alloc_ready_o;
  assign alloc_base_o  = ABITS'(alloc_q) << DESC_SHIFT;

  always_comb begin
    job_in.tag   = alloc_tag_i;
    job_in.ring  = alloc_ring_i;
    job_in.slot  = alloc_slot_i;
    job_in.count = alloc_count_i;
  end

  idn_fifo_sync #(
      .T    (desc_job_t),
      .DEPTH(DESCS)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_fire),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(rsp_fire && rsp_last),
      .out_data_o (job),
      .count_o    (job_count)
  );

  // ---------------------------------------------------------------------------------------
  // Storage and read-out: one descriptor at a time, its words on consecutive cycles, into
  // the output register once it is free or draining.
  // ---------------------------------------------------------------------------------------
  assign fill      = wr_valid_i && ((wr_addr_i & ABITS'(DESC_WORDS - 1)) == ABITS'(DESC_WORDS - 1));
  assign fill_desc = DBITS'(wr_addr_i >> DESC_SHIFT);

  // Entries of a timed-out burst: d with (d - first) mod DESCS <= (last - first) mod DESCS.
  always_comb begin
    for (int unsigned d = 0; d < DESCS; d++) begin
      tmo_mark[d] = tmo_valid_i && ((DBITS'(d) - tmo_first_i) <= (tmo_last_i - tmo_first_i));
    end
  end

  idn_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i({wr_resp_i, wr_data_i}),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  assign start       = !issuing_q && !pend_q && full_q[rd_q] && (!out_valid_q || rsp_fire);
  assign ram_rd_en   = start || issuing_q;
  assign rd_word     = start ? '0 : issue_word_q;
  assign ram_rd_addr = (ABITS'(rd_q) << DESC_SHIFT) | ABITS'(rd_word);
  assign land_last   = pend_q && (pend_word_q == WIDX_BITS'(DESC_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      used_q       <= '0;
      full_q       <= '0;
      tmo_q        <= '0;
      rd_q         <= '0;
      issuing_q    <= 1'b0;
      issue_word_q <= '0;
      pend_q       <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (alloc_fire) begin
        alloc_q <= alloc_q + DBITS'(alloc_count_i);
      end
      if (alloc_fire && !land_last) begin
        used_q <= used_q + (DBITS + 1)'(alloc_count_i);
      end else if (alloc_fire && land_last) begin
        used_q <= used_q + (DBITS + 1)'(alloc_count_i) - 1'b1;
      end else if (land_last) begin
        used_q <= used_q - 1'b1;
      end
      for (int unsigned d = 0; d < DESCS; d++) begin
        if ((fill && (fill_desc == DBITS'(d))) || tmo_mark[d]) begin
          full_q[d] <= 1'b1;
        end else if (land_last && (rd_q == DBITS'(d))) begin
          full_q[d] <= 1'b0;
        end
        if (tmo_mark[d]) begin
          tmo_q[d] <= 1'b1;
        end else if (land_last && (rd_q == DBITS'(d))) begin
          tmo_q[d] <= 1'b0;
        end
      end
      if (land_last) begin
        rd_q <= rd_q + 1'b1;
      end
      if (start && (DESC_WORDS > 1)) begin
        issuing_q    <= 1'b1;
        issue_word_q <= WIDX_BITS'(1);
      end else if (issuing_q) begin
        if (issue_word_q == WIDX_BITS'(DESC_WORDS - 1)) begin
          issuing_q <= 1'b0;
        end
        issue_word_q <= issue_word_q + 1'b1;
      end
      pend_q <= ram_rd_en;
      if (land_last) begin
        out_valid_q <= 1'b1;
      end else if (rsp_fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Output register: words land one cycle after their read.
  always_ff @(posedge clk_i) begin
    if (ram_rd_en) begin
      pend_word_q <= rd_word;
    end
    if (pend_q) begin
      out_data_q[pend_word_q] <= ram_rd_data[DATA_BITS-1:0];
      if (pend_word_q == '0) begin
        out_resp_q <= ram_rd_data[DATA_BITS+:2];
        out_tmo_q  <= tmo_q[rd_q];
      end else begin
        out_resp_q <= worst(out_resp_q, ram_rd_data[DATA_BITS+:2]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Responses: position in the job and the job's worst response so far.
  // ---------------------------------------------------------------------------------------
  assign rsp_valid_o = out_valid_q;
  assign rsp_fire    = out_valid_q && rsp_ready_i;
  assign rsp_last    = (num_q == job.count - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_q     <= '0;
      acc_q     <= AXI_RESP_OKAY;
      acc_tmo_q <= 1'b0;
    end else if (rsp_fire) begin
      if (rsp_last) begin
        num_q     <= '0;
        acc_q     <= AXI_RESP_OKAY;
        acc_tmo_q <= 1'b0;
      end else begin
        num_q     <= num_q + 1'b1;
        acc_q     <= worst(acc_q, out_resp);
        acc_tmo_q <= rsp_tmo;
      end
    end
  end

  // A timed-out descriptor's words were never all written: its data and the codes of its
  // words are not delivered.
  assign rsp_tmo  = acc_tmo_q || out_tmo_q;
  assign out_resp = out_tmo_q ? AXI_RESP_SLVERR : out_resp_q;

  always_comb begin
    rsp_o         = '0;
    rsp_o.kind    = DMA_DESC_RD;
    rsp_o.tag     = job.tag;
    rsp_o.ring    = job.ring;
    rsp_o.slot    = job.slot;
    rsp_o.resp    = worst(acc_q, out_resp);
    rsp_o.timeout = rsp_tmo;
    rsp_o.last    = rsp_last;
    rsp_o.data    = out_tmo_q ? '0 : out_data_q;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_alloc_count_not_zero :
  assert property (@(posedge clk_i) alloc_valid_i |-> (alloc_count_i != '0));
  assert_alloc_valid_held_until_ready :
  assert property (@(posedge clk_i) (alloc_valid_i && !alloc_ready_o) |=> alloc_valid_i);
  assert_entry_written_once :
  assert property (@(posedge clk_i) fill |-> !full_q[fill_desc]);
  assert_timed_out_entries_not_complete :
  assert property (@(posedge clk_i) (tmo_mark & full_q) == '0);
  assert_timed_out_entries_not_filled_now :
  assert property (@(posedge clk_i) fill |-> !tmo_mark[fill_desc]);
  assert_entries_within_size :
  assert property (@(posedge clk_i) 32'(used_q) <= DESCS);
  // Every reserved job holds entries, except the one whose last descriptor waits in the
  // output register.
  assert_jobs_within_reserved_entries :
  assert property (@(posedge clk_i) 32'(job_count) <= 32'(used_q) + 32'(out_valid_q));
  assert_descriptor_has_job :
  assert property (@(posedge clk_i) out_valid_q |-> job_valid);
  assert_output_register_free_on_land :
  assert property (@(posedge clk_i) land_last |-> !out_valid_q);
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
`endif

endmodule
