// idn_fe_rstord: die order of resets, beside the block order of idn_fe_order. A reset is
// linked into its die's list only once every older read, program and erase of its die has
// been linked for the first time or has left its chain without a link, and no younger
// command of the die is linked before the reset. Per die: the pending reset (one at most;
// the control unit decides no second reset of the die while one is pending, rst_pend_o),
// its tag, whether its push is parked here, and two counts of commands of the die that are
// not yet linked: those older than the pending reset (cur) and the younger ones (nxt). Per
// tag: counted (accepted, not yet linked or left) and younger than its die's pending
// reset (wait_o: its first link is held). A parked reset is linked when its older count is
// zero, or at once when it is stopped (the list unit drops it). At its link the younger
// commands of the die become the older ones of no reset, and their holds end.
// Latency: a reset's link comes two cycles after the last older command's chain event at
// best; the holds end two cycles after the reset's link. Handshakes: every input is an
// observed one-cycle event; link_req_o is held until link_gnt_i.
module idn_fe_rstord #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           ND    = idn_cfg_pkg::num_dies(CFG)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Accepted resets (control unit, in its deciding cycle)
    input  logic                    rst_valid_i,
    input  logic [       TAG_W-1:0] rst_tag_i,
    input  logic [       DIE_W-1:0] rst_die_i,
    // Reads, programs and erases at their chain insert (with their die in tag_die_i next)
    input  logic                    trk_valid_i,
    input  logic [       TAG_W-1:0] trk_tag_i,
    input  logic [       DIE_W-1:0] trk_die_i,
    // First chain event of a tracked command (its first link, or its exit without one)
    input  logic                    ev_valid_i,
    input  logic [       TAG_W-1:0] ev_tag_i,
    input  logic [       DIE_W-1:0] ev_die_i,
    // Registered push of a command that is not pending in a chain (a reset, or a retry)
    input  logic                    push_valid_i,
    input  logic [       TAG_W-1:0] push_tag_i,
    input  logic [       DIE_W-1:0] push_die_i,
    output logic                    push_hold_o,
    // Every link into the per-die lists
    input  logic                    link_valid_i,
    input  logic [       TAG_W-1:0] link_tag_i,
    // Die of every tag (idn_fe_order's address array; valid for tracked pending tags)
    input  logic [       DIE_W-1:0] tag_die_i   [CFG.num_tags],
    // Tag state
    input  logic [CFG.num_tags-1:0] stop_i,
    // Link of a parked reset, held until granted
    output logic                    link_req_o,
    output logic [       TAG_W-1:0] link_tag_o,
    output logic [       DIE_W-1:0] link_die_o,
    input  logic                    link_gnt_i,
    // Holds: tracked commands younger than their die's pending reset; dies with a reset
    output logic [CFG.num_tags-1:0] wait_o,
    output logic [          ND-1:0] rst_pend_o,
    output logic                    idle_o
);

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned CNT_W = $clog2(NT + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_rstord: invalid configuration");
  end

  // Per die: pending reset, its tag, parked push, counts of unlinked older and younger
  logic [   ND-1:0] rp_q;
  logic [   ND-1:0] park_q;
  logic [TAG_W-1:0] rtag_q     [ND];
  logic [CNT_W-1:0] cur_q      [ND];
  logic [CNT_W-1:0] nxt_q      [ND];
  // Per tag: counted in its die's counts; younger than its die's pending reset
  logic [   NT-1:0] cnt_q;
  logic [   NT-1:0] wait_q;

  // The link of a pending reset, registered, then applied to its die
  logic [   ND-1:0] lnk_hit;
  logic             done_q;
  logic [DIE_W-1:0] done_die_q;
  logic [   NT-1:0] done_vec;

  // Parked resets ready to link: registered, lowest die first
  logic [   ND-1:0] rdy_vec;
  logic [   ND-1:0] rdy_q;
  logic [   ND-1:0] rdy_oh;
  logic             req_q;
  logic [DIE_W-1:0] req_die_q;
  logic [TAG_W-1:0] req_tag_q;
  logic [DIE_W-1:0] rdy_die;

  logic             acc_young;
  logic             ev_cnt;
  logic             ev_young;
  logic             push_rst;

  // ---------------------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------------------
  // Younger than a pending reset, unless that reset's link is applied in this cycle. A
  // command is classified at its insert, two cycles after its acceptance: acceptances are
  // at least two cycles apart, so a reset accepted after it is not yet pending there, and
  // its die is in tag_die_i from the next cycle on, before any hold of it must end.
  assign acc_young = rp_q[trk_die_i] && !(done_q && (done_die_q == trk_die_i));
  assign ev_cnt    = ev_valid_i && cnt_q[ev_tag_i];
  assign ev_young  = wait_q[ev_tag_i];
  assign push_rst  = push_valid_i && rp_q[push_die_i] && (rtag_q[push_die_i] == push_tag_i);
  // The push of a pending reset with older commands of its die still unlinked is parked.
  assign push_hold_o = push_rst && (cur_q[push_die_i] != '0) && !stop_i[push_tag_i];

  // A link of a pending reset, found by its tag (the die of a stopped reset's push comes
  // from an untrusted word, so the tag decides).
  for (genvar d = 0; d < ND; d++) begin : gen_lnk_hit
    assign lnk_hit[d] = link_valid_i && rp_q[d] && (rtag_q[d] == link_tag_i);
  end

  always_comb begin : proc_done_die
    rdy_die = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      rdy_die = rdy_die | ({DIE_W{lnk_hit[d]}} & DIE_W'(d));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (lnk_hit != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lnk_hit != '0) begin
      done_die_q <= rdy_die;
    end
  end

  // Tags of the die whose reset link is applied: their holds end.
  for (genvar t = 0; t < NT; t++) begin : gen_done_vec
    assign done_vec[t] = done_q && (tag_die_i[t] == done_die_q);
  end

  // ---------------------------------------------------------------------------------------
  // Per-die state. In one cycle: at most one acceptance, one chain event, one applied reset
  // link. Applying the link moves the younger count into the older one.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_q   <= '0;
      park_q <= '0;
      for (int unsigned d = 0; d < ND; d++) begin
        cur_q[d] <= '0;
        nxt_q[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        logic [CNT_W-1:0] cur;
        logic [CNT_W-1:0] nxt;
        cur = cur_q[d];
        nxt = nxt_q[d];
        if (ev_cnt && (ev_die_i == DIE_W'(d))) begin
          if (ev_young) begin
            nxt = nxt - 1'b1;
          end else begin
            cur = cur - 1'b1;
          end
        end
        if (done_q && (done_die_q == DIE_W'(d))) begin
          cur = cur + nxt;
          nxt = '0;
          rp_q[d]   <= 1'b0;
          park_q[d] <= 1'b0;
        end
        if (trk_valid_i && (trk_die_i == DIE_W'(d))) begin
          if (acc_young) begin
            nxt = nxt + 1'b1;
          end else begin
            cur = cur + 1'b1;
          end
        end
        if (rst_valid_i && (rst_die_i == DIE_W'(d))) begin
          rp_q[d] <= 1'b1;
        end
        if (push_hold_o && (push_die_i == DIE_W'(d))) begin
          park_q[d] <= 1'b1;
        end
        cur_q[d] <= cur;
        nxt_q[d] <= nxt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_valid_i) begin
      rtag_q[rst_die_i] <= rst_tag_i;
    end
  end

  // Per-tag state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= '0;
      wait_q <= '0;
    end else begin
      wait_q <= wait_q & ~done_vec;
      if (ev_valid_i) begin
        cnt_q[ev_tag_i]  <= 1'b0;
        wait_q[ev_tag_i] <= 1'b0;
      end
      if (trk_valid_i) begin
        cnt_q[trk_tag_i]  <= 1'b1;
        wait_q[trk_tag_i] <= acc_young;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Parked resets whose older commands are all linked (or that are stopped): a registered
  // vector (a parked reset stays ready until its link: its older count only falls and a
  // stop stays), the lowest die picked into a request register held until granted.
  // ---------------------------------------------------------------------------------------
  for (genvar d = 0; d < ND; d++) begin : gen_rdy
    assign rdy_vec[d] = rp_q[d] && park_q[d] && ((cur_q[d] == '0) || stop_i[rtag_q[d]]) &&
                        !(done_q && (done_die_q == DIE_W'(d)));
  end

  assign rdy_oh = rdy_q & (~rdy_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdy_q <= '0;
      req_q <= 1'b0;
    end else begin
      rdy_q <= rdy_vec & ~lnk_hit;
      if (link_gnt_i || (req_q && !link_req_o)) begin
        req_q <= 1'b0;
      end else if (!req_q && (rdy_q != '0)) begin
        req_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!req_q && (rdy_q != '0)) begin
      req_die_q <= '0;
      req_tag_q <= '0;
      for (int unsigned d = 0; d < ND; d++) begin
        if (rdy_oh[d]) begin
          req_die_q <= DIE_W'(d);
          req_tag_q <= rtag_q[d];
        end
      end
    end
  end

  // A request whose reset was linked meanwhile (stopped, by a direct link) is withdrawn.
  assign link_req_o = req_q && rp_q[req_die_q] && park_q[req_die_q] && !done_q;
  assign link_tag_o = req_tag_q;
  assign link_die_o = req_die_q;
  assign wait_o     = wait_q;
  assign rst_pend_o = rp_q;
  assign idle_o     = (rp_q == '0) && !done_q && !req_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_one_pending_reset_per_die :
  assert property (@(posedge clk_i) rst_valid_i |-> !rp_q[rst_die_i]);
  assert_grant_only_requested :
  assert property (@(posedge clk_i) link_gnt_i |-> link_req_o);
  assert_request_onehot :
  assert property (@(posedge clk_i) $onehot0(rdy_oh));
  assert_hold_only_younger_of_pending_reset :
  assert property (@(posedge clk_i) ((wait_q & ~cnt_q) == '0));
  assert_pushed_reset_parked_once :
  assert property (@(posedge clk_i) push_hold_o |-> !park_q[push_die_i]);
  assert_link_hit_onehot :
  assert property (@(posedge clk_i) $onehot0(lnk_hit));
  for (genvar d = 0; d < ND; d++) begin : gen_cnt_sva
    assert_older_count_no_wrap :
    assert property (@(posedge clk_i) 32'(cur_q[d]) <= NT);
    assert_younger_count_no_wrap :
    assert property (@(posedge clk_i) 32'(nxt_q[d]) <= NT);
    assert_younger_only_behind_reset :
    assert property (@(posedge clk_i) (nxt_q[d] != '0) |-> rp_q[d]);
    assert_parked_only_pending :
    assert property (@(posedge clk_i) park_q[d] |-> rp_q[d]);
  end
`endif

endmodule
