// idn_recovery: the recovery decisions of the front end, applied to a command whose data
// jobs, sector results and NAND completion have all drained (the tag table's update stage
// asks once per drained command). Decides between a read retry and a completion status:
// a read with failed sectors retries through the next entry of the read-retry table
// (retry_idx = retries + 1) while retries < the descriptor's retry_max and the retry
// feature is valid, re-issuing only the failed sectors; otherwise the status follows
// AXI error > abort > time-out > scheduler abort > status FAIL > sector results.
// stop_o says no further data job may start for the command (abort or AXI error).
// Latency: zero (combinational). No handshakes.
module idn_recovery #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type fe_static_t = logic,
    parameter type fe_prog_t = logic
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Configuration
    input  idn_enc_pkg::idn_regs_t                        regs_i,
    // Command state after the current event; decide_i: the decision is used this cycle
    input  logic                                          decide_i,
    input  logic                                          abort_i,
    input  fe_static_t                                    stat_i,
    input  fe_prog_t                                      prog_i,
    // Decisions
    output logic                                          stop_o,
    output logic                                          retry_o,
    output logic                   [                 4:0] retry_idx_o,
    output logic                   [CFG.page_sectors-1:0] retry_mask_o,
    output logic                   [                 7:0] status_o
);

  import idn_enc_pkg::*;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_recovery: invalid configuration");
  end
  if ($bits(fe_static_t) <= 1) begin : gen_static_check
    $error("idn_recovery: fe_static_t not overridden");
  end
  if ($bits(fe_prog_t) <= 1) begin : gen_prog_check
    $error("idn_recovery: fe_prog_t not overridden");
  end

  logic is_read;
  logic retry_allowed;

  assign stop_o = abort_i || prog_i.axi_err;
  assign is_read = (stat_i.op == NOP_READ);

  // A retry needs a clean NAND completion: a time-out or scheduler abort ends the command.
  assign retry_allowed = is_read && !stat_i.raw && !stop_o && (prog_i.nst == NST_OK) &&
                         (prog_i.failed != '0) && regs_i.retry_feat_valid &&
                         (prog_i.retries < stat_i.retry_max);

  assign retry_o = retry_allowed;
  assign retry_idx_o = {1'b0, prog_i.retries} + 5'd1;
  assign retry_mask_o = prog_i.failed;

  always_comb begin : proc_status
    status_o = ST_SUCCESS;
    if (prog_i.axi_err) begin
      status_o = ST_AXI_ERROR;
    end else if (abort_i) begin
      status_o = ST_ABORTED;
    end else if (prog_i.nst == NST_TIMEOUT) begin
      status_o = ST_TIMEOUT;
    end else if (prog_i.nst == NST_ABORTED) begin
      status_o = ST_ABORTED;
    end else if (!is_read && (prog_i.nst == NST_FAIL)) begin
      status_o = (stat_i.op == NOP_PROGRAM) ? ST_PROGRAM_FAIL : ST_ERASE_FAIL;
    end else if (is_read && prog_i.uncorr) begin
      status_o = ST_UNCORRECTABLE;
    end else if (is_read && prog_i.crc_err) begin
      status_o = ST_CRC_ERROR;
    end else if (is_read && (prog_i.erased == stat_i.mask)) begin
      status_o = ST_ERASED;
    end
  end

  // Fields of the register and tag-table structs the decisions do not depend on.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, stat_i, prog_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_retry_only_for_ecc_reads :
  assert property (@(posedge clk_i) (decide_i && retry_o) |-> (is_read && !stat_i.raw));
  assert_retry_mask_within_command :
  assert property (@(posedge clk_i)
    (decide_i && retry_o) |-> ((retry_mask_o & ~stat_i.mask) == '0));
  assert_no_retry_after_stop :
  assert property (@(posedge clk_i) (decide_i && stop_o) |-> !retry_o);
`endif

endmodule
