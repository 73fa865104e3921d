// idn_xor_rbctx: the rebuild contexts of the XOR unit. Per context: busy, output frame,
// sector mask, member count, a count of the members absorbed per sector, the sectors that
// failed (a failed member or a buffer ECC error on an absorbed word), the sectors whose
// read-out is queued, and the first failed member die.
// For the command of the cycle (from idn_xor_ctrl): sector_full_o says that this member
// completes its sector (the read-out is queued with its absorb), frame_o and partial_o (the
// sectors holding partial sums, cleared by the end job) are the context's.
// Latency: the command's and the job end's changes take effect at the edge of their
// handshakes; outputs are combinational from the registers and the command's fields.
// Handshakes: none of its own (strobes of accepted commands and job ends).
module idn_xor_rbctx #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           REBUILDS  = idn_xor_pkg::REBUILDS,
    localparam int unsigned           RIDX_BITS = idn_cfg_pkg::clog2_min1(REBUILDS),
    localparam int unsigned           SECTORS   = CFG.page_sectors,
    localparam int unsigned           SEC_BITS  = idn_cfg_pkg::sector_bits(CFG),
    localparam int unsigned           DIE_BITS  = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           FR_BITS   = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Command accepted this cycle
    input  logic                 start_i,
    input  logic                 member_i,
    input  logic                 fail_i,
    input  logic                 end_i,
    input  logic [RIDX_BITS-1:0] cmd_ctx_i,
    input  logic [  FR_BITS-1:0] cmd_frame_i,
    input  logic [  SECTORS-1:0] cmd_mask_i,
    input  logic [ DIE_BITS-1:0] cmd_count_i,
    input  logic [ DIE_BITS-1:0] cmd_die_i,
    input  logic [ SEC_BITS-1:0] cmd_sector_i,
    // For the command's job
    output logic                 sector_full_o,
    output logic [  FR_BITS-1:0] frame_o,
    output logic [  SECTORS-1:0] partial_o,
    // Job ends taken this cycle: an absorb with a buffer ECC error, a rebuild end
    input  logic                 ecc_fail_i,
    input  logic                 end_done_i,
    input  logic [RIDX_BITS-1:0] done_ctx_i,
    input  logic [ SEC_BITS-1:0] done_sector_i,
    input  logic [ DIE_BITS-1:0] done_die_i,
    // Response of a rebuild end: sectors not rebuilt, first failed die, ECC error seen
    output logic [  SECTORS-1:0] end_mask_o,
    output logic [ DIE_BITS-1:0] end_die_o,
    output logic                 end_ecc_o,
    // Status
    output logic [  SECTORS-1:0] failed_o     [REBUILDS],
    output logic [ REBUILDS-1:0] busy_o
);

  if (!idn_xor_pkg::xor_cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_xor_rbctx: invalid configuration");
  end

  logic [REBUILDS-1:0]               busy_q;
  logic [ FR_BITS-1:0]               frame_q    [REBUILDS];
  logic [ SECTORS-1:0]               mask_q     [REBUILDS];
  logic [DIE_BITS-1:0]               count_q    [REBUILDS];
  logic [ SECTORS-1:0][DIE_BITS-1:0] cnt_q      [REBUILDS];
  logic [ SECTORS-1:0]               failed_q   [REBUILDS];
  logic [ SECTORS-1:0]               out_q      [REBUILDS];
  logic [REBUILDS-1:0]               fdie_vld_q;
  logic [DIE_BITS-1:0]               fdie_q     [REBUILDS];
  logic [REBUILDS-1:0]               ecc_q;

  // ---------------------------------------------------------------------------------------
  // The command's context.
  // ---------------------------------------------------------------------------------------
  logic [DIE_BITS-1:0]               cnt_next;

  assign cnt_next = cnt_q[cmd_ctx_i][cmd_sector_i] + 1'b1;
  assign sector_full_o = (cnt_next == count_q[cmd_ctx_i]) && mask_q[cmd_ctx_i][cmd_sector_i] &&
                         !failed_q[cmd_ctx_i][cmd_sector_i];
  assign frame_o = frame_q[cmd_ctx_i];

  always_comb begin
    for (int unsigned k = 0; k < SECTORS; k++) begin
      partial_o[k] = (cnt_q[cmd_ctx_i][k] != '0) && !out_q[cmd_ctx_i][k];
    end
  end

  // A sector is rebuilt when its read-out was queued and it did not fail.
  assign end_mask_o = mask_q[done_ctx_i] & ~(out_q[done_ctx_i] & ~failed_q[done_ctx_i]);
  assign end_die_o  = fdie_vld_q[done_ctx_i] ? fdie_q[done_ctx_i] : '0;
  assign end_ecc_o  = ecc_q[done_ctx_i];

  // ---------------------------------------------------------------------------------------
  // Per context: the command's change and the job end's change merge.
  // ---------------------------------------------------------------------------------------
  logic [REBUILDS-1:0] cmd_here;
  logic [REBUILDS-1:0] ecc_here;
  logic [REBUILDS-1:0] fail_here;
  logic [REBUILDS-1:0] end_here;

  always_comb begin
    for (int unsigned r = 0; r < REBUILDS; r++) begin
      cmd_here[r]  = (32'(cmd_ctx_i) == r);
      ecc_here[r]  = ecc_fail_i && (32'(done_ctx_i) == r);
      end_here[r]  = end_done_i && (32'(done_ctx_i) == r);
      fail_here[r] = cmd_here[r] && fail_i && (cmd_mask_i != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      fdie_vld_q <= '0;
      ecc_q      <= '0;
      for (int unsigned r = 0; r < REBUILDS; r++) begin
        frame_q[r]  <= '0;
        mask_q[r]   <= '0;
        count_q[r]  <= '0;
        cnt_q[r]    <= '0;
        failed_q[r] <= '0;
        out_q[r]    <= '0;
        fdie_q[r]   <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < REBUILDS; r++) begin
        if (cmd_here[r] && start_i) begin
          busy_q[r]     <= 1'b1;
          frame_q[r]    <= cmd_frame_i;
          mask_q[r]     <= cmd_mask_i;
          count_q[r]    <= cmd_count_i;
          cnt_q[r]      <= '0;
          failed_q[r]   <= '0;
          out_q[r]      <= '0;
          fdie_vld_q[r] <= 1'b0;
          ecc_q[r]      <= 1'b0;
        end else begin
          if (end_here[r]) begin
            busy_q[r] <= 1'b0;
          end
          if (cmd_here[r] && member_i) begin
            cnt_q[r][cmd_sector_i] <= cnt_next;
            if (sector_full_o) begin
              out_q[r][cmd_sector_i] <= 1'b1;
            end
          end
          failed_q[r] <= failed_q[r] | (fail_here[r] ? cmd_mask_i : '0) |
                         (ecc_here[r] ? (SECTORS'(1) << done_sector_i) : '0);
          if (ecc_here[r]) begin
            ecc_q[r] <= 1'b1;
          end
          if (!fdie_vld_q[r] && ecc_here[r]) begin
            fdie_vld_q[r] <= 1'b1;
            fdie_q[r]     <= done_die_i;
          end else if (!fdie_vld_q[r] && fail_here[r]) begin
            fdie_vld_q[r] <= 1'b1;
            fdie_q[r]     <= cmd_die_i;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < REBUILDS; r++) begin
      failed_o[r] = failed_q[r];
    end
  end

  assign busy_o = busy_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  localparam int unsigned DIES = idn_cfg_pkg::num_dies(CFG);
  // Assertion-only bitmap of the member sectors absorbed per context.
  logic [DIES-1:0][SECTORS-1:0] absorbed_q[REBUILDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < REBUILDS; r++) begin
        absorbed_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < REBUILDS; r++) begin
        if (start_i && cmd_here[r]) begin
          absorbed_q[r] <= '0;
        end else if (member_i && cmd_here[r]) begin
          absorbed_q[r][cmd_die_i][cmd_sector_i] <= 1'b1;
        end
      end
    end
  end

  assert_context_index_in_range :
  assert property (@(posedge clk_i)
    (start_i || member_i || fail_i || end_i) |-> (32'(cmd_ctx_i) < REBUILDS));
  assert_start_of_free_context :
  assert property (@(posedge clk_i) start_i |-> (!busy_q[cmd_ctx_i] && (cmd_count_i != '0)));
  assert_member_of_busy_context :
  assert property (@(posedge clk_i) (member_i || fail_i || end_i) |-> busy_q[cmd_ctx_i]);
  assert_member_sector_absorbed_once :
  assert property (@(posedge clk_i) member_i |-> !absorbed_q[cmd_ctx_i][cmd_die_i][cmd_sector_i]);
  assert_member_count_below_members :
  assert property (@(posedge clk_i)
    member_i |-> (cnt_q[cmd_ctx_i][cmd_sector_i] < count_q[cmd_ctx_i]));
  assert_job_end_of_busy_context :
  assert property (@(posedge clk_i) (ecc_fail_i || end_done_i) |-> busy_q[done_ctx_i]);
`endif

endmodule
