// idn_regfile: APB4 register file of Idaho-NFC in the core clock domain (behind
// idn_apb_cdc). Holds the control, timing, ring, opcode and retry registers and drives them
// into the units as idn_regs_t; turns doorbell and abort writes into idn_reg_cmd_t pulses
// (a doorbell past its ring size is ignored and sets ERR_CAUSE.DOORBELL); collects error
// causes and completion counts from the front end; raises the coalesced completion
// interrupt (count threshold or time-out since the first uncounted completion) and the
// error interrupt. Map: idn_enc_pkg REG_* and doc/registers.rst.
// APB: zero wait states (PREADY high in every access phase); PSLVERR on an unmapped address.
// Latency: a write takes effect the cycle after its access phase; reads are combinational.
module idn_regfile #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   apb_req_t = logic,
    parameter type                   apb_rsp_t = logic
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // APB4 slave
    input  apb_req_t                    apb_req_i,
    output apb_rsp_t                    apb_rsp_o,
    // Register outputs to the units
    output idn_enc_pkg::idn_regs_t      regs_o,
    output idn_enc_pkg::idn_reg_cmd_t   reg_cmd_o,
    // Status from the front end
    input  idn_enc_pkg::idn_fe_status_t fe_status_i,
    // Interrupts (core domain, level)
    output logic                        irq_cpl_o,
    output logic                        irq_err_o
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_regfile: invalid configuration");
  end
  if ($bits(apb_req_t) <= 1 || $bits(apb_rsp_t) <= 1) begin : gen_type_check
    $error("idn_regfile: apb_req_t and apb_rsp_t must be overridden");
  end

  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned RETRY_ENTRIES = 16;
  localparam int unsigned BASE_LO_BITS = 32;
  localparam int unsigned BASE_HI_BITS = HOST_ADDR_BITS - BASE_LO_BITS;
  localparam int unsigned ALIGN_BITS = 6;  // rings and completion queue 64 B aligned
  localparam int unsigned MAX_LOG2_SIZE = 12;  // 4,096 entries per ring at most
  localparam int unsigned MIN_LOG2_SIZE = 1;

  // Reset values of the timing and time-out registers (cycles).
  localparam logic [15:0] RST_T_WC = 16'd2;
  localparam logic [15:0] RST_T_ADL = 16'd8;
  localparam logic [15:0] RST_T_WHR = 16'd8;
  localparam logic [15:0] RST_T_RHW = 16'd8;
  localparam logic [15:0] RST_T_WB = 16'd8;
  localparam logic [15:0] RST_T_CCS = 16'd8;
  localparam logic [15:0] RST_T_RR = 16'd4;
  localparam logic [15:0] RST_T_FEAT = 16'd400;
  localparam logic [15:0] RST_T_DBSY = 16'd200;
  localparam logic [15:0] RST_POLL_INTERVAL = 16'd64;
  localparam logic [31:0] RST_TIMEOUT_READ = 32'd200_000;
  localparam logic [31:0] RST_TIMEOUT_PROG = 32'd1_000_000;
  localparam logic [31:0] RST_TIMEOUT_ERASE = 32'd4_000_000;
  localparam logic [31:0] RST_TIMEOUT_MISC = 32'd200_000;
  localparam logic [15:0] RST_ERASED_THRESH = 16'd64;
  localparam logic [15:0] RST_SCRAMBLE_KEY = 16'h5A5A;
  localparam logic [3:0] RST_RING_LOG2 = 4'd4;
  localparam logic [7:0] RST_RING_WEIGHT = 8'd1;
  localparam logic [7:0] RST_COAL_COUNT = 8'd1;

  // ---------------------------------------------------------------------------------------
  // APB access decode
  // ---------------------------------------------------------------------------------------
  logic        access;
  logic        wr;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [31:0] wmask;
  logic        mapped;
  logic [31:0] rdata;

  // PPROT does not restrict access to this register file.
  logic        unused_pprot;

  assign unused_pprot = ^apb_req_i.pprot;
  assign access       = apb_req_i.psel && apb_req_i.penable;
  assign wr           = access && apb_req_i.pwrite;
  assign addr         = {apb_req_i.paddr[11:2], 2'b00};
  assign wdata        = apb_req_i.pwdata;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  // Merge a write into a register image under the byte strobes.
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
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

  localparam logic [31:0] ALIGN_MASK = ~32'((1 << ALIGN_BITS) - 1);

  // The written value of the addressed register: its current read value merged with the
  // write data under the byte strobes (the read mux below supplies the current value).
  logic [31:0] wval;

  assign wval = merge(rdata, wdata, wmask);

  // Address classes.
  logic       in_ring;
  logic [1:0] ring_sel;
  logic [3:0] ring_off;
  logic       in_ring_head;
  logic       in_opcode;
  logic [4:0] opcode_sel;
  logic       in_retry;
  logic [3:0] retry_sel;

  assign in_ring = (addr >= REG_RING_BASE) && (addr < REG_RING_BASE + 12'(NUM_RINGS * 16));
  assign ring_sel = addr[5:4];
  assign ring_off = addr[3:0];
  assign in_ring_head = (addr >= REG_RING_HEAD) && (addr < REG_RING_HEAD + 12'(NUM_RINGS * 4));
  assign in_opcode = (addr >= REG_OPCODE) && (addr < REG_OPCODE + 12'(NUM_OPCODES * 4));
  assign opcode_sel = addr[6:2];
  assign in_retry = (addr >= REG_RETRY_TABLE) && (addr < REG_RETRY_TABLE + 12'(RETRY_ENTRIES * 4));
  assign retry_sel = addr[5:2];

  // ---------------------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------------------
  logic [               3:0]                     ctrl_q;
  logic [      ERR_BITS-1:0]                     err_cause_q;
  logic [               1:0]                     irq_status_q;
  logic [               1:0]                     irq_enable_q;
  logic [               7:0]                     coal_count_q;
  logic [              23:0]                     coal_timeout_q;
  logic [              15:0]                     erased_thresh_q;
  logic [              15:0]                     scramble_key_q;
  logic [              15:0]                     poll_interval_q;
  logic [              31:0]                     timeout_read_q;
  logic [              31:0]                     timeout_prog_q;
  logic [              31:0]                     timeout_erase_q;
  logic [              31:0]                     timeout_misc_q;
  logic [              15:0]                     t_wc_q;
  logic [              15:0]                     t_adl_q;
  logic [              15:0]                     t_whr_q;
  logic [              15:0]                     t_rhw_q;
  logic [              15:0]                     t_wb_q;
  logic [              15:0]                     t_ccs_q;
  logic [              15:0]                     t_rr_q;
  logic [              15:0]                     t_feat_q;
  logic [              15:0]                     t_dbsy_q;
  logic [     NUM_RINGS-1:0][HOST_ADDR_BITS-1:0] ring_base_q;
  logic [     NUM_RINGS-1:0][               3:0] ring_log2_q;
  logic [     NUM_RINGS-1:0][               7:0] ring_weight_q;
  logic [     NUM_RINGS-1:0][ RING_IDX_BITS-1:0] ring_tail_q;
  logic [HOST_ADDR_BITS-1:0]                     cpl_base_q;
  logic [               3:0]                     cpl_log2_q;
  logic [ RING_IDX_BITS-1:0]                     cpl_head_q;
  logic [   NUM_OPCODES-1:0][               7:0] opcode_q;
  logic [   NUM_OPCODES-1:0]                     opcode_valid_q;
  logic [               7:0]                     retry_feat_q;
  logic                                          retry_feat_valid_q;
  logic [              31:0]                     retry_default_q;
  logic [ RETRY_ENTRIES-1:0][              31:0] retry_table_q;
  logic [              31:0]                     stat_cpl_q;
  logic [              31:0]                     stat_corr_q;

  // Write strobes per register.
  logic                                          wr_err_cause;
  logic                                          wr_irq_status;
  logic                                          wr_abort;
  logic                                          wr_ring_base_lo;
  logic                                          wr_ring_base_hi;
  logic                                          wr_ring_size;
  logic                                          wr_doorbell;
  logic                                          wr_opcode;
  logic                                          wr_retry_table;

  assign wr_err_cause    = wr && (addr == REG_ERR_CAUSE);
  assign wr_irq_status   = wr && (addr == REG_IRQ_STATUS);
  assign wr_abort        = wr && (addr == REG_ABORT);
  assign wr_ring_base_lo = wr && in_ring && (ring_off == 4'h0);
  assign wr_ring_base_hi = wr && in_ring && (ring_off == 4'h4);
  assign wr_ring_size    = wr && in_ring && (ring_off == 4'h8);
  assign wr_doorbell     = wr && in_ring && (ring_off == 4'hC);
  assign wr_opcode       = wr && in_opcode;
  assign wr_retry_table  = wr && in_retry;

  // A doorbell is accepted only with an index inside its ring.
  logic [RING_IDX_BITS-1:0] doorbell_value;
  logic                     doorbell_in_range;

  assign doorbell_value    = wdata[RING_IDX_BITS-1:0];
  assign doorbell_in_range = (32'(doorbell_value) >> ring_log2_q[ring_sel]) == 0;

  // ---------------------------------------------------------------------------------------
  // Plain configuration registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q             <= '0;
      irq_enable_q       <= '0;
      coal_count_q       <= RST_COAL_COUNT;
      coal_timeout_q     <= '0;
      erased_thresh_q    <= RST_ERASED_THRESH;
      scramble_key_q     <= RST_SCRAMBLE_KEY;
      poll_interval_q    <= RST_POLL_INTERVAL;
      timeout_read_q     <= RST_TIMEOUT_READ;
      timeout_prog_q     <= RST_TIMEOUT_PROG;
      timeout_erase_q    <= RST_TIMEOUT_ERASE;
      timeout_misc_q     <= RST_TIMEOUT_MISC;
      t_wc_q             <= RST_T_WC;
      t_adl_q            <= RST_T_ADL;
      t_whr_q            <= RST_T_WHR;
      t_rhw_q            <= RST_T_RHW;
      t_wb_q             <= RST_T_WB;
      t_ccs_q            <= RST_T_CCS;
      t_rr_q             <= RST_T_RR;
      t_feat_q           <= RST_T_FEAT;
      t_dbsy_q           <= RST_T_DBSY;
      cpl_base_q         <= '0;
      cpl_log2_q         <= RST_RING_LOG2;
      cpl_head_q         <= '0;
      retry_feat_q       <= '0;
      retry_feat_valid_q <= 1'b0;
      retry_default_q    <= '0;
    end else if (wr) begin
      unique case (addr)
        REG_CTRL:          ctrl_q <= wval[3:0];
        REG_IRQ_ENABLE:    irq_enable_q <= wval[1:0];
        REG_IRQ_COAL: begin
          coal_count_q   <= wval[7:0];
          coal_timeout_q <= wval[31:8];
        end
        REG_ERASED_THRESH: erased_thresh_q <= wval[15:0];
        REG_SCRAMBLE_KEY:  scramble_key_q <= wval[15:0];
        REG_POLL_INTERVAL: poll_interval_q <= wval[15:0];
        REG_TIMEOUT_READ:  timeout_read_q <= wval;
        REG_TIMEOUT_PROG:  timeout_prog_q <= wval;
        REG_TIMEOUT_ERASE: timeout_erase_q <= wval;
        REG_TIMEOUT_MISC:  timeout_misc_q <= wval;
        REG_T_WC:          t_wc_q <= wval[15:0];
        REG_T_ADL:         t_adl_q <= wval[15:0];
        REG_T_WHR:         t_whr_q <= wval[15:0];
        REG_T_RHW:         t_rhw_q <= wval[15:0];
        REG_T_WB:          t_wb_q <= wval[15:0];
        REG_T_CCS:         t_ccs_q <= wval[15:0];
        REG_T_RR:          t_rr_q <= wval[15:0];
        REG_T_FEAT:        t_feat_q <= wval[15:0];
        REG_T_DBSY:        t_dbsy_q <= wval[15:0];
        REG_CPL_BASE_LO:   cpl_base_q[BASE_LO_BITS-1:0] <= wval & ALIGN_MASK;
        REG_CPL_BASE_HI:   cpl_base_q[HOST_ADDR_BITS-1:BASE_LO_BITS] <= wval[BASE_HI_BITS-1:0];
        REG_CPL_SIZE:      cpl_log2_q <= clamp_log2(wval[3:0]);
        REG_CPL_HEAD:      cpl_head_q <= wval[RING_IDX_BITS-1:0];
        REG_RETRY_FEAT: begin
          retry_feat_q       <= wval[7:0];
          retry_feat_valid_q <= wval[8];
        end
        REG_RETRY_DEFAULT: retry_default_q <= wval;
        default:           ;
      endcase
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
        ring_log2_q[ring_sel]   <= clamp_log2(wval[3:0]);
        ring_weight_q[ring_sel] <= wval[15:8];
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
      opcode_q[opcode_sel]       <= wval[7:0];
      opcode_valid_q[opcode_sel] <= wval[8];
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

  // ---------------------------------------------------------------------------------------
  // Error causes (W1C), statistics
  // ---------------------------------------------------------------------------------------
  logic [ERR_BITS-1:0] err_set;

  always_comb begin
    err_set = fe_status_i.err_set;
    if (wr_doorbell && !doorbell_in_range) begin
      err_set[ERR_DOORBELL] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_cause_q <= '0;
    end else begin
      // A new cause in the same cycle as its clear stays set.
      err_cause_q <= (err_cause_q & ~((wr_err_cause ? wdata[ERR_BITS-1:0] : '0) &
                                      wmask[ERR_BITS-1:0])) | err_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_cpl_q  <= '0;
      stat_corr_q <= '0;
    end else begin
      if (fe_status_i.cpl_written) begin
        stat_cpl_q <= stat_cpl_q + 1'b1;
      end
      stat_corr_q <= stat_corr_q + 32'(fe_status_i.corrected_bits);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion interrupt coalescing: raise IRQ_STATUS.CPL after coal_count completions or
  // coal_timeout cycles after the first completion not yet signalled (0 disables the timer).
  // ---------------------------------------------------------------------------------------
  logic [ 7:0] coal_pending_q;
  logic [23:0] coal_timer_q;
  logic [ 7:0] coal_pending_next;
  logic [ 7:0] coal_threshold;
  logic        coal_fire;

  assign coal_pending_next = coal_pending_q + (fe_status_i.cpl_written ? 8'd1 : 8'd0);
  assign coal_threshold = (coal_count_q == '0) ? 8'd1 : coal_count_q;
  assign coal_fire         = (coal_pending_next >= coal_threshold) ||
                             ((coal_timeout_q != '0) && (coal_pending_q != '0) &&
                              (coal_timer_q >= coal_timeout_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coal_pending_q <= '0;
      coal_timer_q   <= '0;
    end else if (coal_fire) begin
      coal_pending_q <= '0;
      coal_timer_q   <= '0;
    end else begin
      coal_pending_q <= coal_pending_next;
      if (coal_pending_q != '0 && coal_timer_q != '1) begin
        coal_timer_q <= coal_timer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q[IRQ_CPL] <= (irq_status_q[IRQ_CPL] &&
                                !(wr_irq_status && wdata[IRQ_CPL] && wmask[IRQ_CPL])) ||
                               coal_fire;
      irq_status_q[IRQ_ERR] <= (err_cause_q != '0) || (err_set != '0);
    end
  end

  assign irq_cpl_o = irq_status_q[IRQ_CPL] && irq_enable_q[IRQ_CPL];
  assign irq_err_o = irq_status_q[IRQ_ERR] && irq_enable_q[IRQ_ERR];

  // ---------------------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------------------
  logic [31:0] cfg_info;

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
        4'h0: rdata = ring_base_q[ring_sel][BASE_LO_BITS-1:0];
        4'h4: rdata = 32'(ring_base_q[ring_sel][HOST_ADDR_BITS-1:BASE_LO_BITS]);
        4'h8: rdata = {16'h0, ring_weight_q[ring_sel], 4'h0, ring_log2_q[ring_sel]};
        default: rdata = 32'(ring_tail_q[ring_sel]);
      endcase
    end else if (in_ring_head) begin
      rdata = 32'(fe_status_i.ring_head[addr[3:2]]);
    end else if (in_opcode) begin
      rdata = {23'h0, opcode_valid_q[opcode_sel], opcode_q[opcode_sel]};
    end else if (in_retry) begin
      rdata = retry_table_q[retry_sel];
    end else begin
      unique case (addr)
        REG_ID:            rdata = ID_VALUE;
        REG_CFG_INFO:      rdata = cfg_info;
        REG_CTRL:          rdata = 32'(ctrl_q);
        REG_STATUS:        rdata = 32'(fe_status_i.idle);
        REG_ERR_CAUSE:     rdata = 32'(err_cause_q);
        REG_IRQ_STATUS:    rdata = 32'(irq_status_q);
        REG_IRQ_ENABLE:    rdata = 32'(irq_enable_q);
        REG_IRQ_COAL:      rdata = {coal_timeout_q, coal_count_q};
        REG_ABORT:         rdata = '0;
        REG_ERASED_THRESH: rdata = 32'(erased_thresh_q);
        REG_SCRAMBLE_KEY:  rdata = 32'(scramble_key_q);
        REG_POLL_INTERVAL: rdata = 32'(poll_interval_q);
        REG_TIMEOUT_READ:  rdata = timeout_read_q;
        REG_TIMEOUT_PROG:  rdata = timeout_prog_q;
        REG_TIMEOUT_ERASE: rdata = timeout_erase_q;
        REG_TIMEOUT_MISC:  rdata = timeout_misc_q;
        REG_T_WC:          rdata = 32'(t_wc_q);
        REG_T_ADL:         rdata = 32'(t_adl_q);
        REG_T_WHR:         rdata = 32'(t_whr_q);
        REG_T_RHW:         rdata = 32'(t_rhw_q);
        REG_T_WB:          rdata = 32'(t_wb_q);
        REG_T_CCS:         rdata = 32'(t_ccs_q);
        REG_T_RR:          rdata = 32'(t_rr_q);
        REG_T_FEAT:        rdata = 32'(t_feat_q);
        REG_T_DBSY:        rdata = 32'(t_dbsy_q);
        REG_CPL_BASE_LO:   rdata = cpl_base_q[BASE_LO_BITS-1:0];
        REG_CPL_BASE_HI:   rdata = 32'(cpl_base_q[HOST_ADDR_BITS-1:BASE_LO_BITS]);
        REG_CPL_SIZE:      rdata = 32'(cpl_log2_q);
        REG_CPL_HEAD:      rdata = 32'(cpl_head_q);
        REG_CPL_TAIL:      rdata = 32'(fe_status_i.cpl_tail);
        REG_RETRY_FEAT:    rdata = {23'h0, retry_feat_valid_q, retry_feat_q};
        REG_RETRY_DEFAULT: rdata = retry_default_q;
        REG_STAT_CPL:      rdata = stat_cpl_q;
        REG_STAT_CORR:     rdata = stat_corr_q;
        default:           mapped = 1'b0;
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
    regs_o.enable           = ctrl_q[CTRL_ENABLE];
    regs_o.scramble_en      = ctrl_q[CTRL_SCRAMBLE];
    regs_o.suspend_en       = ctrl_q[CTRL_SUSPEND];
    regs_o.poll_rb          = ctrl_q[CTRL_POLL_RB];
    regs_o.erased_thresh    = erased_thresh_q;
    regs_o.scramble_key     = scramble_key_q;
    regs_o.poll_interval    = poll_interval_q;
    regs_o.timeout_read     = timeout_read_q;
    regs_o.timeout_prog     = timeout_prog_q;
    regs_o.timeout_erase    = timeout_erase_q;
    regs_o.timeout_misc     = timeout_misc_q;
    regs_o.t_wc             = t_wc_q;
    regs_o.t_adl            = t_adl_q;
    regs_o.t_whr            = t_whr_q;
    regs_o.t_rhw            = t_rhw_q;
    regs_o.t_wb             = t_wb_q;
    regs_o.t_ccs            = t_ccs_q;
    regs_o.t_rr             = t_rr_q;
    regs_o.t_feat           = t_feat_q;
    regs_o.t_dbsy           = t_dbsy_q;
    // The registers below are defined in idn_enc_pkg and held at their reset values here
    // until the register file implements them.
    regs_o.t_cs             = RST_T_CS;
    regs_o.t_ch             = RST_T_CH;
    regs_o.t_cals           = RST_T_CALS;
    regs_o.t_calh           = RST_T_CALH;
    regs_o.t_clr            = RST_T_CLR;
    regs_o.t_ar             = RST_T_AR;
    regs_o.t_rpre           = RST_T_RPRE;
    regs_o.t_rpst           = RST_T_RPST;
    regs_o.t_wpre           = RST_T_WPRE;
    regs_o.t_wpst           = RST_T_WPST;
    regs_o.t_ceh            = RST_T_CEH;
    regs_o.t_ww             = RST_T_WW;
    regs_o.t_rst            = RST_T_RST;
    regs_o.t_cbsy           = RST_T_CBSY;
    regs_o.t_rcbsy          = RST_T_RCBSY;
    regs_o.rb_wired         = RST_RB_WIRED;
    regs_o.suspend_max      = RST_SUSPEND_MAX;
    regs_o.resume_min       = RST_RESUME_MIN;
    regs_o.read_pass_max    = RST_READ_PASS_MAX;
    regs_o.ring_base        = ring_base_q;
    regs_o.ring_size_log2   = ring_log2_q;
    regs_o.ring_weight      = ring_weight_q;
    regs_o.cpl_base         = cpl_base_q;
    regs_o.cpl_size_log2    = cpl_log2_q;
    regs_o.cpl_head         = cpl_head_q;
    regs_o.irq_coal_count   = coal_count_q;
    regs_o.irq_coal_timeout = coal_timeout_q;
    regs_o.opcode           = opcode_q;
    regs_o.opcode_valid     = opcode_valid_q;
    regs_o.retry_feat_addr  = retry_feat_q;
    regs_o.retry_feat_valid = retry_feat_valid_q;
    regs_o.retry_default    = retry_default_q;
    regs_o.retry_table      = retry_table_q;
  end

  // Doorbell and abort pulses, registered so that they follow the write by one cycle.
  logic [NUM_RINGS-1:0] doorbell_q;
  logic                 abort_q;
  logic [          7:0] abort_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_q  <= '0;
      abort_q     <= 1'b0;
      abort_tag_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        doorbell_q[r] <= wr_doorbell && doorbell_in_range && (32'(ring_sel) == r);
      end
      abort_q <= wr_abort;
      if (wr_abort) begin
        abort_tag_q <= wdata[7:0];
      end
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
`endif

endmodule
