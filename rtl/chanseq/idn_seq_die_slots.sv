// idn_seq_die_slots: operation slots and completions of one die context. The main slot
// holds the die's operation; the preempt slot a read that preempts the main program or
// erase; the next slot the continuation of a cache sequence (an op of the same kind that
// the scheduler sends while the main read or program is in flight); the prior slot
// the predecessor of a cache sequence whose data out or completion is still due after its
// successor started (promote_i: prior <- main, main <- next). A read waiting in the
// preempt slot moves to the main slot when the main slot empties before the read ran; an
// op in the next slot moves to the main slot when the main op ends. Completions are built
// from the slots and the statuses the operation flow set: prior first, then lowest pending
// (main plane 0, main plane 1, pre plane 0, pre plane 1). After a program or erase whose
// planes reported their own status (pf_valid), each plane's done has the status of its
// plane and both dones carry the plane failures. Each slot keeps whether its read's array
// read reached the die (rd_started_i for the main op, or the preempting read while it
// runs), cleared when an op enters the slot, moved with the op; its dones carry it
// (read_sent).
// Latency: an accepted op is in its slot the next cycle.
// Handshakes: op_valid_i/op_ready_o (ready depends on the offered op); done valid/ready
// (done_valid_o while done_active_i and a completion is pending).
module idn_seq_die_slots #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Operation intake
    input logic op_valid_i,
    output logic op_ready_o,
    input nand_op_t op_i,
    // Slots to the phase sequencer
    output nand_op_t main_op_o,
    output logic main_valid_o,
    output nand_op_t pre_op_o,
    output logic pre_valid_o,
    output nand_op_t next_op_o,
    output logic next_valid_o,
    output nand_op_t prior_op_o,
    output logic prior_valid_o,
    // Slot control from the phase sequencer
    input logic idle_i,  // sequencer idle
    input logic main_release_i,  // the main operation ended
    input logic pre_release_i,  // the preempting read ended
    input logic cur_pre_i,  // the preempting read runs
    input logic rd_started_i,  // the array read of the op of the jobs reached the die
    input logic promote_i,  // the continuation starts
    input logic prior_release_i,  // the predecessor ended
    // Completions
    input logic done_active_i,
    input logic [5:0] done_pend_i,
    output logic [5:0] done_sel_o,
    input idn_enc_pkg::nand_status_e main_st_i,
    input idn_enc_pkg::nand_status_e pre_st_i,
    input logic [7:0] main_sr_i,
    input logic [7:0] pre_sr_i,
    input logic [1:0] main_pf_i,
    input logic main_pf_valid_i,
    input idn_enc_pkg::nand_status_e prior_st_i,
    input logic [7:0] prior_sr_i,
    input logic [1:0] prior_pf_i,
    input logic prior_pf_valid_i,
    // The read of the last data out: whose (0 main, 1 preempting read, 2 prior op), its
    // frames and the sector jobs reported per plane
    input logic [1:0] rd_src_i,
    input logic rd_alloc_i,
    input logic [1:0][idn_cfg_pkg::frame_bits(CFG)-1:0] rd_frame_i,
    input logic [1:0][idn_cfg_pkg::sector_bits(CFG):0] rd_jobs_i,
    output logic done_valid_o,
    input logic done_ready_i,
    output nand_done_t done_o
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
  nand_op_t next_op_q;
  logic     next_valid_q;
  nand_op_t prior_op_q;
  logic     prior_valid_q;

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
  logic     to_next;
  logic     take_next;
  logic     next_to_main;
  logic     main_cache;

  assign main_is_pe  = (main_op_q.plane[0].op == NOP_PROGRAM) ||
                       (main_op_q.plane[0].op == NOP_ERASE);
  // A continuation: the same kind as a main read or program that is not a preempting read,
  // not itself a preempting read; not while completions leave (the main op may end: the op
  // then waits for the main slot). The scheduler may send it at any time while the main op
  // is in flight; it chains if it is in the slot when the chain decision is due, else it
  // runs as a plain op once the main op has ended.
  assign main_cache  = ((main_op_q.plane[0].op == NOP_READ) ||
                        (main_op_q.plane[0].op == NOP_PROGRAM)) && !main_op_q.preempt;
  assign to_next     = main_valid_q && main_cache && !next_valid_q && !op_i.preempt &&
                       (op_i.plane[0].op == main_op_q.plane[0].op) && !done_active_i;
  assign to_main = !main_valid_q && !pre_valid_q && !next_valid_q;
  assign to_pre      = main_valid_q && main_is_pe && !pre_valid_q && op_i.preempt &&
                       (op_i.plane[0].op == NOP_READ);
  assign op_ready_o = to_main || to_pre || to_next;
  assign take_main = op_valid_i && to_main;
  assign take_pre = op_valid_i && to_pre;
  assign take_next = op_valid_i && to_next;
  assign pre_to_main = idle_i && !main_valid_q && pre_valid_q;
  assign next_to_main = main_release_i && next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      pre_valid_q   <= 1'b0;
      next_valid_q  <= 1'b0;
      prior_valid_q <= 1'b0;
    end else begin
      if (take_main || pre_to_main || next_to_main) begin
        main_valid_q <= 1'b1;
      end else if (main_release_i) begin
        main_valid_q <= 1'b0;
      end
      if (take_next) begin
        next_valid_q <= 1'b1;
      end else if (promote_i || next_to_main) begin
        next_valid_q <= 1'b0;
      end
      if (promote_i) begin
        prior_valid_q <= 1'b1;
      end else if (prior_release_i || main_release_i) begin
        prior_valid_q <= 1'b0;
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
    end else if (promote_i || next_to_main) begin
      main_op_q <= next_op_q;
    end
    if (take_pre) begin
      pre_op_q <= op_i;
    end
    if (take_next) begin
      next_op_q <= op_i;
    end
    if (promote_i) begin
      prior_op_q <= main_op_q;
    end
  end

  assign main_op_o     = main_op_q;
  assign main_valid_o  = main_valid_q;
  assign pre_op_o      = pre_op_q;
  assign pre_valid_o   = pre_valid_q;
  assign next_op_o     = next_op_q;
  assign next_valid_o  = next_valid_q;
  assign prior_op_o    = prior_op_q;
  assign prior_valid_o = prior_valid_q;

  // ---------------------------------------------------------------------------------------
  // The array read of each slot's op reached the die. Only the main op or a running
  // preempting read is in a busy wait; the predecessor's was over before it moved.
  // ---------------------------------------------------------------------------------------
  logic main_sent_q;
  logic pre_sent_q;
  logic prior_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_sent_q  <= 1'b0;
      pre_sent_q   <= 1'b0;
      prior_sent_q <= 1'b0;
    end else begin
      if (take_main || promote_i || next_to_main) begin
        main_sent_q <= 1'b0;
      end else if (pre_to_main) begin
        main_sent_q <= pre_sent_q;
      end else if (rd_started_i && !cur_pre_i) begin
        main_sent_q <= 1'b1;
      end
      if (take_pre) begin
        pre_sent_q <= 1'b0;
      end else if (rd_started_i && cur_pre_i) begin
        pre_sent_q <= 1'b1;
      end
      if (promote_i) begin
        prior_sent_q <= main_sent_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completions: the predecessor's first, then the lowest pending.
  // ---------------------------------------------------------------------------------------
  logic     [3:0] rest_sel;
  logic     [1:0] prior_sel;
  logic           done_pre;
  logic           done_prior;
  logic           done_p1;
  nand_op_t       src_op;
  logic           src_sent;

  assign prior_sel    = done_pend_i[5:4] & (~done_pend_i[5:4] + 1'b1);
  assign rest_sel     = done_pend_i[3:0] & (~done_pend_i[3:0] + 1'b1);
  assign done_sel_o   = (done_pend_i[5:4] != '0) ? {prior_sel, 4'b0000} : {2'b00, rest_sel};
  assign done_prior   = (done_sel_o[5:4] != '0);
  assign done_pre     = done_sel_o[2] || done_sel_o[3];
  assign done_p1      = done_sel_o[1] || done_sel_o[3] || done_sel_o[5];
  assign done_valid_o = done_active_i && (done_pend_i != '0);

  always_comb begin : done_source
    unique case ({
      done_prior, done_pre
    })
      2'b10: begin
        src_op   = prior_op_q;
        src_sent = prior_sent_q;
      end
      2'b01: begin
        src_op   = pre_op_q;
        src_sent = pre_sent_q;
      end
      default: begin
        src_op   = main_op_q;
        src_sent = main_sent_q;
      end
    endcase
  end

  // Per-plane status of a program or erase: a plane's own FAIL decides its done when any
  // plane failed; otherwise the operation's status stands.
  nand_status_e src_st;
  logic [7:0] src_sr;
  logic [1:0] src_pf;
  logic src_pf_valid;
  logic pf_use;

  always_comb begin : done_status
    src_st       = main_st_i;
    src_sr       = main_sr_i;
    src_pf       = main_pf_i;
    src_pf_valid = main_pf_valid_i;
    if (done_prior) begin
      src_st       = prior_st_i;
      src_sr       = prior_sr_i;
      src_pf       = prior_pf_i;
      src_pf_valid = prior_pf_valid_i;
    end else if (done_pre) begin
      src_st       = pre_st_i;
      src_sr       = pre_sr_i;
      src_pf       = 2'b00;
      src_pf_valid = 1'b0;
    end
  end

  logic rd_own;  // the done's op holds the read frames

  assign rd_own = rd_alloc_i && (src_op.plane[0].op == NOP_READ) &&
                  (rd_src_i == {done_prior, done_pre});

  assign pf_use = src_pf_valid && (src_pf != '0) && ((src_st == NST_OK) || (src_st == NST_FAIL));

  always_comb begin : done_pack
    done_o            = '0;
    done_o.status     = src_st;
    done_o.sr         = src_sr;
    done_o.plane_fail = src_pf_valid ? src_pf : 2'b00;
    if (pf_use) begin
      done_o.status = src_pf[done_p1] ? NST_FAIL : NST_OK;
    end
    done_o.tag       = src_op.plane[done_p1].tag;
    done_o.die       = src_op.plane[done_p1].die;
    done_o.op        = src_op.plane[done_p1].op;
    done_o.retry_idx = src_op.plane[done_p1].retry_idx;
    done_o.read_sent = src_sent;
    // A read that ends early reports the frame it holds and the decode jobs issued, so the
    // front end releases the frame once, after that many sector results.
    if (rd_own && (src_st != NST_OK)) begin
      done_o.frame_valid = 1'b1;
      done_o.frame       = rd_frame_i[done_p1];
      done_o.sec_jobs    = rd_jobs_i[done_p1];
    end
  end

  // Op flags the completion does not carry.
  logic unused_src;
  assign unused_src = ^{src_op.two_plane, src_op.preempt, src_op.cache_next};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_op_taken_into_one_slot :
  assert property (@(posedge clk_i) op_valid_i |-> !(to_main && to_pre));
  assert_done_valid_held :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> done_valid_o);
  assert_done_stable :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> $stable(done_o));
  assert_preempt_slot_beside_main :
  assert property (@(posedge clk_i) (pre_valid_q && !main_valid_q) |-> idle_i);
  assert_next_slot_beside_main :
  assert property (@(posedge clk_i) next_valid_q |-> main_valid_q);
  assert_prior_slot_beside_main :
  assert property (@(posedge clk_i) prior_valid_q |-> main_valid_q);
  assert_promote_with_a_continuation :
  assert property (@(posedge clk_i) promote_i |-> (next_valid_q && !prior_valid_q));
  assert_done_sel_onehot :
  assert property (@(posedge clk_i) $onehot0(done_sel_o));
  // An op to an offline die was not sent: no frame, no decode job to wait for.
  assert_offline_done_holds_nothing :
  assert property (@(posedge clk_i)
    (done_valid_o && (done_o.status == NST_OFFLINE)) |->
      (!done_o.frame_valid && (done_o.sec_jobs == '0) && (done_o.plane_fail == '0)));
  // read_sent: only a read's array read reaches the die; a read that ends NST_OK had its
  // ready seen; an op to an offline die was not sent.
  assert_read_sent_only_for_a_read :
  assert property (@(posedge clk_i) (done_valid_o && done_o.read_sent) |-> (done_o.op == NOP_READ));
  assert_read_ok_has_read_sent :
  assert property (@(posedge clk_i)
    (done_valid_o && (done_o.op == NOP_READ) && (done_o.status == NST_OK)) |->
      done_o.read_sent);
  assert_offline_done_without_read_sent :
  assert property (@(posedge clk_i)
    (done_valid_o && (done_o.status == NST_OFFLINE)) |-> !done_o.read_sent);
  assert_read_started_only_in_an_occupied_slot :
  assert property (@(posedge clk_i) rd_started_i |-> (cur_pre_i ? pre_valid_q : main_valid_q));
  assert_read_started_not_at_a_slot_move :
  assert property (@(posedge clk_i)
    rd_started_i |->
      (cur_pre_i ? !take_pre : !(take_main || promote_i || next_to_main || pre_to_main)));
`endif

endmodule
