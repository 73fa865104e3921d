// idn_regfile: APB4 register file of Idaho-NFC in the core clock domain (behind
// idn_apb_cdc). Holds the control, timing, ring, opcode and retry registers of the register
// map (the register description of the registers chapter) and drives them into the units as
// idn_regs_t; turns doorbell and abort writes into idn_reg_cmd_t pulses (a doorbell past its
// ring size is ignored and sets ERR_CAUSE.DOORBELL). Error causes, fault reports, statistics
// and the coalesced completion and error interrupts live in idn_regs_irq. A write of
// DIE_ONLINE pulses die_online_o (one cycle, the bits written as 1) into the sequencers;
// DIE_OFFLINE reads the sequencers' offline levels.
// APB: zero wait states (PREADY high in every access phase); PSLVERR on an unmapped address.
// Latency: a write takes effect the cycle after its access phase; reads are combinational.
module idn_regfile #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG            = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   apb_req_t      = logic,
    parameter  type                   apb_rsp_t      = logic,
    localparam int unsigned           IDX_BITS       = idn_cfg_pkg::RING_IDX_BITS,
    localparam int unsigned           NUM_DIES       = idn_cfg_pkg::num_dies(CFG),
    localparam int unsigned           AXI_STALL_BITS = idn_enc_pkg::AXI_STALL_BITS
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // APB4 slave
    input  apb_req_t                                           apb_req_i,
    output apb_rsp_t                                           apb_rsp_o,
    // Register outputs to the units
    output idn_enc_pkg::idn_regs_t                             regs_o,
    output idn_enc_pkg::idn_reg_cmd_t                          reg_cmd_o,
    // Status from the front end
    input  idn_enc_pkg::idn_fe_status_t                        fe_status_i,
    // Fault reports (pulses): channel resets from the sequencers, a descriptor fetch and a
    // completion write that ended with an AXI error, a corrected single-bit buffer error,
    // an uncorrectable double-bit buffer error
    input  logic                        [CFG.num_channels-1:0] chan_rst_i,
    input  logic                                               desc_err_valid_i,
    input  logic                        [                 1:0] desc_err_ring_i,
    input  logic                        [        IDX_BITS-1:0] desc_err_index_i,
    input  logic                                               cpl_err_valid_i,
    input  logic                        [        IDX_BITS-1:0] cpl_err_slot_i,
    input  logic                        [   CFG.buf_banks-1:0] buf_ecc_corr_i,
    input  logic                        [   CFG.buf_banks-1:0] buf_ecc_err_i,
    // Dies: offline (level per global die, from the sequencers); bring one back (pulse)
    input  logic                        [        NUM_DIES-1:0] die_offline_i,
    output logic                        [        NUM_DIES-1:0] die_online_o,
    // Fault reports (pulses): an abort that matched no tag, a codec sector pairing error,
    // a channel flush ended by its time-out
    input  logic                                               abort_miss_i,
    input  logic                                               codec_pair_err_i,
    input  logic                        [CFG.num_channels-1:0] flush_timeout_i,
    // Statistics (pulses, counts per cycle): a late abort, single-bit errors corrected in
    // the command memories, descriptors a failed fetch dropped, reads re-issued after a
    // channel reset, AXI responses that timed out
    input  logic                                               abort_late_i,
    input  logic                                               ctrl_ecc_fix_i,
    input  logic                        [                 7:0] desc_drop_i,
    input  logic                        [CFG.num_channels-1:0] reissue_i,
    input  logic                                               axi_timeout_i,
    // Fault reports (pulses): a die whose R/B disagreed with its status register (per global
    // die, from the sequencers); AXI ready waits and ID waits past TIMEOUT_AXI (the DMA,
    // AXI_STALL bit order)
    input  logic                        [        NUM_DIES-1:0] rb_fault_i,
    input  logic                        [  AXI_STALL_BITS-1:0] axi_stall_i,
    // Interrupts (core domain, level)
    output logic                                               irq_cpl_o,
    output logic                                               irq_err_o
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;
  import idn_regfile_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_regfile: invalid configuration");
  end
  if ($bits(apb_req_t) <= 1 || $bits(apb_rsp_t) <= 1) begin : gen_type_check
    $error("idn_regfile: apb_req_t and apb_rsp_t must be overridden");
  end
  if (num_dies(CFG) > 32) begin : gen_die_check
    $error("idn_regfile: DIE_OFFLINE and DIE_ONLINE have one bit per die, at most 32 dies");
  end

  localparam int unsigned DATA_BITS = 32;
  localparam int unsigned ADDR_BITS = 12;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned RING_STRIDE = 16;
  localparam int unsigned RETRY_ENTRIES = 16;
  localparam int unsigned BASE_LO_BITS = 32;
  localparam int unsigned BASE_HI_BITS = HOST_ADDR_BITS - BASE_LO_BITS;
  localparam int unsigned ALIGN_BITS = 6;  // rings and completion queue 64 B aligned
  localparam int unsigned MAX_LOG2_SIZE = 12;  // 4,096 entries per ring at most
  localparam int unsigned MIN_LOG2_SIZE = 1;
  localparam int unsigned CHAN_BITS = 8;
  localparam int unsigned RING_BURST_BITS = 24;
  localparam int unsigned RING_RATE_WC_BIT = 16;

  localparam logic [15:0] RST_POLL_INTERVAL = 16'd64;
  localparam logic [15:0] RST_ERASED_THRESH = 16'd64;
  localparam logic [15:0] RST_SCRAMBLE_KEY = 16'h5A5A;
  localparam logic [3:0] RST_RING_LOG2 = 4'd4;
  localparam logic [7:0] RST_RING_WEIGHT = 8'd1;
  localparam logic [7:0] RST_COAL_COUNT = 8'd1;

  // ---------------------------------------------------------------------------------------
  // APB access decode
  // ---------------------------------------------------------------------------------------
  logic                 access;
  logic                 wr;
  logic [ADDR_BITS-1:0] addr;
  logic [DATA_BITS-1:0] wdata;
  logic [DATA_BITS-1:0] wmask;
  logic                 mapped;
  logic [DATA_BITS-1:0] rdata;

  // PPROT does not restrict access to this register file.
  logic                 unused_pprot;

  assign unused_pprot = ^apb_req_i.pprot;
  assign access       = apb_req_i.psel && apb_req_i.penable;
  assign wr           = access && apb_req_i.pwrite;
  assign addr         = {apb_req_i.paddr[ADDR_BITS-1:2], 2'b00};
  assign wdata        = apb_req_i.pwdata;

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      wmask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  // Merge a write into a register image under the byte strobes.
  function automatic logic [DATA_BITS-1:0] merge(input logic [DATA_BITS-1:0] old_value,
                                                 input logic [DATA_BITS-1:0] new_value,
                                                 input logic [DATA_BITS-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Ring and completion-queue sizes are clamped to the supported range.
  function automatic logic [3:0] clamp_log2(input logic [3:0] value);
    if (value < 4'(MIN_LOG2_SIZE)) begin
      return 4'(MIN_LOG2_SIZE);
    end
    if (value > 4'(MAX_LOG2_SIZE)) begin
      return 4'(MAX_LOG2_SIZE);
    end
    return value;
  endfunction

  localparam logic [DATA_BITS-1:0] ALIGN_MASK = ~DATA_BITS'((1 << ALIGN_BITS) - 1);

  // The written value of the addressed register: its current read value merged with the
  // write data under the byte strobes (the read mux below supplies the current value), and
  // the write-1-to-clear bits of the access.
  logic               [DATA_BITS-1:0] wval;
  logic               [DATA_BITS-1:0] w1c;
  ctrl_reg_t                          wval_ctrl;
  irq_coal_reg_t                      wval_coal;
  ring_size_reg_t                     wval_ring_size;
  opcode_reg_t                        wval_opcode;
  retry_feat_reg_t                    wval_retry_feat;
  suspend_ctrl_reg_t                  wval_suspend;
  sched_ctrl_reg_t                    wval_sched;
  abort_reg_t                         wdata_abort;
  irq_enable_reg_t                    wval_irq_enable;
  erased_thresh_reg_t                 wval_erased;
  scramble_key_reg_t                  wval_key;
  poll_interval_reg_t                 wval_poll;
  cpl_size_reg_t                      wval_cpl_size;
  cpl_head_reg_t                      wval_cpl_head;
  rb_wired_reg_t                      wval_rb_wired;
  recov_ctrl_reg_t                    wval_recov;
  read_merge_reg_t                    wval_read_merge;
  read_merge_reg_t                    wval_cache_wait;

  assign wval            = merge(rdata, wdata, wmask);
  assign w1c             = wdata & wmask;
  assign wval_ctrl       = ctrl_reg_t'(wval);
  assign wval_coal       = irq_coal_reg_t'(wval);
  assign wval_ring_size  = ring_size_reg_t'(wval);
  assign wval_opcode     = opcode_reg_t'(wval);
  assign wval_retry_feat = retry_feat_reg_t'(wval);
  assign wval_suspend    = suspend_ctrl_reg_t'(wval);
  assign wval_sched      = sched_ctrl_reg_t'(wval);
  assign wdata_abort     = abort_reg_t'(wdata);
  assign wval_irq_enable = irq_enable_reg_t'(wval);
  assign wval_erased     = erased_thresh_reg_t'(wval);
  assign wval_key        = scramble_key_reg_t'(wval);
  assign wval_poll       = poll_interval_reg_t'(wval);
  assign wval_cpl_size   = cpl_size_reg_t'(wval);
  assign wval_cpl_head   = cpl_head_reg_t'(wval);
  assign wval_rb_wired   = rb_wired_reg_t'(wval);
  assign wval_recov      = recov_ctrl_reg_t'(wval);
  assign wval_read_merge = read_merge_reg_t'(wval);
  assign wval_cache_wait = read_merge_reg_t'(wval);

  // The reserved fields of a written value are not stored (they read as zero).
  logic unused_reserved;

  assign unused_reserved = ^{
    wval_ctrl.zero,
    wval_ring_size.zero_hi,
    wval_ring_size.zero_lo,
    wval_opcode.zero,
    wval_retry_feat.zero,
    wval_suspend.zero,
    wval_sched.zero,
    wdata_abort.zero,
    wval_irq_enable.zero,
    wval_erased.zero,
    wval_key.zero,
    wval_poll.zero,
    wval_cpl_size.zero,
    wval_cpl_head.zero,
    wval_rb_wired.zero,
    wval_recov.zero_hi,
    wval_recov.zero_lo,
    wval_read_merge.zero,
    wval_cache_wait.zero
  };

  // Address classes: register arrays of consecutive words.
  function automatic logic in_range(input logic [ADDR_BITS-1:0] a, input logic [ADDR_BITS-1:0] base,
                                    input int unsigned words);
    return (a >= base) && (a < base + ADDR_BITS'(words * WORD_BYTES));
  endfunction

  localparam int unsigned RING_WORDS = NUM_RINGS * RING_STRIDE / WORD_BYTES;
  // Byte offset of a register within its ring's block of registers.
  localparam int unsigned RING_OFF_BITS = $clog2(RING_STRIDE);
  localparam logic [3:0] RING_OFF_BASE_LO = 4'h0;
  localparam logic [3:0] RING_OFF_BASE_HI = 4'h4;
  localparam logic [3:0] RING_OFF_SIZE = 4'h8;
  localparam logic [3:0] RING_OFF_DOORBELL = 4'hC;

  logic                     in_ring;
  logic [              1:0] ring_sel;
  logic [RING_OFF_BITS-1:0] ring_off;
  logic                     in_ring_head;
  logic [              1:0] ring_head_sel;
  logic                     in_opcode;
  logic [              4:0] opcode_sel;
  logic                     in_retry;
  logic [              3:0] retry_sel;
  logic                     in_phy_timing;
  logic [              3:0] phy_timing_sel;
  logic                     in_bus_timing;
  logic [              3:0] bus_timing_sel;
  logic                     in_timeout;
  logic [              1:0] timeout_sel;
  logic                     in_ring_rate;
  logic [              1:0] ring_rate_sel;
  logic                     in_ring_burst;
  logic [              1:0] ring_burst_sel;

  // The word index of an address inside its array.
  function automatic logic [ADDR_BITS-1:0] word_index(input logic [ADDR_BITS-1:0] a,
                                                      input logic [ADDR_BITS-1:0] base);
    logic [ADDR_BITS-1:0] offset;
    offset = a - base;
    return offset >> $clog2(WORD_BYTES);
  endfunction

  assign in_ring        = in_range(addr, REG_RING_BASE, RING_WORDS);
  assign ring_sel       = 2'(word_index(addr, REG_RING_BASE) >> 2);
  assign ring_off       = addr[RING_OFF_BITS-1:0];
  assign in_ring_head   = in_range(addr, REG_RING_HEAD, NUM_RINGS);
  assign ring_head_sel  = 2'(word_index(addr, REG_RING_HEAD));
  assign in_opcode      = in_range(addr, REG_OPCODE, NUM_OPCODES);
  assign opcode_sel     = 5'(word_index(addr, REG_OPCODE));
  assign in_retry       = in_range(addr, REG_RETRY_TABLE, RETRY_ENTRIES);
  assign retry_sel      = 4'(word_index(addr, REG_RETRY_TABLE));
  assign in_phy_timing  = in_range(addr, REG_T_WC, NUM_PHY_TIMINGS);
  assign phy_timing_sel = 4'(word_index(addr, REG_T_WC));
  assign in_bus_timing  = in_range(addr, REG_T_CS, NUM_BUS_TIMINGS);
  assign bus_timing_sel = 4'(word_index(addr, REG_T_CS));
  assign in_timeout     = in_range(addr, REG_TIMEOUT_READ, NUM_TIMEOUTS);
  assign timeout_sel    = 2'(word_index(addr, REG_TIMEOUT_READ));
  assign in_ring_rate   = in_range(addr, REG_RING_RATE, NUM_RINGS);
  assign ring_rate_sel  = 2'(word_index(addr, REG_RING_RATE));
  assign in_ring_burst  = in_range(addr, REG_RING_BURST, NUM_RINGS);
  assign ring_burst_sel = 2'(word_index(addr, REG_RING_BURST));

  // ---------------------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------------------
  ctrl_reg_t                                                   ctrl_q;
  logic              [               1:0]                      irq_enable_q;
  irq_coal_reg_t                                               coal_q;
  logic              [              15:0]                      erased_thresh_q;
  logic              [              15:0]                      scramble_key_q;
  logic              [              15:0]                      poll_interval_q;
  logic              [  TIMEOUT_BITS-1:0]                      timeout_q       [   NUM_TIMEOUTS];
  logic              [   TIMING_BITS-1:0]                      phy_timing_q    [NUM_PHY_TIMINGS];
  logic              [   TIMING_BITS-1:0]                      bus_timing_q    [NUM_BUS_TIMINGS];
  logic              [     CHAN_BITS-1:0]                      rb_wired_q;
  suspend_ctrl_reg_t                                           suspend_ctrl_q;
  sched_ctrl_reg_t                                             sched_ctrl_q;
  recov_ctrl_reg_t                                             recov_ctrl_q;
  logic              [              15:0]                      read_merge_q;
  logic              [              15:0]                      cache_wait_q;
  logic              [     NUM_RINGS-1:0][                3:0] arb_burst_q;
  logic              [     NUM_RINGS-1:0][               15:0] ring_rate_q;
  logic              [     NUM_RINGS-1:0]                      ring_rate_wc_q;
  logic              [     NUM_RINGS-1:0][RING_BURST_BITS-1:0] ring_burst_q;
  logic              [     DATA_BITS-1:0]                      timeout_axi_q;
  logic              [     NUM_RINGS-1:0][ HOST_ADDR_BITS-1:0] ring_base_q;
  logic              [     NUM_RINGS-1:0][                3:0] ring_log2_q;
  logic              [     NUM_RINGS-1:0][                7:0] ring_weight_q;
  logic              [     NUM_RINGS-1:0][       IDX_BITS-1:0] ring_tail_q;
  logic              [HOST_ADDR_BITS-1:0]                      cpl_base_q;
  logic              [               3:0]                      cpl_log2_q;
  logic              [      IDX_BITS-1:0]                      cpl_head_q;
  logic              [   NUM_OPCODES-1:0][                7:0] opcode_q;
  logic              [   NUM_OPCODES-1:0]                      opcode_valid_q;
  retry_feat_reg_t                                             retry_feat_q;
  logic              [     DATA_BITS-1:0]                      retry_default_q;
  logic              [ RETRY_ENTRIES-1:0][      DATA_BITS-1:0] retry_table_q;

  // Write strobes per register or array.
  logic                                                        wr_err_cause;
  logic                                                        wr_irq_status;
  logic                                                        wr_err_chan;
  logic                                                        wr_abort;
  logic                                                        wr_ring_base_lo;
  logic                                                        wr_ring_base_hi;
  logic                                                        wr_ring_size;
  logic                                                        wr_doorbell;
  logic                                                        wr_opcode;
  logic                                                        wr_retry_table;
  logic                                                        wr_phy_timing;
  logic                                                        wr_bus_timing;
  logic                                                        wr_timeout;
  logic                                                        wr_die_online;
  logic                                                        wr_rb_fault;
  logic                                                        wr_axi_stall;

  assign wr_err_cause    = wr && (addr == REG_ERR_CAUSE);
  assign wr_irq_status   = wr && (addr == REG_IRQ_STATUS);
  assign wr_err_chan     = wr && (addr == REG_ERR_CHAN);
  assign wr_abort        = wr && (addr == REG_ABORT);
  assign wr_ring_base_lo = wr && in_ring && (ring_off == RING_OFF_BASE_LO);
  assign wr_ring_base_hi = wr && in_ring && (ring_off == RING_OFF_BASE_HI);
  assign wr_ring_size    = wr && in_ring && (ring_off == RING_OFF_SIZE);
  assign wr_doorbell     = wr && in_ring && (ring_off == RING_OFF_DOORBELL);
  assign wr_opcode       = wr && in_opcode;
  assign wr_retry_table  = wr && in_retry;
  assign wr_phy_timing   = wr && in_phy_timing;
  assign wr_bus_timing   = wr && in_bus_timing;
  assign wr_timeout      = wr && in_timeout;
  assign wr_die_online   = wr && (addr == REG_DIE_ONLINE);
  assign wr_rb_fault     = wr && (addr == REG_RB_FAULT);
  assign wr_axi_stall    = wr && (addr == REG_AXI_STALL);

  // A doorbell is accepted only with an index inside its ring.
  doorbell_reg_t                wdata_doorbell;
  logic          [IDX_BITS-1:0] doorbell_value;
  logic                         doorbell_in_range;

  assign wdata_doorbell = doorbell_reg_t'(wdata);
  assign doorbell_value = IDX_BITS'(wdata_doorbell.tail);

  // The upper half of a doorbell write is reserved.
  logic unused_doorbell_zero;
  assign unused_doorbell_zero = ^wdata_doorbell.zero;
  assign doorbell_in_range = (32'(doorbell_value) >> ring_log2_q[ring_sel]) == 0;

  // ---------------------------------------------------------------------------------------
  // Plain configuration registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q          <= '0;
      irq_enable_q    <= '0;
      coal_q          <= '{timeout: '0, count: RST_COAL_COUNT};
      erased_thresh_q <= RST_ERASED_THRESH;
      scramble_key_q  <= RST_SCRAMBLE_KEY;
      poll_interval_q <= RST_POLL_INTERVAL;
      cpl_base_q      <= '0;
      cpl_log2_q      <= RST_RING_LOG2;
      cpl_head_q      <= '0;
      retry_feat_q    <= '0;
      retry_default_q <= '0;
      rb_wired_q      <= RST_RB_WIRED;
      suspend_ctrl_q  <= '{resume_min: RST_RESUME_MIN, zero: '0, max_suspends: RST_SUSPEND_MAX};
      sched_ctrl_q    <= '{merge_wait: RST_MERGE_WAIT, zero: '0, read_pass_max: RST_READ_PASS_MAX};
      recov_ctrl_q    <= '{zero_hi: '0, reset_lun: 1'b0, zero_lo: '0, reissue_max: RST_REISSUE_MAX};
      read_merge_q    <= RST_READ_MERGE_WAIT;
      cache_wait_q    <= RST_CACHE_WAIT;
      timeout_axi_q   <= RST_TIMEOUT_AXI;
    end else if (wr) begin
      unique case (addr)
        REG_CTRL:
        ctrl_q <= '{
            zero: '0,
            poll_rb: wval_ctrl.poll_rb,
            suspend: wval_ctrl.suspend,
            scramble: wval_ctrl.scramble,
            enable: wval_ctrl.enable
        };
        REG_IRQ_ENABLE: irq_enable_q <= {wval_irq_enable.err, wval_irq_enable.cpl};
        REG_IRQ_COAL: coal_q <= wval_coal;
        REG_ERASED_THRESH: erased_thresh_q <= wval_erased.bits;
        REG_SCRAMBLE_KEY: scramble_key_q <= wval_key.key;
        REG_POLL_INTERVAL: poll_interval_q <= wval_poll.cycles;
        REG_CPL_BASE_LO: cpl_base_q[BASE_LO_BITS-1:0] <= wval & ALIGN_MASK;
        REG_CPL_BASE_HI: cpl_base_q[HOST_ADDR_BITS-1:BASE_LO_BITS] <= wval[BASE_HI_BITS-1:0];
        REG_CPL_SIZE: cpl_log2_q <= clamp_log2(wval_cpl_size.log2_entries);
        REG_CPL_HEAD: cpl_head_q <= IDX_BITS'(wval_cpl_head.head);
        REG_RETRY_FEAT:
        retry_feat_q <= '{zero: '0, valid: wval_retry_feat.valid, addr: wval_retry_feat.addr};
        REG_RETRY_DEFAULT: retry_default_q <= wval;
        REG_RB_WIRED: rb_wired_q <= CHAN_BITS'(wval_rb_wired.channels);
        REG_SUSPEND_CTRL:
        suspend_ctrl_q <= '{
            resume_min: wval_suspend.resume_min,
            zero: '0,
            max_suspends: wval_suspend.max_suspends
        };
        REG_SCHED_CTRL:
        sched_ctrl_q <= '{
            merge_wait: wval_sched.merge_wait,
            zero: '0,
            read_pass_max: wval_sched.read_pass_max
        };
        REG_RECOV_CTRL:
        recov_ctrl_q <= '{
            zero_hi: '0,
            reset_lun: wval_recov.reset_lun,
            zero_lo: '0,
            reissue_max: wval_recov.reissue_max
        };
        REG_READ_MERGE: read_merge_q <= wval_read_merge.cycles;
        REG_CACHE_WAIT: cache_wait_q <= wval_cache_wait.cycles;
        REG_TIMEOUT_AXI: timeout_axi_q <= (wval < MIN_TIMEOUT_AXI) ? MIN_TIMEOUT_AXI : wval;
        default: ;
      endcase
    end
  end

  // Timings and time-outs: arrays of consecutive words.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_timing_q <= RST_PHY_TIMING;
    end else if (wr_phy_timing) begin
      phy_timing_q[phy_timing_sel] <= wval[TIMING_BITS-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_timing_q <= RST_BUS_TIMING;
    end else if (wr_bus_timing) begin
      bus_timing_q[bus_timing_sel] <= wval[TIMING_BITS-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= RST_TIMEOUT;
    end else if (wr_timeout) begin
      timeout_q[timeout_sel] <= wval;
    end
  end

  // Ring registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q   <= '0;
      ring_log2_q   <= {NUM_RINGS{RST_RING_LOG2}};
      ring_weight_q <= {NUM_RINGS{RST_RING_WEIGHT}};
      ring_tail_q   <= '0;
    end else begin
      if (wr_ring_base_lo) begin
        ring_base_q[ring_sel][BASE_LO_BITS-1:0] <= wval & ALIGN_MASK;
      end
      if (wr_ring_base_hi) begin
        ring_base_q[ring_sel][HOST_ADDR_BITS-1:BASE_LO_BITS] <= wval[BASE_HI_BITS-1:0];
      end
      if (wr_ring_size) begin
        ring_log2_q[ring_sel]   <= clamp_log2(wval_ring_size.log2_entries);
        ring_weight_q[ring_sel] <= wval_ring_size.weight;
      end
      if (wr_doorbell && doorbell_in_range) begin
        ring_tail_q[ring_sel] <= doorbell_value;
      end
    end
  end

  // Opcode table, reset to the common ONFI values; suspend and resume have none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM_OPCODES; i++) begin
        opcode_q[i]       <= opcode_reset_value(5'(i));
        opcode_valid_q[i] <= opcode_reset_valid(5'(i));
      end
    end else if (wr_opcode) begin
      opcode_q[opcode_sel]       <= wval_opcode.opcode;
      opcode_valid_q[opcode_sel] <= wval_opcode.valid;
    end
  end

  // Read-retry table: no defaults.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_table_q <= '0;
    end else if (wr_retry_table) begin
      retry_table_q[retry_sel] <= wval;
    end
  end

  // Ring arbitration burst and bandwidth regulators.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_burst_q    <= {NUM_RINGS{RST_ARB_BURST}};
      ring_rate_q    <= '0;
      ring_rate_wc_q <= '0;
      ring_burst_q   <= {NUM_RINGS{RST_RING_BURST}};
    end else begin
      if (wr && (addr == REG_ARB_BURST)) begin
        arb_burst_q <= wval[4*NUM_RINGS-1:0];
      end
      if (wr && in_ring_rate) begin
        ring_rate_q[ring_rate_sel]    <= wval[15:0];
        ring_rate_wc_q[ring_rate_sel] <= wval[RING_RATE_WC_BIT];
      end
      if (wr && in_ring_burst) begin
        ring_burst_q[ring_burst_sel] <= wval[RING_BURST_BITS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Error causes, fault reports, statistics and interrupts
  // ---------------------------------------------------------------------------------------
  logic          [ ERR_BITS-1:0] err_set;
  logic          [ ERR_BITS-1:0] err_cause;
  logic          [CHAN_BITS-1:0] err_chan;
  desc_err_reg_t                 desc_err;
  logic          [ IDX_BITS-1:0] cpl_err_slot;
  logic          [DATA_BITS-1:0] stat_cpl;
  logic          [DATA_BITS-1:0] stat_corr;
  logic          [DATA_BITS-1:0] stat_buf_ecc;
  logic          [DATA_BITS-1:0] stat_abort_miss;
  logic          [DATA_BITS-1:0] stat_abort_late;
  logic          [DATA_BITS-1:0] stat_ctrl_ecc;
  logic          [DATA_BITS-1:0] stat_desc_drop;
  logic          [DATA_BITS-1:0] stat_reissue;
  logic          [DATA_BITS-1:0] stat_axi_timeout;
  logic          [          1:0] irq_status;

  always_comb begin
    err_set = fe_status_i.err_set;
    if (wr_doorbell && !doorbell_in_range) begin
      err_set[ERR_DOORBELL] = 1'b1;
    end
    if (buf_ecc_err_i != '0) begin
      err_set[ERR_BUF_ECC] = 1'b1;
    end
    if (rb_fault_i != '0) begin
      err_set[ERR_RB_FAULT] = 1'b1;
    end
    if (axi_stall_i != '0) begin
      err_set[ERR_AXI_STALL] = 1'b1;
    end
  end

  // RB_FAULT and AXI_STALL: sticky bits set by their pulses, cleared by writing 1 (a bit set
  // in the cycle of its clear stays set).
  logic [      NUM_DIES-1:0] rb_fault_q;
  logic [AXI_STALL_BITS-1:0] axi_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_fault_q  <= '0;
      axi_stall_q <= '0;
    end else begin
      rb_fault_q  <= (rb_fault_q & ~(wr_rb_fault ? w1c[NUM_DIES-1:0] : '0)) | rb_fault_i;
      axi_stall_q <= (axi_stall_q & ~(wr_axi_stall ? w1c[AXI_STALL_BITS-1:0] : '0)) | axi_stall_i;
    end
  end

  assign desc_err.zero = '0;

  idn_regs_irq #(
      .CFG(CFG)
  ) u_irq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .err_set_i        (err_set),
      .chan_rst_i       (chan_rst_i),
      .desc_err_valid_i (desc_err_valid_i),
      .desc_err_ring_i  (desc_err_ring_i),
      .desc_err_index_i (desc_err_index_i),
      .cpl_err_valid_i  (cpl_err_valid_i),
      .cpl_err_slot_i   (cpl_err_slot_i),
      .cpl_written_i    (fe_status_i.cpl_written),
      .corrected_bits_i (fe_status_i.corrected_bits),
      .buf_ecc_corr_i   (buf_ecc_corr_i),
      .die_offline_i    (die_offline_i),
      .abort_miss_i     (abort_miss_i),
      .codec_pair_err_i (codec_pair_err_i),
      .flush_timeout_i  (flush_timeout_i),
      .err_cause_clr_i  (wr_err_cause ? w1c[ERR_BITS-1:0] : '0),
      .err_chan_clr_i   (wr_err_chan ? w1c[CHAN_BITS-1:0] : '0),
      .irq_cpl_clr_i    (wr_irq_status && w1c[IRQ_CPL]),
      .coal_count_i     (coal_q.count),
      .coal_timeout_i   (coal_q.timeout),
      .irq_enable_i     (irq_enable_q),
      .err_cause_o      (err_cause),
      .err_chan_o       (err_chan),
      .desc_err_ring_o  (desc_err.ring),
      .desc_err_index_o (desc_err.index),
      .cpl_err_slot_o   (cpl_err_slot),
      .stat_cpl_o       (stat_cpl),
      .stat_corr_o      (stat_corr),
      .stat_buf_ecc_o   (stat_buf_ecc),
      .stat_abort_miss_o(stat_abort_miss),
      .irq_status_o     (irq_status),
      .irq_cpl_o        (irq_cpl_o),
      .irq_err_o        (irq_err_o)
  );

  idn_regs_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_late_i      (abort_late_i),
      .ctrl_ecc_fix_i    (ctrl_ecc_fix_i),
      .desc_drop_i       (desc_drop_i),
      .reissue_i         (reissue_i),
      .axi_timeout_i     (axi_timeout_i),
      .stat_abort_late_o (stat_abort_late),
      .stat_ctrl_ecc_o   (stat_ctrl_ecc),
      .stat_desc_drop_o  (stat_desc_drop),
      .stat_reissue_o    (stat_reissue),
      .stat_axi_timeout_o(stat_axi_timeout)
  );

  // ---------------------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------------------
  logic [DATA_BITS-1:0] cfg_info;

  assign cfg_info = {
    8'(CFG.codec_lanes),
    1'b0,
    7'(CFG.t_max),
    4'(tag_bits(CFG)),
    4'(CFG.gf_m - 10),
    4'(CFG.dies_per_channel),
    4'(CFG.num_channels)
  };

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (in_ring) begin
      unique case (ring_off)
        RING_OFF_BASE_LO: rdata = ring_base_q[ring_sel][BASE_LO_BITS-1:0];
        RING_OFF_BASE_HI: rdata = 32'(ring_base_q[ring_sel][HOST_ADDR_BITS-1:BASE_LO_BITS]);
        RING_OFF_SIZE:
        rdata = ring_size_reg_t'{
            zero_hi: '0,
            weight: ring_weight_q[ring_sel],
            zero_lo: '0,
            log2_entries: ring_log2_q[ring_sel]
        };
        default: rdata = 32'(ring_tail_q[ring_sel]);
      endcase
    end else if (in_ring_head) begin
      rdata = 32'(fe_status_i.ring_head[ring_head_sel]);
    end else if (in_opcode) begin
      rdata = opcode_reg_t'{
          zero: '0,
          valid: opcode_valid_q[opcode_sel],
          opcode: opcode_q[opcode_sel]
      };
    end else if (in_retry) begin
      rdata = retry_table_q[retry_sel];
    end else if (in_phy_timing) begin
      rdata = 32'(phy_timing_q[phy_timing_sel]);
    end else if (in_bus_timing) begin
      rdata = 32'(bus_timing_q[bus_timing_sel]);
    end else if (in_timeout) begin
      rdata = timeout_q[timeout_sel];
    end else if (in_ring_rate) begin
      rdata = {15'd0, ring_rate_wc_q[ring_rate_sel], ring_rate_q[ring_rate_sel]};
    end else if (in_ring_burst) begin
      rdata = 32'(ring_burst_q[ring_burst_sel]);
    end else begin
      unique case (addr)
        REG_ID:               rdata = ID_VALUE;
        REG_CFG_INFO:         rdata = cfg_info;
        REG_CTRL:             rdata = ctrl_q;
        REG_STATUS:           rdata = 32'({fe_status_i.fatal, fe_status_i.idle});
        REG_ERR_CAUSE:        rdata = 32'(err_cause);
        REG_IRQ_STATUS:       rdata = 32'(irq_status);
        REG_IRQ_ENABLE:       rdata = 32'(irq_enable_q);
        REG_IRQ_COAL:         rdata = coal_q;
        REG_ABORT:            rdata = '0;
        REG_ERASED_THRESH:    rdata = 32'(erased_thresh_q);
        REG_SCRAMBLE_KEY:     rdata = 32'(scramble_key_q);
        REG_POLL_INTERVAL:    rdata = 32'(poll_interval_q);
        REG_CPL_BASE_LO:      rdata = cpl_base_q[BASE_LO_BITS-1:0];
        REG_CPL_BASE_HI:      rdata = 32'(cpl_base_q[HOST_ADDR_BITS-1:BASE_LO_BITS]);
        REG_CPL_SIZE:         rdata = 32'(cpl_log2_q);
        REG_CPL_HEAD:         rdata = 32'(cpl_head_q);
        REG_CPL_TAIL:         rdata = 32'(fe_status_i.cpl_tail);
        REG_RETRY_FEAT:       rdata = retry_feat_q;
        REG_RETRY_DEFAULT:    rdata = retry_default_q;
        REG_STAT_CPL:         rdata = stat_cpl;
        REG_STAT_CORR:        rdata = stat_corr;
        REG_RB_WIRED:         rdata = 32'(rb_wired_q);
        REG_SUSPEND_CTRL:     rdata = suspend_ctrl_q;
        REG_SCHED_CTRL:       rdata = sched_ctrl_q;
        REG_ERR_CHAN:         rdata = 32'(err_chan);
        REG_DESC_ERR:         rdata = desc_err;
        REG_CPL_ERR:          rdata = 32'(cpl_err_slot);
        REG_STAT_BUF_ECC:     rdata = stat_buf_ecc;
        REG_DIE_OFFLINE:      rdata = 32'(die_offline_i);
        REG_DIE_ONLINE:       rdata = '0;
        REG_STAT_ABORT_MISS:  rdata = stat_abort_miss;
        REG_TIMEOUT_AXI:      rdata = timeout_axi_q;
        REG_RECOV_CTRL:       rdata = recov_ctrl_q;
        REG_STAT_ABORT_LATE:  rdata = stat_abort_late;
        REG_STAT_CTRL_ECC:    rdata = stat_ctrl_ecc;
        REG_STAT_DESC_DROP:   rdata = stat_desc_drop;
        REG_READ_MERGE:       rdata = 32'(read_merge_q);
        REG_STAT_REISSUE:     rdata = stat_reissue;
        REG_STAT_AXI_TIMEOUT: rdata = stat_axi_timeout;
        REG_RB_FAULT:         rdata = 32'(rb_fault_q);
        REG_AXI_STALL:        rdata = 32'(axi_stall_q);
        REG_CACHE_WAIT:       rdata = 32'(cache_wait_q);
        REG_ARB_BURST:        rdata = 32'(arb_burst_q);
        default:              mapped = 1'b0;
      endcase
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.prdata  = (access && !apb_req_i.pwrite) ? rdata : '0;
    apb_rsp_o.pslverr = access && !mapped;
  end

  // ---------------------------------------------------------------------------------------
  // Outputs to the units
  // ---------------------------------------------------------------------------------------
  always_comb begin
    regs_o                  = '0;
    regs_o.enable           = ctrl_q.enable;
    regs_o.scramble_en      = ctrl_q.scramble;
    regs_o.suspend_en       = ctrl_q.suspend;
    regs_o.poll_rb          = ctrl_q.poll_rb;
    regs_o.erased_thresh    = erased_thresh_q;
    regs_o.scramble_key     = scramble_key_q;
    regs_o.poll_interval    = poll_interval_q;
    regs_o.timeout_read     = timeout_q[TO_READ];
    regs_o.timeout_prog     = timeout_q[TO_PROG];
    regs_o.timeout_erase    = timeout_q[TO_ERASE];
    regs_o.timeout_misc     = timeout_q[TO_MISC];
    regs_o.t_wc             = phy_timing_q[PT_WC];
    regs_o.t_adl            = phy_timing_q[PT_ADL];
    regs_o.t_whr            = phy_timing_q[PT_WHR];
    regs_o.t_rhw            = phy_timing_q[PT_RHW];
    regs_o.t_wb             = phy_timing_q[PT_WB];
    regs_o.t_ccs            = phy_timing_q[PT_CCS];
    regs_o.t_rr             = phy_timing_q[PT_RR];
    regs_o.t_feat           = phy_timing_q[PT_FEAT];
    regs_o.t_dbsy           = phy_timing_q[PT_DBSY];
    regs_o.t_cs             = bus_timing_q[BT_CS];
    regs_o.t_ch             = bus_timing_q[BT_CH];
    regs_o.t_cals           = bus_timing_q[BT_CALS];
    regs_o.t_calh           = bus_timing_q[BT_CALH];
    regs_o.t_clr            = bus_timing_q[BT_CLR];
    regs_o.t_ar             = bus_timing_q[BT_AR];
    regs_o.t_rpre           = bus_timing_q[BT_RPRE];
    regs_o.t_rpst           = bus_timing_q[BT_RPST];
    regs_o.t_wpre           = bus_timing_q[BT_WPRE];
    regs_o.t_wpst           = bus_timing_q[BT_WPST];
    regs_o.t_ceh            = bus_timing_q[BT_CEH];
    regs_o.t_ww             = bus_timing_q[BT_WW];
    regs_o.t_rst            = bus_timing_q[BT_RST];
    regs_o.t_cbsy           = bus_timing_q[BT_CBSY];
    regs_o.t_rcbsy          = bus_timing_q[BT_RCBSY];
    regs_o.rb_wired         = rb_wired_q;
    regs_o.suspend_max      = suspend_ctrl_q.max_suspends;
    regs_o.resume_min       = suspend_ctrl_q.resume_min;
    regs_o.read_pass_max    = sched_ctrl_q.read_pass_max;
    regs_o.merge_wait       = sched_ctrl_q.merge_wait;
    regs_o.read_merge_wait  = read_merge_q;
    regs_o.timeout_axi      = timeout_axi_q;
    regs_o.reissue_max      = recov_ctrl_q.reissue_max;
    regs_o.reset_lun        = recov_ctrl_q.reset_lun;
    regs_o.cache_wait       = cache_wait_q;
    regs_o.rb_fault         = 32'(rb_fault_q);
    regs_o.arb_burst        = arb_burst_q;
    regs_o.ring_rate        = ring_rate_q;
    regs_o.ring_rate_wc     = ring_rate_wc_q;
    regs_o.ring_burst       = ring_burst_q;
    regs_o.ring_base        = ring_base_q;
    regs_o.ring_size_log2   = ring_log2_q;
    regs_o.ring_weight      = ring_weight_q;
    regs_o.cpl_base         = cpl_base_q;
    regs_o.cpl_size_log2    = cpl_log2_q;
    regs_o.cpl_head         = cpl_head_q;
    regs_o.irq_coal_count   = coal_q.count;
    regs_o.irq_coal_timeout = coal_q.timeout;
    regs_o.opcode           = opcode_q;
    regs_o.opcode_valid     = opcode_valid_q;
    regs_o.retry_feat_addr  = retry_feat_q.addr;
    regs_o.retry_feat_valid = retry_feat_q.valid;
    regs_o.retry_default    = retry_default_q;
    regs_o.retry_table      = retry_table_q;
  end

  // Doorbell, abort and die online pulses, registered so that they follow the write by
  // one cycle.
  logic [     NUM_RINGS-1:0] doorbell_q;
  logic                      abort_q;
  logic [TAG_FIELD_BITS-1:0] abort_tag_q;
  logic [      NUM_DIES-1:0] die_online_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_q   <= '0;
      abort_q      <= 1'b0;
      die_online_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        doorbell_q[r] <= wr_doorbell && doorbell_in_range && (32'(ring_sel) == r);
      end
      abort_q      <= wr_abort;
      die_online_q <= wr_die_online ? NUM_DIES'(w1c) : '0;
    end
  end

  assign die_online_o = die_online_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_tag_q <= '0;
    end else if (wr_abort) begin
      abort_tag_q <= wdata_abort.tag;
    end
  end

  always_comb begin
    reg_cmd_o           = '0;
    reg_cmd_o.doorbell  = doorbell_q;
    reg_cmd_o.ring_tail = ring_tail_q;
    reg_cmd_o.abort_req = abort_q;
    reg_cmd_o.abort_tag = abort_tag_q;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_doorbell_onehot :
  assert property (@(posedge clk_i) $onehot0(doorbell_q));
  assert_ring_sizes_in_range :
  assert property (@(posedge clk_i)
    (ring_log2_q[0] <= 4'(MAX_LOG2_SIZE)) && (ring_log2_q[0] >= 4'(MIN_LOG2_SIZE)) &&
    (cpl_log2_q <= 4'(MAX_LOG2_SIZE)) && (cpl_log2_q >= 4'(MIN_LOG2_SIZE)));
  assert_pslverr_only_in_access :
  assert property (@(posedge clk_i) apb_rsp_o.pslverr |-> access);
  assert_address_classes_onehot :
  assert property (@(posedge clk_i) $onehot0(
      {in_ring, in_ring_head, in_opcode, in_retry, in_phy_timing, in_bus_timing, in_timeout}
  ));
`endif

endmodule
