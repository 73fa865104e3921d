// idn_fe_evtsrc: the events into the tag table's source queues, one source each: the
// control events (EVT_INIT of the control unit and EVT_ISSUED of the program issue unit,
// merged round-robin into the control source; a program's EVT_ISSUED follows its EVT_INIT,
// which had entered that queue before the program was parked), codec results, program
// data responses (DMA read responses other than descriptor fetches), read data responses,
// and NAND completions, with the commands dropped at the scheduler-queue output ahead of
// the scheduler's completions (an NST_ABORTED event, like a command the scheduler dropped
// from a die queue). Descriptor responses and completion-write responses are always
// accepted here (their units take them in every cycle).
// Latency: none (the source queues are in the tag table). Handshakes: valid/ready.
module idn_fe_evtsrc #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   fe_evt_t     = logic,
    parameter  type                   dma_rd_rsp_t = logic,
    parameter  type                   dma_wr_rsp_t = logic,
    parameter  type                   nand_done_t  = logic,
    parameter  type                   codec_rsp_t  = logic,
    localparam int unsigned           NSRC         = idn_fe_pkg::NUM_SRC,
    localparam int unsigned           TAG_W        = idn_cfg_pkg::tag_bits(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    // Control events
    input logic init_evt_valid_i,
    output logic init_evt_ready_o,
    input fe_evt_t init_evt_i,
    input logic issued_evt_valid_i,
    output logic issued_evt_ready_o,
    input fe_evt_t issued_evt_i,
    // Codec results
    input logic codec_rsp_valid_i,
    output logic codec_rsp_ready_o,
    input codec_rsp_t codec_rsp_i,
    // DMA read responses (descriptor fetches among them: always accepted)
    input logic dma_rd_rsp_valid_i,
    output logic dma_rd_rsp_ready_o,
    input dma_rd_rsp_t dma_rd_rsp_i,
    input logic rd_rsp_is_desc_i,
    // DMA write responses of read data
    input logic dma_wr_rsp_valid_i,
    output logic dma_wr_rsp_ready_o,
    input dma_wr_rsp_t dma_wr_rsp_i,
    // DMA completion-write responses (always accepted)
    output logic dma_cpl_rsp_ready_o,
    // NAND completions and commands dropped at the scheduler-queue output
    input logic nand_done_valid_i,
    output logic nand_done_ready_o,
    input nand_done_t nand_done_i,
    input logic sq_drop_i,
    output logic sq_drop_ready_o,
    input logic [TAG_W-1:0] sq_drop_tag_i,
    // Source queues of the tag table
    output logic [NSRC-1:0] src_valid_o,
    input logic [NSRC-1:0] src_ready_i,
    output fe_evt_t src_evt_o[NSRC]
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_evtsrc: invalid configuration");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_evtsrc: fe_evt_t not overridden");
  end
  if ($bits(nand_done_t) <= 1) begin : gen_done_check
    $error("idn_fe_evtsrc: nand_done_t not overridden");
  end
  if ($bits(codec_rsp_t) <= 1) begin : gen_rsp_check
    $error("idn_fe_evtsrc: codec_rsp_t not overridden");
  end

  logic    ctrl_evt_valid;
  logic    ctrl_evt_ready;
  fe_evt_t ctrl_evt;
  fe_evt_t src_evt [NSRC];
  logic [NSRC-1:0] src_valid;
  logic [NSRC-1:0] src_ready;
  logic sq_drop;
  logic [TAG_W-1:0] sq_drop_tag;
  logic rd_rsp_is_desc;
  logic init_evt_valid;
  logic init_evt_ready;
  fe_evt_t init_evt;
  logic issued_evt_valid;
  logic issued_evt_ready;
  fe_evt_t issued_evt;

  assign init_evt_valid     = init_evt_valid_i;
  assign init_evt           = init_evt_i;
  assign init_evt_ready_o   = init_evt_ready;
  assign issued_evt_valid   = issued_evt_valid_i;
  assign issued_evt         = issued_evt_i;
  assign issued_evt_ready_o = issued_evt_ready;
  assign sq_drop            = sq_drop_i;
  assign sq_drop_tag        = sq_drop_tag_i;
  assign rd_rsp_is_desc     = rd_rsp_is_desc_i;
  assign src_valid_o        = src_valid;
  assign src_ready          = src_ready_i;
  assign src_evt_o          = src_evt;
  assign sq_drop_ready_o    = src_ready[SRC_DONE];

  // Control events into the tag table: EVT_INIT of the control unit and EVT_ISSUED of
  // the program issue unit share the control source queue. A program's EVT_ISSUED follows
  // its EVT_INIT, which had entered that queue before the program was parked.
  logic    [1:0] cev_valid;
  logic    [1:0] cev_ready;
  fe_evt_t       cev       [2];
  logic          cev_idx;

  assign cev_valid        = {issued_evt_valid, init_evt_valid};
  assign cev[0]           = init_evt;
  assign cev[1]           = issued_evt;
  assign init_evt_ready   = cev_ready[0];
  assign issued_evt_ready = cev_ready[1];

  idn_stream_arb #(
      .T(fe_evt_t),
      .N(2)
  ) u_cev_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cev_valid),
      .in_ready_o (cev_ready),
      .in_data_i  (cev),
      .out_valid_o(ctrl_evt_valid),
      .out_ready_i(ctrl_evt_ready),
      .out_data_o (ctrl_evt),
      .out_idx_o  (cev_idx)
  );

  // ---------------------------------------------------------------------------------------
  // Events into the tag table, one source queue each
  // ---------------------------------------------------------------------------------------

  always_comb begin : proc_src_evt
    for (int unsigned s = 0; s < NSRC; s++) begin
      src_evt[s] = '0;
    end
    src_evt[SRC_CTRL]            = ctrl_evt;
    src_evt[SRC_CODEC].kind      = EVT_CODEC;
    src_evt[SRC_CODEC].tag       = codec_rsp_i.tag;
    src_evt[SRC_CODEC].slot      = codec_rsp_i.slot;
    src_evt[SRC_CODEC].mode      = codec_rsp_i.mode;
    src_evt[SRC_CODEC].code      = 3'(codec_rsp_i.status);
    src_evt[SRC_CODEC].corrected = codec_rsp_i.corrected;
    src_evt[SRC_H2B].kind        = EVT_H2B;
    src_evt[SRC_H2B].tag         = dma_rd_rsp_i.tag;
    src_evt[SRC_H2B].slot        = dma_rd_rsp_i.slot;
    src_evt[SRC_H2B].resp        = dma_rd_rsp_i.resp;
    src_evt[SRC_H2B].timeout     = dma_rd_rsp_i.timeout;
    src_evt[SRC_B2H].kind        = EVT_B2H;
    src_evt[SRC_B2H].tag         = dma_wr_rsp_i.tag;
    src_evt[SRC_B2H].slot        = dma_wr_rsp_i.slot;
    src_evt[SRC_B2H].resp        = dma_wr_rsp_i.resp;
    src_evt[SRC_B2H].timeout     = dma_wr_rsp_i.timeout;
    src_evt[SRC_B2H].buf_ecc     = dma_wr_rsp_i.buf_ecc;
    // A command dropped at the scheduler-queue output ends like a command the scheduler
    // dropped from a die queue: an NST_ABORTED completion with no sector results.
    src_evt[SRC_DONE].kind       = EVT_DONE;
    if (sq_drop) begin
      src_evt[SRC_DONE].tag  = sq_drop_tag;
      src_evt[SRC_DONE].code = 3'(NST_ABORTED);
    end else begin
      src_evt[SRC_DONE].tag         = nand_done_i.tag;
      src_evt[SRC_DONE].code        = 3'(nand_done_i.status);
      src_evt[SRC_DONE].count       = nand_done_i.sec_jobs;
      src_evt[SRC_DONE].frame       = nand_done_i.frame;
      src_evt[SRC_DONE].frame_valid = nand_done_i.frame_valid;
      src_evt[SRC_DONE].plane_fail  = nand_done_i.plane_fail;
      src_evt[SRC_DONE].late        = nand_done_i.abort_late;
      src_evt[SRC_DONE].read_sent   = nand_done_i.read_sent;
    end
  end

  assign src_valid[SRC_CTRL]  = ctrl_evt_valid;
  assign src_valid[SRC_CODEC] = codec_rsp_valid_i;
  assign src_valid[SRC_H2B]   = dma_rd_rsp_valid_i && !rd_rsp_is_desc;
  assign src_valid[SRC_B2H]   = dma_wr_rsp_valid_i;
  assign src_valid[SRC_DONE]  = nand_done_valid_i || sq_drop;

  assign ctrl_evt_ready       = src_ready[SRC_CTRL];
  assign codec_rsp_ready_o    = src_ready[SRC_CODEC];
  assign dma_rd_rsp_ready_o   = rd_rsp_is_desc || src_ready[SRC_H2B];
  assign dma_wr_rsp_ready_o   = src_ready[SRC_B2H];
  assign dma_cpl_rsp_ready_o  = 1'b1;
  assign nand_done_ready_o    = src_ready[SRC_DONE] && !sq_drop;

  // Fields the events do not carry: the descriptor data and kinds of the DMA responses
  // (the fetch unit takes descriptor responses), the NAND completion's die, operation,
  // status byte and retry entry (the tag table holds die and operation), and the codec
  // result's sector (the low part of the slot).
  logic unused_inputs;
  assign unused_inputs = ^{dma_rd_rsp_i, dma_wr_rsp_i, nand_done_i, codec_rsp_i.sector};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_cev_merge_from_valid_source :
  assert property (@(posedge clk_i) ctrl_evt_valid |-> cev_valid[cev_idx]);
  assert_drop_and_done_not_both_taken :
  assert property (@(posedge clk_i) sq_drop |-> !(nand_done_valid_i && nand_done_ready_o));
`endif

endmodule
