// idn_regs_stats: the recovery and host statistics counters of the register file
// (STAT_ABORT_LATE, STAT_CTRL_ECC, STAT_DESC_DROP, STAT_REISSUE, STAT_AXI_TIMEOUT). Each is
// a 32-bit counter that saturates at its maximum, cleared only by reset.
// Inputs are pulses (or counts) in the core clock domain; a count is visible to a register
// read in the cycle after its input.
module idn_regs_stats #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           STAT_BITS = 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Events (pulses, or counts per cycle)
    input  logic                        abort_late_i,       // abort after its completion
    input  logic                        ctrl_ecc_fix_i,     // command-memory single-bit fix
    input  logic [                 7:0] desc_drop_i,        // descriptors a fetch dropped
    input  logic [CFG.num_channels-1:0] reissue_i,          // a read re-issued, per channel
    input  logic                        axi_timeout_i,      // an AXI response timed out
    // Counter values
    output logic [       STAT_BITS-1:0] stat_abort_late_o,
    output logic [       STAT_BITS-1:0] stat_ctrl_ecc_o,
    output logic [       STAT_BITS-1:0] stat_desc_drop_o,
    output logic [       STAT_BITS-1:0] stat_reissue_o,
    output logic [       STAT_BITS-1:0] stat_axi_timeout_o
);

  import idn_cfg_pkg::*;

  if (!cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_regs_stats: invalid configuration");
  end

  localparam int unsigned NUM_STATS = 5;
  localparam int unsigned ST_ABORT_LATE = 0;
  localparam int unsigned ST_CTRL_ECC = 1;
  localparam int unsigned ST_DESC_DROP = 2;
  localparam int unsigned ST_REISSUE = 3;
  localparam int unsigned ST_AXI_TIMEOUT = 4;
  localparam logic [STAT_BITS-1:0] STAT_MAX = '1;

  logic [NUM_STATS-1:0][STAT_BITS-1:0] inc;
  logic [NUM_STATS-1:0][STAT_BITS-1:0] stat_q;

  always_comb begin
    inc                 = '0;
    inc[ST_ABORT_LATE]  = STAT_BITS'(abort_late_i);
    inc[ST_CTRL_ECC]    = STAT_BITS'(ctrl_ecc_fix_i);
    inc[ST_DESC_DROP]   = STAT_BITS'(desc_drop_i);
    inc[ST_REISSUE]     = STAT_BITS'($countones(reissue_i));
    inc[ST_AXI_TIMEOUT] = STAT_BITS'(axi_timeout_i);
  end

  // Saturating counters: a count that would pass the maximum stays at the maximum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_STATS; i++) begin
        if (inc[i] != '0) begin
          stat_q[i] <= (stat_q[i] > STAT_MAX - inc[i]) ? STAT_MAX : stat_q[i] + inc[i];
        end
      end
    end
  end

  assign stat_abort_late_o  = stat_q[ST_ABORT_LATE];
  assign stat_ctrl_ecc_o    = stat_q[ST_CTRL_ECC];
  assign stat_desc_drop_o   = stat_q[ST_DESC_DROP];
  assign stat_reissue_o     = stat_q[ST_REISSUE];
  assign stat_axi_timeout_o = stat_q[ST_AXI_TIMEOUT];

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_counters_never_wrap :
  assert property (@(posedge clk_i) stat_q[ST_DESC_DROP] >= $past(stat_q[ST_DESC_DROP]));
`endif

endmodule
