// idn_regs_irq: error causes, fault reports, statistics and interrupts of the register file.
// ERR_CAUSE and ERR_CHAN are set by event pulses and cleared by writing 1 (a cause set in the
// cycle of its clear stays set); ERR_CAUSE.DIE_OFFLINE is set when any die goes offline (the
// rising edge of its level), CODEC_PAIR and FLUSH by their pulses; DESC_ERR and CPL_ERR hold
// the last failed descriptor and completion slot; STAT_* count completions, corrected bits,
// corrected buffer errors and aborts that matched nothing.
// Completion interrupt coalescing: IRQ_STATUS.CPL is raised once coal_count_i completions
// have been written since the last interrupt, or coal_timeout_i cycles after the first
// completion not yet signalled, whatever else is pending (0 turns the timer off). The error
// interrupt follows ERR_CAUSE: it is raised while any cause is set.
// Latency: every register updates the cycle after its event or clear; the interrupt outputs
// are registered levels, gated by the enables.
module idn_regs_irq #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG           = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           CHAN_BITS     = 8,
    localparam int unsigned           IDX_BITS      = idn_cfg_pkg::RING_IDX_BITS,
    localparam int unsigned           ERR_BITS      = idn_enc_pkg::ERR_BITS,
    localparam int unsigned           COUNT_BITS    = 8,
    localparam int unsigned           TIMER_BITS    = 24,
    localparam int unsigned           STAT_BITS     = 32,
    localparam int unsigned           RING_SEL_BITS = 2,
    localparam int unsigned           NUM_DIES      = idn_cfg_pkg::num_dies(CFG)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Events from the units (pulses)
    input  logic [        ERR_BITS-1:0] err_set_i,          // error causes
    input  logic [CFG.num_channels-1:0] chan_rst_i,         // channel reset started
    input  logic                        desc_err_valid_i,   // descriptor fetch failed
    input  logic [   RING_SEL_BITS-1:0] desc_err_ring_i,
    input  logic [        IDX_BITS-1:0] desc_err_index_i,
    input  logic                        cpl_err_valid_i,    // completion write failed
    input  logic [        IDX_BITS-1:0] cpl_err_slot_i,
    input  logic                        cpl_written_i,      // one completion written
    input  logic [                15:0] corrected_bits_i,   // corrected bits this cycle
    input  logic [   CFG.buf_banks-1:0] buf_ecc_corr_i,     // per bank: one bit corrected
    input  logic [        NUM_DIES-1:0] die_offline_i,      // level per die: offline
    input  logic                        abort_miss_i,       // an abort matched nothing
    input  logic                        codec_pair_err_i,   // codec records did not pair
    input  logic [CFG.num_channels-1:0] flush_timeout_i,    // a channel flush timed out
    // Clears from register writes (write-1-to-clear bits, one cycle)
    input  logic [        ERR_BITS-1:0] err_cause_clr_i,
    input  logic [       CHAN_BITS-1:0] err_chan_clr_i,
    input  logic                        irq_cpl_clr_i,
    // Interrupt configuration
    input  logic [      COUNT_BITS-1:0] coal_count_i,
    input  logic [      TIMER_BITS-1:0] coal_timeout_i,
    input  logic [                 1:0] irq_enable_i,
    // Register values for the read mux
    output logic [        ERR_BITS-1:0] err_cause_o,
    output logic [       CHAN_BITS-1:0] err_chan_o,
    output logic [   RING_SEL_BITS-1:0] desc_err_ring_o,
    output logic [        IDX_BITS-1:0] desc_err_index_o,
    output logic [        IDX_BITS-1:0] cpl_err_slot_o,
    output logic [       STAT_BITS-1:0] stat_cpl_o,
    output logic [       STAT_BITS-1:0] stat_corr_o,
    output logic [       STAT_BITS-1:0] stat_buf_ecc_o,
    output logic [       STAT_BITS-1:0] stat_abort_miss_o,
    output logic [                 1:0] irq_status_o,
    // Interrupts (core domain, level)
    output logic                        irq_cpl_o,
    output logic                        irq_err_o
);

  import idn_enc_pkg::*;

  if (CFG.num_channels > CHAN_BITS) begin : gen_chan_check
    $error("idn_regs_irq: ERR_CHAN has one bit per channel, at most 8 channels");
  end

  // Causes defined in the register map; other bits of err_set_i are not reported.
  localparam logic [ERR_BITS-1:0] ERR_CAUSE_USED =
      ERR_BITS'((1 << ERR_DOORBELL) | (1 << ERR_DESC_AXI) | (1 << ERR_CPL_AXI) |
                (1 << ERR_CHAN_RESET) | (1 << ERR_BUF_ECC) | (1 << ERR_DIE_OFFLINE) |
                (1 << ERR_CODEC_PAIR) | (1 << ERR_FLUSH) | (1 << ERR_CTRL_ECC) |
                (1 << ERR_AXI_TIMEOUT) | (1 << ERR_RB_FAULT) | (1 << ERR_AXI_STALL) |
                (1 << ERR_CTRL_FATAL));

  // ---------------------------------------------------------------------------------------
  // Error causes and channel resets
  // ---------------------------------------------------------------------------------------
  logic [ ERR_BITS-1:0] err_set;
  logic [CHAN_BITS-1:0] chan_set;
  logic [ ERR_BITS-1:0] err_cause_q;
  logic [CHAN_BITS-1:0] err_chan_q;
  logic [ NUM_DIES-1:0] die_offline_q;  // the offline levels of the last cycle
  logic                 die_went_offline;

  assign chan_set = CHAN_BITS'(chan_rst_i);
  assign die_went_offline = (die_offline_i & ~die_offline_q) != '0;

  always_comb begin
    err_set = err_set_i & ERR_CAUSE_USED;
    if (chan_set != '0) begin
      err_set[ERR_CHAN_RESET] = 1'b1;
    end
    if (die_went_offline) begin
      err_set[ERR_DIE_OFFLINE] = 1'b1;
    end
    if (codec_pair_err_i) begin
      err_set[ERR_CODEC_PAIR] = 1'b1;
    end
    if (flush_timeout_i != '0) begin
      err_set[ERR_FLUSH] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_offline_q <= '0;
    end else begin
      die_offline_q <= die_offline_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_cause_q <= '0;
      err_chan_q  <= '0;
    end else begin
      err_cause_q <= (err_cause_q & ~err_cause_clr_i) | err_set;
      err_chan_q  <= (err_chan_q & ~err_chan_clr_i) | chan_set;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fault reports: the last failed descriptor and completion slot
  // ---------------------------------------------------------------------------------------
  logic [RING_SEL_BITS-1:0] desc_err_ring_q;
  logic [     IDX_BITS-1:0] desc_err_index_q;
  logic [     IDX_BITS-1:0] cpl_err_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_err_ring_q  <= '0;
      desc_err_index_q <= '0;
    end else if (desc_err_valid_i) begin
      desc_err_ring_q  <= desc_err_ring_i;
      desc_err_index_q <= desc_err_index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_err_slot_q <= '0;
    end else if (cpl_err_valid_i) begin
      cpl_err_slot_q <= cpl_err_slot_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Statistics (wrap around)
  // ---------------------------------------------------------------------------------------
  logic [STAT_BITS-1:0] stat_cpl_q;
  logic [STAT_BITS-1:0] stat_corr_q;
  logic [STAT_BITS-1:0] stat_buf_ecc_q;
  logic [STAT_BITS-1:0] stat_abort_miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_cpl_q <= '0;
    end else if (cpl_written_i) begin
      stat_cpl_q <= stat_cpl_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_corr_q <= '0;
    end else if (corrected_bits_i != '0) begin
      stat_corr_q <= stat_corr_q + STAT_BITS'(corrected_bits_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_buf_ecc_q <= '0;
    end else if (buf_ecc_corr_i != '0) begin
      stat_buf_ecc_q <= stat_buf_ecc_q + STAT_BITS'($countones(buf_ecc_corr_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_abort_miss_q <= '0;
    end else if (abort_miss_i) begin
      stat_abort_miss_q <= stat_abort_miss_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion interrupt coalescing. The timer is armed by the first completion not yet
  // signalled and runs from then on, whatever else is pending (an interrupt status not yet
  // cleared, further completions); the interrupt that fires clears the count and the timer.
  // ---------------------------------------------------------------------------------------
  logic [COUNT_BITS-1:0] coal_pending_q;
  logic [TIMER_BITS-1:0] coal_timer_q;
  logic                  coal_armed_q;
  logic [COUNT_BITS-1:0] coal_pending_next;
  logic [COUNT_BITS-1:0] coal_threshold;
  logic                  coal_count_hit;
  logic                  coal_timer_hit;
  logic                  coal_fire;

  assign coal_pending_next = coal_pending_q + COUNT_BITS'(cpl_written_i);
  assign coal_threshold = (coal_count_i == '0) ? COUNT_BITS'(1) : coal_count_i;
  assign coal_count_hit = coal_pending_next >= coal_threshold;
  assign coal_timer_hit    = coal_armed_q && (coal_timeout_i != '0) &&
                             (coal_timer_q >= coal_timeout_i);
  assign coal_fire = coal_count_hit || coal_timer_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_pending_q <= '0;
      coal_armed_q   <= 1'b0;
    end else if (coal_fire) begin
      coal_pending_q <= '0;
      coal_armed_q   <= 1'b0;
    end else begin
      coal_pending_q <= coal_pending_next;
      coal_armed_q   <= coal_armed_q || cpl_written_i;
    end
  end

  // The timer counts the cycles since it was armed and saturates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_timer_q <= '0;
    end else if (coal_fire || !coal_armed_q) begin
      coal_timer_q <= '0;
    end else if (coal_timer_q != '1) begin
      coal_timer_q <= coal_timer_q + 1'b1;
    end
  end

  logic [1:0] irq_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q[IRQ_CPL] <= (irq_status_q[IRQ_CPL] && !irq_cpl_clr_i) || coal_fire;
      irq_status_q[IRQ_ERR] <= (err_cause_q != '0) || (err_set != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign err_cause_o       = err_cause_q;
  assign err_chan_o        = err_chan_q;
  assign desc_err_ring_o   = desc_err_ring_q;
  assign desc_err_index_o  = desc_err_index_q;
  assign cpl_err_slot_o    = cpl_err_slot_q;
  assign stat_cpl_o        = stat_cpl_q;
  assign stat_corr_o       = stat_corr_q;
  assign stat_buf_ecc_o    = stat_buf_ecc_q;
  assign stat_abort_miss_o = stat_abort_miss_q;
  assign irq_status_o      = irq_status_q;
  assign irq_cpl_o         = irq_status_q[IRQ_CPL] && irq_enable_i[IRQ_CPL];
  assign irq_err_o         = irq_status_q[IRQ_ERR] && irq_enable_i[IRQ_ERR];

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pending_below_threshold :
  assert property (@(posedge clk_i) coal_pending_q < coal_threshold || $changed(coal_count_i));
  assert_armed_with_pending :
  assert property (@(posedge clk_i) (coal_pending_q != '0) |-> coal_armed_q);
  assert_only_used_causes :
  assert property (@(posedge clk_i) (err_cause_q & ~ERR_CAUSE_USED) == '0);
  assert_err_irq_follows_causes :
  assert property (@(posedge clk_i) (err_cause_q != '0) |-> irq_status_q[IRQ_ERR]);
`endif

endmodule
