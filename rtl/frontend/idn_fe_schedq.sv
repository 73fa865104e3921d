// idn_fe_schedq: scheduler commands waiting in the front end, one list per die, so a die
// with a full scheduler queue never holds other dies' commands. A push writes the payload
// into a RAM at its tag; a link (idn_fe_order, in block order) appends the tag to its die's
// list, at the earliest the cycle after the push. A tag has at most one command waiting, so
// the lists, linked through a next-tag table, never overflow. Each die has die_queue_depth
// credits: a command leaves only with one; it returns with the die's NAND completion or a
// drop. A round-robin arbiter picks among dies with a command and a credit; lists are first
// in, first out. The picked payload is read into the output stage; a command whose tag is
// stopped (abort, AXI error, command-memory error) is dropped there (drop_valid_o, tag).
// The payload has SECDED check bits (the push registered, then encoded into the RAM one
// cycle later: its pop comes two cycles after the push at the earliest) and is decoded in
// the output stage: a single error is corrected (fix_o), a double error drops the command
// as stopped and names its tag (ecc_err_o). The picked tag and die come from the list and
// the grant, never from the payload, so a drop returns the right credit.
// Latency: link to out_valid_o two cycles at best. Throughput: one command per cycle.
// Handshakes: push_valid_i and link_valid_i are one-cycle events (always taken); out and
// drop are valid/ready from the output stage; done_valid_i is a one-cycle event.
module idn_fe_schedq #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   sched_cmd_t = logic,
    localparam int unsigned           TAG_W       = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W       = idn_cfg_pkg::die_bits(CFG)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Command payloads in
    input  logic                          push_valid_i,
    input  sched_cmd_t                    push_i,
    // Commands appended to their die's list (a payload pushed earlier)
    input  logic                          link_valid_i,
    input  logic       [       TAG_W-1:0] link_tag_i,
    input  logic       [       DIE_W-1:0] link_die_i,
    // Tag state
    input  logic       [CFG.num_tags-1:0] stop_i,
    // Commands to the scheduler
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output sched_cmd_t                    out_o,
    // Commands dropped because their tag was stopped
    output logic                          drop_valid_o,
    input  logic                          drop_ready_i,
    output logic       [       TAG_W-1:0] drop_tag_o,
    // Command-memory check: a corrected payload, an uncorrectable one (its tag)
    output logic                          fix_o,
    output logic                          ecc_err_o,
    output logic       [       TAG_W-1:0] ecc_err_tag_o,
    // NAND completions taken from the scheduler: the die's credit returns
    input  logic                          done_valid_i,
    input  logic       [       DIE_W-1:0] done_die_i,
    // Status
    output logic                          idle_o
);

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned ND = idn_cfg_pkg::num_dies(CFG);
  localparam int unsigned CRED = CFG.die_queue_depth;
  localparam int unsigned CRED_W = $clog2(CRED + 1);
  localparam int unsigned DIDX_W = (ND <= 2) ? 1 : $clog2(ND);
  localparam int unsigned CMD_W = $bits(sched_cmd_t);
  localparam int unsigned CHK_W = idn_secded_pkg::check_bits(CMD_W);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_schedq: invalid configuration");
  end
  if ($bits(sched_cmd_t) <= 1) begin : gen_cmd_check
    $error("idn_fe_schedq: sched_cmd_t not overridden");
  end
  if ((1 << DIE_W) < ND) begin : gen_die_check
    $error("idn_fe_schedq: the die field cannot name every die");
  end
  if (DIDX_W != DIE_W) begin : gen_didx_check
    $error("idn_fe_schedq: the grant index must be a die number");
  end
  if (CRED < 1) begin : gen_cred_check
    $error("idn_fe_schedq: a die needs at least one scheduler queue entry");
  end

  // Lists
  logic       [ TAG_W-1:0] next_q        [NT];
  logic       [ TAG_W-1:0] head_q        [ND];
  logic       [ TAG_W-1:0] tail_q        [ND];
  logic       [    ND-1:0] nonempty_q;
  logic       [CRED_W-1:0] credit_q      [ND];

  logic       [    ND-1:0] pop_req;
  logic       [    ND-1:0] pop_gnt;
  logic       [DIDX_W-1:0] pop_idx;
  logic                    pop_any;
  logic                    pop;
  logic       [ TAG_W-1:0] pop_tag;
  logic       [ TAG_W-1:0] pop_tail;
  logic       [ TAG_W-1:0] pop_next;
  logic                    pop_single;
  logic       [    ND-1:0] pop_sel;
  logic       [ TAG_W-1:0] push_tail;
  logic                    push_nonempty;
  logic                    push_popped;
  logic                    link_wr;

  // Output stage: the RAM read register holds the picked command.
  logic                    s1_valid_q;
  sched_cmd_t              s1_cmd;
  logic                    s1_drop;
  logic                    s1_leave;
  logic                    pass_valid;
  logic                    pass_ready;
  logic                    drop_fire;
  logic       [ DIE_W-1:0] drop_die;

  // Stored payloads: check bits and command; the push registered before the write.
  typedef struct packed {
    logic [CHK_W-1:0] chk;
    sched_cmd_t       cmd;
  } stored_t;

  logic                   wr_valid_q;
  sched_cmd_t             wr_cmd_q;
  stored_t                wr_word;
  stored_t                rd_word;
  logic       [TAG_W-1:0] s1_tag_q;
  logic       [DIE_W-1:0] s1_die_q;
  logic                   s1_corr;
  logic                   s1_err;

  // ---------------------------------------------------------------------------------------
  // Pick: a die with a command and a credit, when the output stage is free next cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_pop_req
    for (int unsigned d = 0; d < ND; d++) begin
      pop_req[d] = nonempty_q[d] && (credit_q[d] != '0);
    end
  end

  assign s1_leave = s1_valid_q && (s1_drop ? drop_ready_i : pass_ready);
  assign pop      = pop_any && (!s1_valid_q || s1_leave);

  idn_rr_arb #(
      .N(ND)
  ) u_pop_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pop_req),
      .ack_i  (pop),
      .gnt_o  (pop_gnt),
      .idx_o  (pop_idx),
      .valid_o(pop_any)
  );

  assign pop_sel = pop ? pop_gnt : '0;

  // Head and tail of the granted die, as AND-OR selects over the one-hot grant. One die
  // pops per cycle, so the link after its head is read once, not per die.
  always_comb begin : proc_pop_tag
    pop_tag  = '0;
    pop_tail = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      pop_tag  = pop_tag | ({TAG_W{pop_gnt[d]}} & head_q[d]);
      pop_tail = pop_tail | ({TAG_W{pop_gnt[d]}} & tail_q[d]);
    end
  end

  assign pop_next      = next_q[pop_tag];
  assign pop_single    = (pop_tag == pop_tail);

  // The list a command joins: its tail, whether it holds any command, and whether its only
  // command leaves in the same cycle (the linked command then becomes head and tail).
  assign push_tail     = tail_q[link_die_i];
  assign push_nonempty = nonempty_q[link_die_i];
  assign push_popped   = pop_sel[link_die_i] && pop_single;
  assign link_wr       = link_valid_i && push_nonempty && !push_popped;

  // ---------------------------------------------------------------------------------------
  // Lists: link at the tail, pop at the head. A link and a pop of the same die in one
  // cycle with a single entry make the linked command the only one.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      for (int unsigned d = 0; d < ND; d++) begin
        head_q[d] <= '0;
        tail_q[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (link_valid_i && (link_die_i == DIE_W'(d))) begin
          tail_q[d] <= link_tag_i;
          if (!nonempty_q[d] || (pop_sel[d] && pop_single)) begin
            head_q[d] <= link_tag_i;
          end else if (pop_sel[d]) begin
            head_q[d] <= pop_next;
          end
          nonempty_q[d] <= 1'b1;
        end else if (pop_sel[d]) begin
          head_q[d] <= pop_next;
          if (pop_single) begin
            nonempty_q[d] <= 1'b0;
          end
        end
      end
    end
  end

  // Next-tag links: written when a command joins a non-empty list (datapath, no reset;
  // a link is read only after it was written).
  always_ff @(posedge clk_i) begin
    if (link_wr) begin
      next_q[push_tail] <= link_tag_i;
    end
  end

  // Credits: one per scheduler queue entry of the die.
  assign drop_fire = s1_valid_q && s1_drop && drop_ready_i;
  assign drop_die  = s1_die_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < ND; d++) begin
        credit_q[d] <= CRED_W'(CRED);
      end
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        credit_q[d] <= credit_q[d] - CRED_W'(pop_sel[d]) +
                       CRED_W'(done_valid_i && (done_die_i == DIE_W'(d))) +
                       CRED_W'(drop_fire && (drop_die == DIE_W'(d)));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Payload RAM and output stage
  // ---------------------------------------------------------------------------------------
  // The push is registered, then encoded into the RAM: the encoder stays off the update
  // stage's path into the lists.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      wr_cmd_q <= push_i;
    end
  end

  assign wr_word.cmd = wr_cmd_q;

  idn_secded_enc #(
      .DATA_BITS(CMD_W)
  ) u_enc (
      .data_i (wr_cmd_q),
      .check_o(wr_word.chk)
  );

  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH($bits(stored_t))
  ) u_cmd_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid_q),
      .wr_addr_i(wr_cmd_q.tag),
      .wr_data_i(wr_word),
      .rd_en_i  (pop),
      .rd_addr_i(pop_tag),
      .rd_data_o(rd_word)
  );

  // Decode in the output stage; a corrected word goes on, an uncorrectable one is dropped.
  idn_secded_dec #(
      .DATA_BITS(CMD_W)
  ) u_dec (
      .data_i (rd_word.cmd),
      .check_i(rd_word.chk),
      .data_o (s1_cmd),
      .corr_o (s1_corr),
      .err_o  (s1_err)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (pop) begin
      s1_valid_q <= 1'b1;
    end else if (s1_leave) begin
      s1_valid_q <= 1'b0;
    end
  end

  // The picked command's tag (the list head) and die (the grant), kept apart from the
  // payload.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      s1_tag_q <= pop_tag;
      s1_die_q <= DIE_W'(pop_idx);
    end
  end

  assign s1_drop    = stop_i[s1_tag_q] || s1_err;
  assign pass_valid = s1_valid_q && !s1_drop;

  // Register slice to the scheduler: the payload holds while valid.
  idn_stream_reg #(
      .T(sched_cmd_t)
  ) u_out_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pass_valid),
      .in_ready_o (pass_ready),
      .in_data_i  (s1_cmd),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  assign drop_valid_o  = s1_valid_q && s1_drop;
  assign drop_tag_o    = s1_tag_q;
  assign fix_o         = s1_leave && s1_corr;
  assign ecc_err_o     = drop_fire && s1_err;
  assign ecc_err_tag_o = s1_tag_q;
  assign idle_o        = (nonempty_q == '0) && !s1_valid_q && !out_valid_o && !wr_valid_q;


`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_pop_grant_onehot :
  assert property (@(posedge clk_i) $onehot0(pop_gnt));
  assert_pop_only_with_credit :
  assert property (@(posedge clk_i) pop |-> pop_req[pop_idx]);
  assert_push_die_in_range :
  assert property (@(posedge clk_i) push_valid_i |-> (32'(push_i.die) < ND));
  assert_link_die_in_range :
  assert property (@(posedge clk_i) link_valid_i |-> (32'(link_die_i) < ND));

  // A link names a payload pushed in an earlier cycle and not yet linked, for its die.
  logic [NT-1:0] pushed_q;
  logic [DIE_W-1:0] pushed_die_q[NT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
    end else begin
      if (link_valid_i) begin
        pushed_q[link_tag_i] <= 1'b0;
      end
      if (push_valid_i) begin
        pushed_q[push_i.tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      pushed_die_q[push_i.tag] <= push_i.die;
    end
  end

  assert_link_of_pushed_payload :
  assert property (@(posedge clk_i)
    link_valid_i |-> pushed_q[link_tag_i] && (pushed_die_q[link_tag_i] == link_die_i));
  assert_push_of_unlinked_tag_only_once :
  assert property (@(posedge clk_i) push_valid_i |-> !pushed_q[push_i.tag]);
  assert_credit_never_above_depth :
  assert property (@(posedge clk_i)
    done_valid_i |-> (32'(credit_q[done_die_i]) < CRED) || pop_sel[done_die_i]);
  assert_picked_payload_of_its_tag :
  assert property (@(posedge clk_i) (s1_valid_q && !s1_err) |->
    ((s1_cmd.tag == s1_tag_q) && (s1_cmd.die == s1_die_q)));
  assert_out_held :
  assert property (@(posedge clk_i) (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_o
  )));
  assert_drop_held :
  assert property (@(posedge clk_i) (drop_valid_o && !drop_ready_i) |=> drop_valid_o);
`endif

endmodule
