// idn_seq_die_slots: operation slots and completions of one die context. The main slot
// holds the die's operation; the preempt slot a read that preempts the main program or
// erase. A read waiting in the preempt slot moves to the main slot when the main slot
// empties before the read ran. Completions are built from the slots and the statuses the
// phase sequencer set: lowest pending first (main plane 0, main plane 1, pre plane 0,
// pre plane 1). After a program or erase whose planes reported their own status
// (main_pf_valid_i), each plane's done has the status of its plane and both dones carry the
// plane failures.
// Latency: an accepted op is in its slot the next cycle.
// Handshakes: op_valid_i/op_ready_o (ready depends on the offered op); done valid/ready
// (done_valid_o while done_active_i and a completion is pending).
module idn_seq_die_slots #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Operation intake
    input  logic                            op_valid_i,
    output logic                            op_ready_o,
    input  nand_op_t                        op_i,
    // Slots to the phase sequencer
    output nand_op_t                        main_op_o,
    output logic                            main_valid_o,
    output nand_op_t                        pre_op_o,
    output logic                            pre_valid_o,
    // Slot control from the phase sequencer
    input  logic                            idle_i,           // sequencer idle
    input  logic                            main_release_i,   // the main operation ended
    input  logic                            pre_release_i,    // the preempting read ended
    input  logic                            cur_pre_i,        // the preempting read runs
    // Completions
    input  logic                            done_active_i,
    input  logic                      [3:0] done_pend_i,
    output logic                      [3:0] done_sel_o,
    input  idn_enc_pkg::nand_status_e       main_st_i,
    input  idn_enc_pkg::nand_status_e       pre_st_i,
    input  logic                      [7:0] main_sr_i,
    input  logic                      [7:0] pre_sr_i,
    input  logic                      [1:0] main_pf_i,
    input  logic                            main_pf_valid_i,
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output nand_done_t                      done_o
);

  import idn_enc_pkg::*;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_slots: invalid configuration");
  end
  if ($bits(nand_op_t) <= 1 || $bits(nand_done_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_slots: type parameters must be overridden");
  end

  nand_op_t main_op_q;
  logic     main_valid_q;
  nand_op_t pre_op_q;
  logic     pre_valid_q;

  // ---------------------------------------------------------------------------------------
  // Intake: the main slot when the die is free; the preempt slot when the main operation
  // is a program or erase and the op is a read marked preempt.
  // ---------------------------------------------------------------------------------------
  logic     to_main;
  logic     to_pre;
  logic     main_is_pe;
  logic     take_main;
  logic     take_pre;
  logic     pre_to_main;

  assign main_is_pe  = (main_op_q.plane[0].op == NOP_PROGRAM) ||
                       (main_op_q.plane[0].op == NOP_ERASE);
  assign to_main = !main_valid_q && !pre_valid_q;
  assign to_pre      = main_valid_q && main_is_pe && !pre_valid_q && op_i.preempt &&
                       (op_i.plane[0].op == NOP_READ);
  assign op_ready_o = to_main || to_pre;
  assign take_main = op_valid_i && to_main;
  assign take_pre = op_valid_i && to_pre;
  assign pre_to_main = idle_i && !main_valid_q && pre_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      pre_valid_q  <= 1'b0;
    end else begin
      if (take_main || pre_to_main) begin
        main_valid_q <= 1'b1;
      end else if (main_release_i) begin
        main_valid_q <= 1'b0;
      end
      // After a time-out the main release also ends a preempting read that had started.
      if (take_pre) begin
        pre_valid_q <= 1'b1;
      end else if (pre_to_main || pre_release_i || (main_release_i && cur_pre_i)) begin
        pre_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_main) begin
      main_op_q <= op_i;
    end else if (pre_to_main) begin
      main_op_q <= pre_op_q;
    end
    if (take_pre) begin
      pre_op_q <= op_i;
    end
  end

  assign main_op_o    = main_op_q;
  assign main_valid_o = main_valid_q;
  assign pre_op_o     = pre_op_q;
  assign pre_valid_o  = pre_valid_q;

  // ---------------------------------------------------------------------------------------
  // Completions.
  // ---------------------------------------------------------------------------------------
  logic       done_pre;
  logic [1:0] done_src_plane;

  assign done_sel_o     = done_pend_i & (~done_pend_i + 1'b1);
  assign done_pre       = done_sel_o[2] || done_sel_o[3];
  assign done_src_plane = {done_pre, done_sel_o[1] || done_sel_o[3]};
  assign done_valid_o   = done_active_i && (done_pend_i != '0);

  // Per-plane status of the main program or erase: a plane's own FAIL decides its done
  // when any plane failed; otherwise the operation's status stands.
  logic pf_use;

  assign pf_use = !done_pre && main_pf_valid_i && (main_pf_i != '0) &&
                  ((main_st_i == NST_OK) || (main_st_i == NST_FAIL));

  always_comb begin
    done_o            = '0;
    done_o.status     = done_pre ? pre_st_i : main_st_i;
    done_o.sr         = done_pre ? pre_sr_i : main_sr_i;
    done_o.plane_fail = (!done_pre && main_pf_valid_i) ? main_pf_i : 2'b00;
    if (pf_use) begin
      done_o.status = main_pf_i[done_src_plane[0]] ? NST_FAIL : NST_OK;
    end
    unique case (done_src_plane)
      2'b00: begin
        done_o.tag       = main_op_q.plane[0].tag;
        done_o.die       = main_op_q.plane[0].die;
        done_o.op        = main_op_q.plane[0].op;
        done_o.retry_idx = main_op_q.plane[0].retry_idx;
      end
      2'b01: begin
        done_o.tag       = main_op_q.plane[1].tag;
        done_o.die       = main_op_q.plane[1].die;
        done_o.op        = main_op_q.plane[1].op;
        done_o.retry_idx = main_op_q.plane[1].retry_idx;
      end
      2'b10: begin
        done_o.tag       = pre_op_q.plane[0].tag;
        done_o.die       = pre_op_q.plane[0].die;
        done_o.op        = pre_op_q.plane[0].op;
        done_o.retry_idx = pre_op_q.plane[0].retry_idx;
      end
      default: begin
        done_o.tag       = pre_op_q.plane[1].tag;
        done_o.die       = pre_op_q.plane[1].die;
        done_o.op        = pre_op_q.plane[1].op;
        done_o.retry_idx = pre_op_q.plane[1].retry_idx;
      end
    endcase
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_op_taken_into_one_slot :
  assert property (@(posedge clk_i) op_valid_i |-> !(to_main && to_pre));
  assert_done_valid_held :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> done_valid_o);
  assert_done_stable :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> $stable(done_o));
  assert_preempt_slot_beside_main :
  assert property (@(posedge clk_i) (pre_valid_q && !main_valid_q) |-> idle_i);
`endif

endmodule
