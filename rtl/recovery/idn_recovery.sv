// idn_recovery: the recovery decisions of the front end, applied to a command whose data
// jobs, sector results and NAND completion have all drained (the tag table's update stage
// asks once per drained command). Decides between a read retry and a completion: a read
// with failed sectors retries while retries < the descriptor's retry_max and the retry
// feature is valid, re-reading only the failed sectors through read-retry table entry
// (retry_first + retries) mod 16 (retry_idx = entry + 1). A read that a channel reset cut
// (NST_FLUSHED, or a sector answered during its channel's flush) is issued again while its
// re-issues < reissue_max: the sectors not yet delivered, at the retry step of the cut
// attempt (the same retry_idx), no retry counted; its sector results are not its result.
// Otherwise the status follows
// the order of the recovery chapter: AXI error, abort before the die, die offline, reset
// failure, time-out, channel reset, status FAIL, a program's data-in buffer ECC
// (NST_BUF_ECC), a sector whose codec records did not pair, a read's buffer ECC (sector or
// copy), sector results; no retry after a pairing error or at an offline die.
// abort_late_o says an abort was asked but the die had taken the command (its NAND result
// is reported); plane_fail_o copies the NAND completion's per-plane FAIL bits.
// stop_o says no further data job may start: any AXI error; an abort before the command
// reached the die scheduler; a read whose NAND completion ended it early.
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
    output logic                                          reissue_o,
    output logic                   [                 4:0] reissue_idx_o,
    output logic                   [CFG.page_sectors-1:0] reissue_mask_o,
    output logic                   [                 7:0] status_o,
    output logic                                          abort_late_o,
    output logic                   [                 1:0] plane_fail_o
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
  logic is_reset;
  logic retry_allowed;
  logic ended_early;
  logic not_executed;
  logic prior_attempt;
  logic [3:0] retry_entry;
  logic [3:0] step_entry;  // the table entry of the attempt that ended
  logic reissue_allowed;
  logic flushed;

  assign is_read = (stat_i.op == NOP_READ);
  assign is_reset = (stat_i.op == NOP_RESET);
  // A read that a time-out, flush or scheduler abort ended early copies no further sector:
  // its status is fixed by the NAND completion.
  assign ended_early = prog_i.done_seen && idn_fe_pkg::nst_ends_read(3'(prog_i.nst));
  // An abort stops the data jobs only before the command reached the die scheduler
  // (program data copy and encode); a command the scheduler accepted runs to its end
  // unless the scheduler drops it.
  assign stop_o = prog_i.axi_err || (abort_i && !prog_i.sched_sent) || (is_read && ended_early);

  // A retry needs a clean NAND completion: a time-out, flush or abort ends the command.
  // A pairing error is a fault of the controller's receive path, not of the flash: a retry
  // through the read-retry table would change the die's read levels for nothing, so the
  // read completes with ST_PAIR_ERROR and firmware reads again. An offline die ends with
  // NST_OFFLINE, which is not NST_OK.
  // An attempt a channel reset cut: its NAND completion says so, or the codec answered one
  // of its sectors during the channel's flush (SEC_PAIR_ERR marked PAIR_FLUSHED: the job
  // was still in the adapter when the flush came, its drain having expired), while the
  // die itself finished the read. Either way the sectors it did not deliver are read again
  // by the re-issue; their results (SEC_PAIR_ERR of the flush, or any other) are not the
  // read's result, so a flush never completes a read ST_PAIR_ERROR.
  assign flushed = (prog_i.nst == NST_FLUSHED) ||
                   (prog_i.flush_cut && ((prog_i.nst == NST_OK) || (prog_i.nst == NST_FAIL)));

  assign retry_allowed = is_read && !stat_i.raw && !stop_o && !abort_i && !prog_i.pair_err &&
                         !prog_i.flush_cut && (prog_i.nst == NST_OK) && (prog_i.failed != '0) &&
                         regs_i.retry_feat_valid && (prog_i.retries < stat_i.retry_max);

  assign retry_entry = stat_i.retry_first + prog_i.retries;
  assign retry_o = retry_allowed;
  assign retry_idx_o = {1'b0, retry_entry} + 5'd1;
  assign retry_mask_o = prog_i.failed;

  // Re-issue after a channel reset: the die did not finish the read, the data already in
  // host memory stays (delivered sectors are not read or copied again). An AXI error or an
  // abort asked for the command ends it instead; a read with nothing left to deliver
  // completes.
  assign step_entry = stat_i.retry_first + prog_i.retries - 4'd1;
  assign reissue_mask_o = stat_i.mask & ~prog_i.delivered;
  assign reissue_idx_o = (prog_i.retries == '0) ? 5'd0 : ({1'b0, step_entry} + 5'd1);
  assign reissue_allowed = is_read && prog_i.done_seen && flushed &&
                           !prog_i.axi_err && !abort_i && (reissue_mask_o != '0) &&
                           (prog_i.reissues < regs_i.reissue_max);
  assign reissue_o = reissue_allowed;

  // The die never executed the command: stopped before the scheduler, or dropped from a
  // queue on the first attempt (a read dropped on a retry or a re-issue was executed
  // before).
  assign prior_attempt = is_read && ((prog_i.retries != '0) || (prog_i.reissues != '0));
  assign not_executed = (abort_i && !prog_i.sched_sent) ||
                        ((prog_i.nst == NST_ABORTED) && !prior_attempt);

  always_comb begin : proc_status
    status_o = ST_SUCCESS;
    if (prog_i.axi_err) begin
      status_o = ST_AXI_ERROR;
    end else if (not_executed) begin
      status_o = ST_ABORTED;
    end else if (prog_i.nst == NST_OFFLINE) begin
      // The die is offline: the operation was never sent to it.
      status_o = ST_DIE_OFFLINE;
    end else if (is_reset && (prog_i.nst != NST_OK)) begin
      status_o = ST_RESET_FAIL;
    end else if (prog_i.nst == NST_TIMEOUT) begin
      status_o = ST_TIMEOUT;
    end else if (is_read ? flushed : (prog_i.nst == NST_FLUSHED)) begin
      status_o = ST_CHAN_RESET;
    end else if (!is_read && (prog_i.nst == NST_FAIL)) begin
      status_o = (stat_i.op == NOP_PROGRAM) ? ST_PROGRAM_FAIL : ST_ERASE_FAIL;
    end else if (prog_i.nst == NST_BUF_ECC) begin
      // A program whose data-in met a double-bit buffer error: not confirmed, the page is
      // left unprogrammed.
      status_o = ST_BUF_ECC;
    end else if (is_read && prog_i.pair_err) begin
      // Sectors not decoded and not delivered.
      status_o = ST_PAIR_ERROR;
    end else if (is_read && prog_i.buf_ecc) begin
      status_o = ST_BUF_ECC;
    end else if (is_read && (prog_i.uncorr || (prog_i.failed != '0 && !prog_i.crc_err))) begin
      // Sectors still failed without a result of their own: a retry dropped by an abort.
      status_o = ST_UNCORRECTABLE;
    end else if (is_read && prog_i.crc_err) begin
      status_o = ST_CRC_ERROR;
    end else if (is_read && (prog_i.erased == stat_i.mask)) begin
      status_o = ST_ERASED;
    end
  end

  // An offline die took nothing: no abort came too late for it.
  assign abort_late_o = (abort_i && !not_executed && (prog_i.nst != NST_OFFLINE)) || prog_i.late;
  assign plane_fail_o = prog_i.plane_fail;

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
  assert_no_retry_of_pairing_error :
  assert property (@(posedge clk_i) (decide_i && prog_i.pair_err) |-> !retry_o);
  assert_offline_reported :
  assert property (@(posedge clk_i)
    (decide_i && prog_i.done_seen && (prog_i.nst == NST_OFFLINE) && !prog_i.axi_err &&
     !not_executed) |-> (status_o == ST_DIE_OFFLINE));
  assert_no_retry_after_stop :
  assert property (@(posedge clk_i) (decide_i && stop_o) |-> !retry_o);
  assert_reissue_only_of_flushed_reads :
  assert property (@(posedge clk_i) (decide_i && reissue_o) |-> (is_read && flushed && !retry_o));
  // A read a flush cut never completes ST_PAIR_ERROR and is never retried.
  assert_flushed_read_no_pair_error :
  assert property (@(posedge clk_i)
    (decide_i && is_read && flushed) |-> (status_o != ST_PAIR_ERROR));
  assert_no_retry_of_flushed_read :
  assert property (@(posedge clk_i) (decide_i && prog_i.flush_cut) |-> !retry_o);
  assert_reissue_within_command :
  assert property (@(posedge clk_i)
    (decide_i && reissue_o) |->
    ((reissue_mask_o != '0) && ((reissue_mask_o & ~stat_i.mask) == '0)));
  assert_reissue_bounded :
  assert property (@(posedge clk_i)
    (decide_i && reissue_o) |-> (prog_i.reissues < regs_i.reissue_max));
  // The die ran a command whose NAND completion is OK, FAIL or BUF_ECC: never reported
  // ABORTED.
  assert_executed_never_aborted :
  assert property (@(posedge clk_i)
    (decide_i && !retry_o && prog_i.done_seen &&
     ((prog_i.nst == NST_OK) || (prog_i.nst == NST_FAIL) || (prog_i.nst == NST_BUF_ECC))) |->
    (status_o != ST_ABORTED));
  // A program that met a double-bit buffer error in its data-in reports it.
  assert_program_buf_ecc_reported :
  assert property (@(posedge clk_i)
    (decide_i && prog_i.done_seen && (prog_i.nst == NST_BUF_ECC) && !prog_i.axi_err &&
     !not_executed) |-> (status_o == ST_BUF_ECC));
  assert_abort_reported_once :
  assert property (@(posedge clk_i)
    (decide_i && !retry_o && abort_i) |-> ((status_o == ST_ABORTED) != abort_late_o) ||
    prog_i.late || prog_i.axi_err || (status_o == ST_DIE_OFFLINE));
`endif

endmodule
