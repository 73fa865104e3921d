// idn_seq_die_status: completion statuses of one die context: the status of the main op,
// of a preempting read and of a cache sequence's predecessor (prior op), the status byte
// and the FAIL bit per plane kept for each, and the completions pending. A time-out ends
// every op in progress with NST_TIMEOUT, a channel reset with NST_FLUSHED; a program's
// status comes from SR_FAIL at its ready; a cache program's predecessor gets SR_FAIL at
// its successor's 15h ready (SR_FAILC when that byte shows SR_ARDY: the successor's program
// has ended too) and SR_FAILC at its successor's 10h ready, per plane from the 78h reads
// of a two-plane program (read again when the last byte shows SR_ARDY, pst_again_o); a
// program whose data-in met a buffer error ends with NST_BUF_ECC; an op to an offline die
// ends with NST_OFFLINE.
// Latency: statuses and pending completions change the cycle after their event.
// Handshakes: none (events from the operation flow; done_fire_i removes done_sel_i).
module idn_seq_die_status (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Ops in progress
    input  logic                            main_two_i,
    input  logic                            pre_two_i,
    input  logic                            prior_two_i,
    input  logic                            cur_two_i,          // the op of the data out
    input  logic                            prior_valid_i,
    input  logic                            cur_pre_i,          // the preempting read runs
    input  logic                            cur_prior_i,        // the data out is the prior op's
    // Events of the operation flow
    input  logic                            ev_rst_fail_i,      // a reset command timed out
    input  logic                            ev_offline_i,       // the die is offline
    input  logic                            ev_end_i,           // time-out or channel reset
    input  logic                            ev_end_tmo_i,       // ... a time-out
    input  logic                            ev_flush_main_i,    // reset at the chain wait
    input  logic                            ev_flush_resume_i,  // reset instead of a resume
    input  logic                            ev_ready_i,
    input  idn_seq_pkg::busy_e              bp_i,
    input  logic                            promote_i,          // a continuation starts
    input  logic                            ev_buf_ecc_i,       // confirm dropped: buffer error
    input  logic                            op_start_i,         // an op's first job starts
    input  logic                            do_end_i,           // a data out ended
    input  logic                            free_end_i,         // program frames released
    input  logic                            main_cont_i,        // the main program goes on
    input  logic                            done_fire_i,
    input  logic                      [5:0] done_sel_i,
    // Busy wait results
    input  logic                      [7:0] poll_sr_i,
    input  logic                      [1:0] poll_pf_i,
    input  logic                      [1:0] poll_pfc_i,
    // Statuses and pending completions: [1:0] main, [3:2] preempting read, [5:4] prior op
    output logic                      [5:0] done_pend_o,
    output idn_enc_pkg::nand_status_e       main_st_o,
    output idn_enc_pkg::nand_status_e       pre_st_o,
    output idn_enc_pkg::nand_status_e       prior_st_o,
    output logic                      [7:0] main_sr_o,
    output logic                      [7:0] pre_sr_o,
    output logic                      [7:0] prior_sr_o,
    output logic                      [1:0] main_pf_o,
    output logic                            main_pf_valid_o,
    output logic                      [1:0] prior_pf_o,
    output logic                            prior_pf_valid_o,
    // The per-plane status reads of a predecessor are read again (its FAILC)
    output logic                            pst_again_o
);

  import idn_enc_pkg::*;
  import idn_seq_pkg::*;

  nand_status_e       main_st_q;
  nand_status_e       main_st_d;
  nand_status_e       pre_st_q;
  nand_status_e       pre_st_d;
  nand_status_e       prior_st_q;
  nand_status_e       prior_st_d;
  logic         [5:0] done_pend_q;
  logic         [5:0] done_pend_d;
  logic         [7:0] main_sr_q;
  logic         [7:0] pre_sr_q;
  logic         [7:0] prior_sr_q;
  logic         [1:0] main_pf_q;
  logic               main_pf_valid_q;
  logic         [1:0] prior_pf_q;
  logic               prior_pf_valid_q;
  pstat_e             pst_kind_q;
  logic               prior_by_c;  // at a 15h ready: FAILC holds the predecessor's result
  logic               prior_fail;
  logic               pst_again;

  assign prior_by_c = (bp_i == BP_CPROG) && poll_sr_i[SR_ARDY];
  assign prior_fail = prior_by_c ? poll_sr_i[SR_FAILC] : poll_sr_i[SR_FAIL];
  assign pst_again   = ev_ready_i && (bp_i == BP_PSTAT) && (pst_kind_q == PS_PRIOR) &&
                       poll_sr_i[SR_ARDY];
  assign pst_again_o = pst_again;

  always_comb begin : completion_status
    main_st_d   = main_st_q;
    pre_st_d    = pre_st_q;
    prior_st_d  = prior_st_q;
    done_pend_d = done_pend_q;
    if (ev_rst_fail_i) begin
      main_st_d        = NST_RST_FAIL;
      done_pend_d[1:0] = 2'b01;
    end else if (ev_offline_i) begin
      // Not sent to the die: the done of each plane says so.
      main_st_d        = NST_OFFLINE;
      done_pend_d[1:0] = {main_two_i, 1'b1};
    end else if (ev_end_i) begin
      // The reset ends a suspended program or erase together with the preempting read, and
      // a cache sequence's predecessor together with its successor.
      main_st_d        = ev_end_tmo_i ? NST_TIMEOUT : NST_FLUSHED;
      done_pend_d[1:0] = {main_two_i, 1'b1};
      if (cur_pre_i) begin
        pre_st_d         = ev_end_tmo_i ? NST_TIMEOUT : NST_FLUSHED;
        done_pend_d[3:2] = {pre_two_i, 1'b1};
      end
      if (prior_valid_i) begin
        prior_st_d       = ev_end_tmo_i ? NST_TIMEOUT : NST_FLUSHED;
        done_pend_d[5:4] = {prior_two_i, 1'b1};
      end
    end else if (ev_flush_main_i) begin
      main_st_d        = NST_FLUSHED;
      done_pend_d[1:0] = {main_two_i, 1'b1};
    end else if (ev_buf_ecc_i) begin
      // The program's data-in met a double-bit buffer error: it was not confirmed.
      main_st_d = NST_BUF_ECC;
    end else if (ev_flush_resume_i) begin
      // The preempting read's dones have left; the suspended operation ends.
      main_st_d        = NST_FLUSHED;
      done_pend_d      = '0;
      done_pend_d[1:0] = {main_two_i, 1'b1};
    end else if (ev_ready_i && ((bp_i == BP_PE) || (bp_i == BP_CEND))) begin
      // After the last page of a cache program FAILC is the predecessor's result.
      main_st_d  = poll_sr_i[SR_FAIL] ? NST_FAIL : NST_OK;
      prior_st_d = poll_sr_i[SR_FAILC] ? NST_FAIL : NST_OK;
    end else if (ev_ready_i && ((bp_i == BP_CPROG) || (bp_i == BP_BUF_ARDY))) begin
      // The successor's confirm was taken once the predecessor's array program ended: FAIL
      // is the predecessor's, FAILC once the successor's program has ended too (SR_ARDY).
      prior_st_d = prior_fail ? NST_FAIL : NST_OK;
    end else if (promote_i) begin
      prior_st_d = NST_OK;
    end else if (ev_ready_i && (bp_i == BP_RESET)) begin
      main_st_d        = NST_OK;
      done_pend_d[1:0] = 2'b01;
    end else if (do_end_i && cur_pre_i) begin
      pre_st_d         = NST_OK;
      done_pend_d[3:2] = {cur_two_i, 1'b1};
    end else if (do_end_i && cur_prior_i) begin
      prior_st_d       = NST_OK;
      done_pend_d[5:4] = {cur_two_i, 1'b1};
    end else if (do_end_i) begin
      main_st_d        = NST_OK;
      done_pend_d[1:0] = {cur_two_i, 1'b1};
    end else if (free_end_i) begin
      if (!main_cont_i) begin
        done_pend_d[1:0] = {main_two_i, 1'b1};
      end
      if (prior_valid_i) begin
        done_pend_d[5:4] = {prior_two_i, 1'b1};
      end
    end else if (done_fire_i) begin
      done_pend_d = done_pend_q & ~done_sel_i;
    end
  end

  // FAIL per plane of the main program or erase: from 78h after a two-plane operation, from
  // 70h after a one-plane operation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_pf_q       <= '0;
      main_pf_valid_q <= 1'b0;
    end else if (op_start_i) begin
      main_pf_q       <= '0;
      main_pf_valid_q <= 1'b0;
    end else if (ev_ready_i && ((bp_i == BP_PE) || (bp_i == BP_CEND)) && !main_two_i) begin
      main_pf_q       <= {1'b0, poll_sr_i[SR_FAIL]};
      main_pf_valid_q <= 1'b1;
    end else if (ev_ready_i && (bp_i == BP_PSTAT) &&
                 ((pst_kind_q == PS_MAIN) || (pst_kind_q == PS_BOTH))) begin
      main_pf_q       <= poll_pf_i;
      main_pf_valid_q <= 1'b1;
    end
  end

  // FAIL per plane of a cache program's predecessor: FAIL once the successor's 15h was
  // taken, FAILC after the successor's 10h.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_pf_q       <= '0;
      prior_pf_valid_q <= 1'b0;
    end else if (promote_i) begin
      prior_pf_q       <= '0;
      prior_pf_valid_q <= 1'b0;
    end else if (ev_ready_i && prior_valid_i && !main_two_i &&
                 ((bp_i == BP_PE) || (bp_i == BP_CPROG) || (bp_i == BP_BUF_ARDY))) begin
      prior_pf_q       <= {1'b0, (bp_i == BP_PE) ? poll_sr_i[SR_FAILC] : prior_fail};
      prior_pf_valid_q <= 1'b1;
    end else if (ev_ready_i && (bp_i == BP_PSTAT) && (pst_kind_q != PS_MAIN) && !pst_again) begin
      prior_pf_q       <= ((pst_kind_q == PS_BOTH) || (pst_kind_q == PS_PRIOR_C)) ?
                          poll_pfc_i : poll_pf_i;
      prior_pf_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pst_kind_q <= PS_MAIN;
    end else if (pst_again) begin
      pst_kind_q <= PS_PRIOR_C;
    end else if (ev_ready_i && (bp_i != BP_PSTAT)) begin
      if (!prior_valid_i) begin
        pst_kind_q <= PS_MAIN;
      end else if (bp_i == BP_CPROG) begin
        pst_kind_q <= prior_by_c ? PS_PRIOR_C : PS_PRIOR;
      end else if (bp_i == BP_BUF_ARDY) begin
        pst_kind_q <= PS_PRIOR_LAST;
      end else begin
        pst_kind_q <= PS_BOTH;
      end
    end
  end

  // The status byte kept with each operation for its completion.
  always_ff @(posedge clk_i) begin
    if (ev_offline_i) begin
      main_sr_q <= '0;
    end else if (ev_ready_i) begin
      if (cur_pre_i) begin
        pre_sr_q <= poll_sr_i;
      end else begin
        main_sr_q <= poll_sr_i;
      end
    end
    if (promote_i) begin
      prior_sr_q <= main_sr_q;
    end else if (ev_ready_i && prior_valid_i &&
                 ((bp_i == BP_PE) || (bp_i == BP_CPROG) || (bp_i == BP_BUF_ARDY))) begin
      prior_sr_q <= poll_sr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_st_q   <= NST_OK;
      pre_st_q    <= NST_OK;
      prior_st_q  <= NST_OK;
      done_pend_q <= '0;
    end else begin
      main_st_q   <= main_st_d;
      pre_st_q    <= pre_st_d;
      prior_st_q  <= prior_st_d;
      done_pend_q <= done_pend_d;
    end
  end

  assign done_pend_o      = done_pend_q;
  assign main_st_o        = main_st_q;
  assign pre_st_o         = pre_st_q;
  assign prior_st_o       = prior_st_q;
  assign main_sr_o        = main_sr_q;
  assign pre_sr_o         = pre_sr_q;
  assign prior_sr_o       = prior_sr_q;
  assign main_pf_o        = main_pf_q;
  assign main_pf_valid_o  = main_pf_valid_q;
  assign prior_pf_o       = prior_pf_q;
  assign prior_pf_valid_o = prior_pf_valid_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_done_fire_removes_a_pending_done :
  assert property (@(posedge clk_i) done_fire_i |-> ((done_pend_q & done_sel_i) != '0));
  assert_prior_done_only_with_prior_op :
  assert property (@(posedge clk_i) (done_pend_q[5:4] != '0) |-> prior_valid_i);
`endif

endmodule
