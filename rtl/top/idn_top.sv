// idn_top: Idaho-NFC, the NAND flash back end. Host side: AXI4 master and APB4 register
// slave in the host clock domain (hclk_i, 500 MHz), completion and error interrupts.
// Flash side: one digital NAND PHY interface per channel in the core clock domain
// (clk_i, 400 MHz). All units run in the core domain; the AXI and APB bridges, the
// interrupt synchronizers, the reset synchronizers and the R/B synchronizers (inside the
// PHY adapters) are the only crossings.
// Data flow: front end fetches descriptors through the DMA master, schedules NAND
// operations through the die scheduler to the channel sequencers and PHY adapters; sector
// data moves through the buffer manager; the codec encodes programs and decodes, corrects
// and checks reads in the buffer; the DMA master copies sectors to and from host memory.
// See doc/architecture.rst and doc/interfaces.rst.
`include "idn_typedef.svh"

module idn_top #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   axi_req_t = logic,
    parameter type                   axi_rsp_t = logic,
    parameter type                   apb_req_t = logic,
    parameter type                   apb_rsp_t = logic,
    parameter type                   phy_tx_t  = logic,
    parameter type                   phy_rx_t  = logic
) (
    // Core clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Host clock and reset
    input  logic                                hclk_i,
    input  logic                                hrst_ni,
    // AXI4 master (host domain)
    output axi_req_t                            axi_req_o,
    input  axi_rsp_t                            axi_rsp_i,
    // APB4 slave (host domain)
    input  apb_req_t                            apb_req_i,
    output apb_rsp_t                            apb_rsp_o,
    // Interrupts (host domain)
    output logic                                irq_cpl_o,
    output logic                                irq_err_o,
    // NAND PHY interface per channel (core domain; R/B asynchronous)
    output logic     [    CFG.num_channels-1:0] phy_tx_valid_o,
    output phy_tx_t                             phy_tx_o       [CFG.num_channels],
    input  logic     [    CFG.num_channels-1:0] phy_tx_credit_i,
    input  phy_rx_t                             phy_rx_i       [CFG.num_channels],
    input  logic     [CFG.dies_per_channel-1:0] phy_rb_n_i     [CFG.num_channels]
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned NUM_LANES = CFG.codec_lanes;
  localparam int unsigned BUF_PORTS = NUM_CH + NUM_LANES + 3;
  localparam int unsigned PORT_CORR = NUM_CH + NUM_LANES;
  localparam int unsigned PORT_DMA_WR = NUM_CH + NUM_LANES + 1;
  localparam int unsigned PORT_DMA_RD = NUM_CH + NUM_LANES + 2;
  localparam int unsigned ALLOC_PORTS = NUM_CH + 1;
  localparam int unsigned ALLOC_FE = 0;
  localparam int unsigned FRAME_BITS = frame_bits(CFG);
  localparam int unsigned DIE_BITS = die_bits(CFG);
  localparam int unsigned NUM_DIES = num_dies(CFG);
  localparam int unsigned COUNT_BITS = $clog2(num_frames(CFG) + 1);
  localparam int unsigned BUF_BANKS = CFG.buf_banks;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_top: invalid configuration");
  end
  if ($bits(
          axi_req_t
      ) <= 1 || $bits(
          axi_rsp_t
      ) <= 1 || $bits(
          apb_req_t
      ) <= 1 || $bits(
          apb_rsp_t
      ) <= 1 || $bits(
          phy_tx_t
      ) <= 1 || $bits(
          phy_rx_t
      ) <= 1) begin : gen_type_check
    $error("idn_top: every type parameter must be overridden");
  end

  // Internal struct types, built from the configuration.
  `IDN_TYPEDEF_AXI_CH(CFG)
  `IDN_TYPEDEF_BUF(CFG)
  `IDN_TYPEDEF_NAND(CFG)
  `IDN_TYPEDEF_PHY_OP(CFG)
  `IDN_TYPEDEF_CODEC(CFG)
  `IDN_TYPEDEF_DMA(CFG)

  // ---------------------------------------------------------------------------------------
  // Resets: either reset asserts both domains asynchronously; each domain is released
  // synchronously to its own clock once both resets are released.
  // ---------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_host_n;

  idn_rst_sync u_rst_sync_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_peer_ni(hrst_ni),
      .rst_no     (rst_core_n)
  );

  idn_rst_sync u_rst_sync_host (
      .clk_i      (hclk_i),
      .rst_ni     (hrst_ni),
      .rst_peer_ni(rst_ni),
      .rst_no     (rst_host_n)
  );

  // ---------------------------------------------------------------------------------------
  // Registers: APB bridge into the core domain, register file, interrupt synchronizers.
  // ---------------------------------------------------------------------------------------
  apb_req_t       apb_core_req;
  apb_rsp_t       apb_core_rsp;
  idn_regs_t      regs;
  idn_reg_cmd_t   reg_cmd;
  idn_fe_status_t fe_status;
  idn_fe_status_t rf_status;
  logic           dma_axi_timeout;
  logic           irq_cpl_core;
  logic           irq_err_core;

  idn_apb_cdc #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_cdc (
      .s_clk_i (hclk_i),
      .s_rst_ni(rst_host_n),
      .s_req_i (apb_req_i),
      .s_rsp_o (apb_rsp_o),
      .m_clk_i (clk_i),
      .m_rst_ni(rst_core_n),
      .m_req_o (apb_core_req),
      .m_rsp_i (apb_core_rsp)
  );

  // Fault reports into the register file. Channel resets come from the channel sequencers
  // (chan_rst_o, one per channel); the failed descriptor and completion slot from the front
  // end (below).
  logic [CFG.num_channels-1:0] chan_rst;
  logic                        desc_err_valid;
  logic [                 1:0] desc_err_ring;
  logic [   RING_IDX_BITS-1:0] desc_err_index;
  logic                        cpl_err_valid;
  logic [   RING_IDX_BITS-1:0] cpl_err_slot;
  // Corrected (single-bit) and uncorrectable (double-bit) buffer errors, one pulse bit per
  // bank from idn_bufmgr's ecc_corr_o and ecc_err_o.
  logic [       BUF_BANKS-1:0] bank_ecc_corr;
  logic [       BUF_BANKS-1:0] bank_ecc_err;
  // Dies offline (level, from the sequencers) and the register file's pulses that bring
  // one back, bit c * dies_per_channel + d for die d of channel c; aborts that matched no
  // tag (idn_frontend.abort_miss_o, below).
  logic [   num_dies(CFG)-1:0] die_offline;
  logic [   num_dies(CFG)-1:0] die_online;
  logic                        fe_abort_miss;
  // Reads issued again after a channel reset cut them, a pulse per channel.
  logic [          NUM_CH-1:0] fe_reissue;
  // Late aborts, corrected command-memory words and dropped descriptors of the front end
  // (idn_frontend.abort_late_o, ctrl_ecc_fix_o, desc_drop_o), counted by the register file.
  logic                        fe_abort_late;
  logic                        fe_ctrl_ecc_fix;
  logic [                 7:0] fe_desc_drop;
  // Per global die: a program accepted by the front end, not yet sent to the die scheduler.
  logic [   num_dies(CFG)-1:0] fe_prog_pend;
  // Codec pairing errors (idn_codec.pair_err_o: a decode or discard job did not pair with
  // its sector's records) and PHY adapter flushes ended by their time-out (flush_timeout_o
  // per adapter), pulses.
  logic                        codec_pair_err;
  logic [          NUM_CH-1:0] phy_flush_timeout;
  // Dies whose R/B disagreed with their status register (a pulse per global die, from the
  // sequencers' rb_fault_o) and the DMA's AXI ready and ID waits past TIMEOUT_AXI
  // (idn_dma.axi_stall_o, AXI_STALL bit order).
  logic [   num_dies(CFG)-1:0] seq_rb_fault;
  logic [  AXI_STALL_BITS-1:0] dma_axi_stall;

  // A DMA transaction past its time-out is an error cause beside the front end's.
  always_comb begin
    rf_status                          = fe_status;
    rf_status.err_set[ERR_AXI_TIMEOUT] = fe_status.err_set[ERR_AXI_TIMEOUT] || dma_axi_timeout;
  end

  idn_regfile #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .apb_req_i       (apb_core_req),
      .apb_rsp_o       (apb_core_rsp),
      .regs_o          (regs),
      .reg_cmd_o       (reg_cmd),
      .fe_status_i     (rf_status),
      .chan_rst_i      (chan_rst),
      .desc_err_valid_i(desc_err_valid),
      .desc_err_ring_i (desc_err_ring),
      .desc_err_index_i(desc_err_index),
      .cpl_err_valid_i (cpl_err_valid),
      .cpl_err_slot_i  (cpl_err_slot),
      .buf_ecc_corr_i  (bank_ecc_corr),
      .buf_ecc_err_i   (bank_ecc_err),
      .die_offline_i   (die_offline),
      .die_online_o    (die_online),
      .abort_miss_i    (fe_abort_miss),
      .codec_pair_err_i(codec_pair_err),
      .flush_timeout_i (phy_flush_timeout),
      .abort_late_i    (fe_abort_late),
      .ctrl_ecc_fix_i  (fe_ctrl_ecc_fix),
      .desc_drop_i     (fe_desc_drop),
      .reissue_i       (fe_reissue),
      .axi_timeout_i   (dma_axi_timeout),
      .rb_fault_i      (seq_rb_fault),
      .axi_stall_i     (dma_axi_stall),
      .irq_cpl_o       (irq_cpl_core),
      .irq_err_o       (irq_err_core)
  );

  // Interrupts are levels: registered in the core domain (the register file forms them
  // from status and enable bits, which may glitch), then a two-flop synchronizer per line
  // into the host domain.
  logic irq_cpl_q;
  logic irq_err_q;

  always_ff @(posedge clk_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      irq_cpl_q <= 1'b0;
      irq_err_q <= 1'b0;
    end else begin
      irq_cpl_q <= irq_cpl_core;
      irq_err_q <= irq_err_core;
    end
  end

  idn_sync #(
      .WIDTH(2)
  ) u_irq_sync (
      .clk_i (hclk_i),
      .rst_ni(rst_host_n),
      .d_i   ({irq_err_q, irq_cpl_q}),
      .q_o   ({irq_err_o, irq_cpl_o})
  );

  // ---------------------------------------------------------------------------------------
  // Buffer manager ports
  // ---------------------------------------------------------------------------------------
  logic                                      buf_req_valid  [  BUF_PORTS];
  logic                                      buf_req_ready  [  BUF_PORTS];
  buf_req_t                                  buf_req        [  BUF_PORTS];
  logic                                      buf_rsp_valid  [  BUF_PORTS];
  buf_rsp_t                                  buf_rsp        [  BUF_PORTS];
  // Frame requests (one or two frames, granted whole) and grants; the front end's program
  // frame names its die, taken only while the die has program credit
  logic                                      alloc_req      [ALLOC_PORTS];
  logic                                      alloc_two_plane[ALLOC_PORTS];
  logic     [  DIE_BITS-1:0]                 alloc_die;
  logic     [  NUM_DIES-1:0]                 prog_credit;
  logic     [           1:0][FRAME_BITS-1:0] alloc_frame;
  logic                                      alloc_gnt      [ALLOC_PORTS];
  // A one-plane read of the channel is in flight (die scheduler; not used here: frame
  // requests carry their frame count)
  logic                                      chan_rd_one    [     NUM_CH];
  logic                                      free_valid     [ALLOC_PORTS];
  logic                                      free_ready     [ALLOC_PORTS];
  logic     [FRAME_BITS-1:0]                 free_frame     [ALLOC_PORTS];
  logic     [COUNT_BITS-1:0]                 free_frames;
  logic     [COUNT_BITS-1:0]                 prog_frames;
  // Buffer ECC events (a corrected word, a double-bit error), one bit per bank

  idn_bufmgr #(
      .CFG      (CFG),
      .NUM_PORTS(BUF_PORTS),
      .NUM_ALLOC(ALLOC_PORTS),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_bufmgr (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .req_valid_i  (buf_req_valid),
      .req_ready_o  (buf_req_ready),
      .req_i        (buf_req),
      .rsp_valid_o  (buf_rsp_valid),
      .rsp_o        (buf_rsp),
      .alloc_req_i  (alloc_req),
      .alloc_two_i  (alloc_two_plane),
      .alloc_die_i  (alloc_die),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_frame_o(alloc_frame),
      .free_valid_i (free_valid),
      .free_ready_o (free_ready),
      .free_frame_i (free_frame),
      .prog_credit_o(prog_credit),
      .free_frames_o(free_frames),
      .prog_frames_o(prog_frames),
      .ecc_corr_o   (bank_ecc_corr),
      .ecc_err_o    (bank_ecc_err)
  );

  // The front end asks for one program frame at a time.
  assign alloc_two_plane[ALLOC_FE] = 1'b0;

  // The buffer writer of the DMA master issues writes only: its read data is unused.
  logic unused_dma_wr_rsp;
  logic unused_chan_rd_one;

  assign unused_dma_wr_rsp = buf_rsp_valid[PORT_DMA_WR] ^ (^buf_rsp[PORT_DMA_WR]) ^
                             (^free_frames) ^ (^prog_frames);

  always_comb begin
    unused_chan_rd_one = 1'b0;
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      unused_chan_rd_one = unused_chan_rd_one ^ chan_rd_one[c];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------------------
  logic                            dma_rd_req_valid;
  logic                            dma_rd_req_ready;
  dma_rd_req_t                     dma_rd_req;
  logic                            dma_rd_rsp_valid;
  logic                            dma_rd_rsp_ready;
  dma_rd_rsp_t                     dma_rd_rsp;
  logic                            dma_wr_req_valid;
  logic                            dma_wr_req_ready;
  dma_wr_req_t                     dma_wr_req;
  logic                            dma_wr_rsp_valid;
  logic                            dma_wr_rsp_ready;
  dma_wr_rsp_t                     dma_wr_rsp;
  logic                            dma_cpl_rsp_valid;
  logic                            dma_cpl_rsp_ready;
  dma_wr_rsp_t                     dma_cpl_rsp;
  logic                            sched_cmd_valid;
  logic                            sched_cmd_ready;
  sched_cmd_t                      sched_cmd;
  logic                            sched_abort_valid;
  logic                            sched_abort_ready;
  logic        [tag_bits(CFG)-1:0] sched_abort_tag;
  logic                            nand_done_valid;
  logic                            nand_done_ready;
  nand_done_t                      nand_done;
  logic                            enc_job_valid;
  logic                            enc_job_ready;
  codec_job_t                      enc_job;
  logic                            codec_rsp_valid;
  logic                            codec_rsp_ready;
  codec_rsp_t                      codec_rsp;
  logic                            fe_cpl_frozen;
  logic        [RING_IDX_BITS-1:0] fe_cpl_err_slot;
  logic                            fe_desc_err_valid;
  logic        [              1:0] fe_desc_err_ring;
  logic        [RING_IDX_BITS-1:0] fe_desc_err_index;

  idn_frontend #(
      .CFG         (CFG),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .sched_cmd_t (sched_cmd_t),
      .nand_done_t (nand_done_t),
      .codec_job_t (codec_job_t),
      .codec_rsp_t (codec_rsp_t)
  ) u_frontend (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .regs_i             (regs),
      .reg_cmd_i          (reg_cmd),
      .status_o           (fe_status),
      .dma_rd_req_valid_o (dma_rd_req_valid),
      .dma_rd_req_ready_i (dma_rd_req_ready),
      .dma_rd_req_o       (dma_rd_req),
      .dma_rd_rsp_valid_i (dma_rd_rsp_valid),
      .dma_rd_rsp_ready_o (dma_rd_rsp_ready),
      .dma_rd_rsp_i       (dma_rd_rsp),
      .dma_wr_req_valid_o (dma_wr_req_valid),
      .dma_wr_req_ready_i (dma_wr_req_ready),
      .dma_wr_req_o       (dma_wr_req),
      .dma_wr_rsp_valid_i (dma_wr_rsp_valid),
      .dma_wr_rsp_ready_o (dma_wr_rsp_ready),
      .dma_wr_rsp_i       (dma_wr_rsp),
      .dma_cpl_rsp_valid_i(dma_cpl_rsp_valid),
      .dma_cpl_rsp_ready_o(dma_cpl_rsp_ready),
      .dma_cpl_rsp_i      (dma_cpl_rsp),
      .sched_cmd_valid_o  (sched_cmd_valid),
      .sched_cmd_ready_i  (sched_cmd_ready),
      .sched_cmd_o        (sched_cmd),
      .sched_abort_valid_o(sched_abort_valid),
      .sched_abort_ready_i(sched_abort_ready),
      .sched_abort_tag_o  (sched_abort_tag),
      .nand_done_valid_i  (nand_done_valid),
      .nand_done_ready_o  (nand_done_ready),
      .nand_done_i        (nand_done),
      .enc_job_valid_o    (enc_job_valid),
      .enc_job_ready_i    (enc_job_ready),
      .enc_job_o          (enc_job),
      .codec_rsp_valid_i  (codec_rsp_valid),
      .codec_rsp_ready_o  (codec_rsp_ready),
      .codec_rsp_i        (codec_rsp),
      .alloc_req_o        (alloc_req[ALLOC_FE]),
      .alloc_die_o        (alloc_die),
      .prog_credit_i      (prog_credit),
      .alloc_gnt_i        (alloc_gnt[ALLOC_FE]),
      .alloc_frame_i      (alloc_frame[0]),
      .free_valid_o       (free_valid[ALLOC_FE]),
      .free_ready_i       (free_ready[ALLOC_FE]),
      .free_frame_o       (free_frame[ALLOC_FE]),
      .abort_miss_o       (fe_abort_miss),
      .reissue_o          (fe_reissue),
      .cpl_frozen_o       (fe_cpl_frozen),
      .cpl_err_slot_o     (fe_cpl_err_slot),
      .desc_err_valid_o   (fe_desc_err_valid),
      .desc_err_ring_o    (fe_desc_err_ring),
      .desc_err_index_o   (fe_desc_err_index),
      .abort_late_o       (fe_abort_late),
      .ctrl_ecc_fix_o     (fe_ctrl_ecc_fix),
      .desc_drop_o        (fe_desc_drop),
      .prog_pend_o        (fe_prog_pend)
  );

  // The failed descriptor (ring, index) and the frozen completion slot of the front end go
  // to the register file; both are held while valid, so the register file latches a stable
  // value.
  assign desc_err_valid = fe_desc_err_valid;
  assign desc_err_ring  = fe_desc_err_ring;
  assign desc_err_index = fe_desc_err_index;
  assign cpl_err_valid  = fe_cpl_frozen;
  assign cpl_err_slot   = fe_cpl_err_slot;

  // ---------------------------------------------------------------------------------------
  // AXI DMA master and the AXI bridge into the host domain
  // ---------------------------------------------------------------------------------------
  axi_req_t                                      axi_core_req;
  axi_rsp_t                                      axi_core_rsp;
  // From the bridge to the DMA, core domain: host-side ready waits past the time-out, and
  // host-side AR, AW and last-W handshake counts (Gray)
  logic     [        idn_enc_pkg::AXI_STALL_W:0] cdc_stall;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_ar_acc;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_aw_acc;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_w_acc;

  idn_dma #(
      .CFG         (CFG),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .buf_req_t   (buf_req_t),
      .buf_rsp_t   (buf_rsp_t)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .regs_i          (regs),
      .axi_timeout_o   (dma_axi_timeout),
      .axi_stall_o     (dma_axi_stall),
      .cdc_stall_i     (cdc_stall),
      .cdc_ar_acc_i    (cdc_ar_acc),
      .cdc_aw_acc_i    (cdc_aw_acc),
      .cdc_w_acc_i     (cdc_w_acc),
      .rd_req_valid_i  (dma_rd_req_valid),
      .rd_req_ready_o  (dma_rd_req_ready),
      .rd_req_i        (dma_rd_req),
      .rd_rsp_valid_o  (dma_rd_rsp_valid),
      .rd_rsp_ready_i  (dma_rd_rsp_ready),
      .rd_rsp_o        (dma_rd_rsp),
      .wr_req_valid_i  (dma_wr_req_valid),
      .wr_req_ready_o  (dma_wr_req_ready),
      .wr_req_i        (dma_wr_req),
      .wr_rsp_valid_o  (dma_wr_rsp_valid),
      .wr_rsp_ready_i  (dma_wr_rsp_ready),
      .wr_rsp_o        (dma_wr_rsp),
      .cpl_rsp_valid_o (dma_cpl_rsp_valid),
      .cpl_rsp_ready_i (dma_cpl_rsp_ready),
      .cpl_rsp_o       (dma_cpl_rsp),
      .bufw_req_valid_o(buf_req_valid[PORT_DMA_WR]),
      .bufw_req_ready_i(buf_req_ready[PORT_DMA_WR]),
      .bufw_req_o      (buf_req[PORT_DMA_WR]),
      .bufr_req_valid_o(buf_req_valid[PORT_DMA_RD]),
      .bufr_req_ready_i(buf_req_ready[PORT_DMA_RD]),
      .bufr_req_o      (buf_req[PORT_DMA_RD]),
      .bufr_rsp_valid_i(buf_rsp_valid[PORT_DMA_RD]),
      .bufr_rsp_i      (buf_rsp[PORT_DMA_RD]),
      .axi_req_o       (axi_core_req),
      .axi_rsp_i       (axi_core_rsp)
  );

  idn_axi_cdc #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .axi_ax_t (axi_ax_t),
      .axi_w_t  (axi_w_t),
      .axi_b_t  (axi_b_t),
      .axi_r_t  (axi_r_t)
  ) u_axi_cdc (
      .s_clk_i        (clk_i),
      .s_rst_ni       (rst_core_n),
      .s_req_i        (axi_core_req),
      .s_rsp_o        (axi_core_rsp),
      .s_timeout_axi_i(regs.timeout_axi),
      .s_stall_o      (cdc_stall),
      .s_ar_acc_o     (cdc_ar_acc),
      .s_aw_acc_o     (cdc_aw_acc),
      .s_w_acc_o      (cdc_w_acc),
      .m_clk_i        (hclk_i),
      .m_rst_ni       (rst_host_n),
      .m_req_o        (axi_req_o),
      .m_rsp_i        (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // Die scheduler
  // ---------------------------------------------------------------------------------------
  logic       [NUM_CH-1:0] op_valid;
  logic       [NUM_CH-1:0] op_ready;
  nand_op_t                op             [NUM_CH];
  logic       [NUM_CH-1:0] seq_done_valid;
  logic       [NUM_CH-1:0] seq_done_ready;
  nand_done_t              seq_done       [NUM_CH];
  // Program-pending hint per die of each channel, to the sequencers
  typedef logic [CFG.dies_per_channel-1:0] ch_dies_t;
  ch_dies_t chan_prog_pend[NUM_CH];

  idn_die_sched #(
      .CFG        (CFG),
      .sched_cmd_t(sched_cmd_t),
      .nand_op_t  (nand_op_t),
      .nand_done_t(nand_done_t)
  ) u_die_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .regs_i          (regs),
      .cmd_valid_i     (sched_cmd_valid),
      .cmd_ready_o     (sched_cmd_ready),
      .cmd_i           (sched_cmd),
      .abort_valid_i   (sched_abort_valid),
      .abort_ready_o   (sched_abort_ready),
      .abort_tag_i     (sched_abort_tag),
      .op_valid_o      (op_valid),
      .op_ready_i      (op_ready),
      .op_o            (op),
      .seq_done_valid_i(seq_done_valid),
      .seq_done_ready_o(seq_done_ready),
      .seq_done_i      (seq_done),
      .done_valid_o    (nand_done_valid),
      .done_ready_i    (nand_done_ready),
      .done_o          (nand_done),
      .chan_rd_one_o   (chan_rd_one),
      .prog_pend_i     (fe_prog_pend),
      .prog_pend_o     (chan_prog_pend)
  );

  // ---------------------------------------------------------------------------------------
  // Channels: sequencer and PHY adapter
  // ---------------------------------------------------------------------------------------
  logic       dec_job_valid[NUM_CH];
  logic       dec_job_ready[NUM_CH];
  codec_job_t dec_job      [NUM_CH];
  logic       rx_strm_valid[NUM_CH];
  logic       rx_strm_ready[NUM_CH];
  rx_strm_t   rx_strm      [NUM_CH];
  logic       rx_strm_flush[NUM_CH];
  logic       rx_flush_ack [NUM_CH];


  for (genvar c = 0; c < NUM_CH; c++) begin : gen_channel
    logic                                pop_valid;
    logic                                pop_ready;
    phy_op_t                             pop;
    logic                                pevt_valid;
    phy_evt_t                            pevt;
    logic     [CFG.dies_per_channel-1:0] rb_n_sync;
    logic                                phy_flush;
    logic                                phy_flush_done;

    idn_chan_seq #(
        .CFG        (CFG),
        .CHANNEL    (c),
        .nand_op_t  (nand_op_t),
        .nand_done_t(nand_done_t),
        .phy_op_t   (phy_op_t),
        .phy_evt_t  (phy_evt_t)
    ) u_chan_seq (
        .clk_i           (clk_i),
        .rst_ni          (rst_core_n),
        .regs_i          (regs),
        .op_valid_i      (op_valid[c]),
        .op_ready_o      (op_ready[c]),
        .op_i            (op[c]),
        .done_valid_o    (seq_done_valid[c]),
        .done_ready_i    (seq_done_ready[c]),
        .done_o          (seq_done[c]),
        .pop_valid_o     (pop_valid),
        .pop_ready_i     (pop_ready),
        .pop_o           (pop),
        .pevt_valid_i    (pevt_valid),
        .pevt_i          (pevt),
        .rb_n_i          (rb_n_sync),
        .alloc_req_o     (alloc_req[c+1]),
        .alloc_two_o     (alloc_two_plane[c+1]),
        .alloc_gnt_i     (alloc_gnt[c+1]),
        .alloc_frame_i   (alloc_frame[0]),
        .alloc_frame_p1_i(alloc_frame[1]),
        .free_valid_o    (free_valid[c+1]),
        .free_ready_i    (free_ready[c+1]),
        .free_frame_o    (free_frame[c+1]),
        .chan_rst_o      (chan_rst[c]),
        .die_offline_o   (die_offline[c*CFG.dies_per_channel+:CFG.dies_per_channel]),
        .die_online_i    (die_online[c*CFG.dies_per_channel+:CFG.dies_per_channel]),
        .rb_fault_o      (seq_rb_fault[c*CFG.dies_per_channel+:CFG.dies_per_channel]),
        .prog_pend_i     (chan_prog_pend[c]),
        .flush_o         (phy_flush),
        .flush_done_i    (phy_flush_done)
    );

    idn_phy_adapter #(
        .CFG        (CFG),
        .phy_op_t   (phy_op_t),
        .phy_evt_t  (phy_evt_t),
        .phy_tx_t   (phy_tx_t),
        .phy_rx_t   (phy_rx_t),
        .buf_req_t  (buf_req_t),
        .buf_rsp_t  (buf_rsp_t),
        .codec_job_t(codec_job_t),
        .rx_strm_t  (rx_strm_t)
    ) u_phy_adapter (
        .clk_i          (clk_i),
        .rst_ni         (rst_core_n),
        .regs_i         (regs),
        .pop_valid_i    (pop_valid),
        .pop_ready_o    (pop_ready),
        .pop_i          (pop),
        .pevt_valid_o   (pevt_valid),
        .pevt_o         (pevt),
        .flush_i        (phy_flush),
        .flush_done_o   (phy_flush_done),
        .flush_timeout_o(phy_flush_timeout[c]),
        .job_valid_o    (dec_job_valid[c]),
        .job_ready_i    (dec_job_ready[c]),
        .job_o          (dec_job[c]),
        .strm_valid_o   (rx_strm_valid[c]),
        .strm_ready_i   (rx_strm_ready[c]),
        .strm_o         (rx_strm[c]),
        .strm_flush_o   (rx_strm_flush[c]),
        .codec_ack_i    (rx_flush_ack[c]),
        .buf_req_valid_o(buf_req_valid[c]),
        .buf_req_ready_i(buf_req_ready[c]),
        .buf_req_o      (buf_req[c]),
        .buf_rsp_valid_i(buf_rsp_valid[c]),
        .buf_rsp_i      (buf_rsp[c]),
        .phy_tx_valid_o (phy_tx_valid_o[c]),
        .phy_tx_o       (phy_tx_o[c]),
        .phy_tx_credit_i(phy_tx_credit_i[c]),
        .phy_rx_i       (phy_rx_i[c]),
        .rb_n_i         (phy_rb_n_i[c]),
        .rb_n_sync_o    (rb_n_sync)
    );
  end

  // ---------------------------------------------------------------------------------------
  // Codec
  // ---------------------------------------------------------------------------------------
  logic     lane_buf_req_valid[NUM_LANES];
  logic     lane_buf_req_ready[NUM_LANES];
  buf_req_t lane_buf_req      [NUM_LANES];
  logic     lane_buf_rsp_valid[NUM_LANES];
  buf_rsp_t lane_buf_rsp      [NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_port
    assign buf_req_valid[NUM_CH+l] = lane_buf_req_valid[l];
    assign lane_buf_req_ready[l]   = buf_req_ready[NUM_CH+l];
    assign buf_req[NUM_CH+l]       = lane_buf_req[l];
    assign lane_buf_rsp_valid[l]   = buf_rsp_valid[NUM_CH+l];
    assign lane_buf_rsp[l]         = buf_rsp[NUM_CH+l];
  end

  idn_codec #(
      .CFG        (CFG),
      .codec_job_t(codec_job_t),
      .codec_rsp_t(codec_rsp_t),
      .buf_req_t  (buf_req_t),
      .buf_rsp_t  (buf_rsp_t),
      .syn_t      (syn_t),
      .loc_t      (loc_t),
      .chien_out_t(chien_out_t),
      .rx_strm_t  (rx_strm_t)
  ) u_codec (
      .clk_i               (clk_i),
      .rst_ni              (rst_core_n),
      .regs_i              (regs),
      .dec_job_valid_i     (dec_job_valid),
      .dec_job_ready_o     (dec_job_ready),
      .dec_job_i           (dec_job),
      .rx_strm_valid_i     (rx_strm_valid),
      .rx_strm_ready_o     (rx_strm_ready),
      .rx_strm_i           (rx_strm),
      .rx_flush_i          (rx_strm_flush),
      .rx_flush_ack_o      (rx_flush_ack),
      .enc_job_valid_i     (enc_job_valid),
      .enc_job_ready_o     (enc_job_ready),
      .enc_job_i           (enc_job),
      .rsp_valid_o         (codec_rsp_valid),
      .rsp_ready_i         (codec_rsp_ready),
      .rsp_o               (codec_rsp),
      .lane_buf_req_valid_o(lane_buf_req_valid),
      .lane_buf_req_ready_i(lane_buf_req_ready),
      .lane_buf_req_o      (lane_buf_req),
      .lane_buf_rsp_valid_i(lane_buf_rsp_valid),
      .lane_buf_rsp_i      (lane_buf_rsp),
      .corr_buf_req_valid_o(buf_req_valid[PORT_CORR]),
      .corr_buf_req_ready_i(buf_req_ready[PORT_CORR]),
      .corr_buf_req_o      (buf_req[PORT_CORR]),
      .corr_buf_rsp_valid_i(buf_rsp_valid[PORT_CORR]),
      .corr_buf_rsp_i      (buf_rsp[PORT_CORR]),
      .pair_err_o          (codec_pair_err)
  );

`ifndef SYNTHESIS
  default disable iff (!rst_core_n);
  logic [ALLOC_PORTS-1:0] alloc_gnt_vec;
  logic [ALLOC_PORTS-1:0] alloc_req_vec;

  for (genvar a = 0; a < ALLOC_PORTS; a++) begin : gen_alloc_vec
    assign alloc_gnt_vec[a] = alloc_gnt[a];
    assign alloc_req_vec[a] = alloc_req[a];
  end

  assert_alloc_grant_onehot :
  assert property (@(posedge clk_i) $onehot0(alloc_gnt_vec));
  assert_alloc_grant_requested :
  assert property (@(posedge clk_i) (alloc_gnt_vec & ~alloc_req_vec) == '0);
`endif

endmodule
