// idn_fe_ppend: program-pending hint per global die. A program is pending from its
// acceptance until its scheduler command is taken by the die scheduler, dropped at the
// scheduler-queue output (its tag stopped), or its tag is released without a scheduler
// command (stopped before its push): waiting for frame credit, host data or encoding, or
// held in its block order. Per tag: a pending flag and the die of the program (written at
// acceptance); per die: a count of pending programs. The events are registered first, so
// each count update is one read of the flag and die of each event's tag, a compare per die
// and one add; no search. A tag leaves at most once (the flag), so every count returns to
// zero when the programs of its die have left.
// Latency: pend_o follows an acceptance or a leave by two cycles (event register, count
// register with its zero test in the same cycle). Handshakes: none; every input is an
// observed one-cycle event.
module idn_fe_ppend #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           ND    = idn_cfg_pkg::num_dies(CFG)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Programs accepted by the control unit
    input  logic             acc_valid_i,
    input  logic [TAG_W-1:0] acc_tag_i,
    input  logic [DIE_W-1:0] acc_die_i,
    // Scheduler commands taken by the die scheduler
    input  logic             sent_valid_i,
    input  logic [TAG_W-1:0] sent_tag_i,
    // Scheduler commands dropped at the scheduler-queue output
    input  logic             drop_valid_i,
    input  logic [TAG_W-1:0] drop_tag_i,
    // Tags released (their completion queued)
    input  logic             rel_valid_i,
    input  logic [TAG_W-1:0] rel_tag_i,
    // Per die: a program accepted and not yet handed to the die scheduler
    output logic [   ND-1:0] pend_o
);

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned CNT_W = $clog2(NT + 1);
  // Events that can end a tag's pending state in one cycle: sent, dropped, released.
  localparam int unsigned NLEAVE = 3;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_ppend: invalid configuration");
  end
  if ((1 << TAG_W) != NT) begin : gen_tag_check
    $error("idn_fe_ppend: the tag field must name exactly num_tags tags");
  end

  // Registered events
  logic              acc_q;
  logic [ TAG_W-1:0] acc_tag_q;
  logic [ DIE_W-1:0] acc_die_q;
  logic [NLEAVE-1:0] lv_q;
  logic [ TAG_W-1:0] lv_tag_q   [NLEAVE];

  // Per-tag state: pending flag (control, reset) and die (datapath, written at acceptance)
  logic [    NT-1:0] pend_tag_q;
  logic [ DIE_W-1:0] die_q      [    NT];

  // Leaves of this cycle: a registered event of a pending tag, and that tag's die
  logic [NLEAVE-1:0] leave;
  logic [ DIE_W-1:0] leave_die  [NLEAVE];

  logic [ CNT_W-1:0] cnt_q      [    ND];
  logic [ CNT_W-1:0] cnt_d      [    ND];
  logic [    ND-1:0] pend_q;

  // ---------------------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= 1'b0;
      lv_q  <= '0;
    end else begin
      acc_q <= acc_valid_i;
      lv_q  <= {rel_valid_i, drop_valid_i, sent_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      acc_tag_q <= acc_tag_i;
      acc_die_q <= acc_die_i;
    end
    if (sent_valid_i) begin
      lv_tag_q[0] <= sent_tag_i;
    end
    if (drop_valid_i) begin
      lv_tag_q[1] <= drop_tag_i;
    end
    if (rel_valid_i) begin
      lv_tag_q[2] <= rel_tag_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-tag pending flags and dies
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_leave
    for (int unsigned e = 0; e < NLEAVE; e++) begin
      leave[e]     = lv_q[e] && pend_tag_q[lv_tag_q[e]];
      leave_die[e] = die_q[lv_tag_q[e]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_tag_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NLEAVE; e++) begin
        if (leave[e]) begin
          pend_tag_q[lv_tag_q[e]] <= 1'b0;
        end
      end
      if (acc_q) begin
        pend_tag_q[acc_tag_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_q) begin
      die_q[acc_tag_q] <= acc_die_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-die counts and the hint (one flop per die: the count after this cycle is not zero)
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_count
    for (int unsigned d = 0; d < ND; d++) begin
      cnt_d[d] = cnt_q[d] + CNT_W'(acc_q && (acc_die_q == DIE_W'(d)));
      for (int unsigned e = 0; e < NLEAVE; e++) begin
        cnt_d[d] = cnt_d[d] - CNT_W'(leave[e] && (leave_die[e] == DIE_W'(d)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < ND; d++) begin
        cnt_q[d] <= '0;
      end
      pend_q <= '0;
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        cnt_q[d]  <= cnt_d[d];
        pend_q[d] <= (cnt_d[d] != '0);
      end
    end
  end

  assign pend_o = pend_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // A program is accepted on a tag that is not pending; no tag leaves twice in one cycle
  // and none is accepted while it leaves; a count never wraps.
  assert_accept_of_tag_not_pending :
  assert property (@(posedge clk_i) acc_q |-> !pend_tag_q[acc_tag_q]);
  assert_one_leave_per_tag :
  assert property (@(posedge clk_i)
    !(leave[0] && leave[1] && (lv_tag_q[0] == lv_tag_q[1])) &&
    !(leave[0] && leave[2] && (lv_tag_q[0] == lv_tag_q[2])) &&
    !(leave[1] && leave[2] && (lv_tag_q[1] == lv_tag_q[2])));
  assert_no_accept_while_leaving :
  assert property (@(posedge clk_i)
    acc_q |-> !((leave[0] && (lv_tag_q[0] == acc_tag_q)) ||
                (leave[1] && (lv_tag_q[1] == acc_tag_q)) ||
                (leave[2] && (lv_tag_q[2] == acc_tag_q))));
  assert_accept_die_in_range :
  assert property (@(posedge clk_i) acc_q |-> (32'(acc_die_q) < ND));
  for (genvar d = 0; d < ND; d++) begin : gen_cnt_sva
    assert_count_no_wrap :
    assert property (@(posedge clk_i) 32'(cnt_q[d]) <= NT);
    assert_hint_is_count :
    assert property (@(posedge clk_i) pend_q[d] == (cnt_q[d] != '0));
  end
  // The hint holds only while a program of the die is pending.
  assert_hint_has_pending_tag :
  assert property (@(posedge clk_i) (pend_q == '0) || (pend_tag_q != '0));
`endif

endmodule
