// idn_fe_late: late-abort filter in front of the tag table and the scheduler abort queue.
// A tag that is not in flight but whose completion is queued for the writer, or written to
// the completion ring and not yet consumed (its slot in [cpl_head, cpl_tail)), is not free:
// an abort of it is late. It is neither applied nor held; late_o pulses. Every other abort
// passes, one cycle later, to the tag table (applied to a tag in flight, otherwise held).
// Per tag: a queued-completion bit (set when a completion of the tag enters a completion
// queue, cleared when the writer takes it) and, in an idn_ram_2p, the sequence number of
// the tag's last completion taken by the writer. The entries in [cpl_head, cpl_tail) are
// the last (cpl_tail - cpl_head) taken, so on an abort one read of the tag's sequence
// number and one compare with the writer's count decide; no search. The compare is exact
// while a tag's last completion is fewer than 2^SEQ_W completions old. A late abort of a
// tag whose completion is still queued marks the tag; the writer's take of that completion
// sets its abort_late bit (take_late_o, in the take's cycle) and clears the mark.
// Latency: one cycle from abort_i to abort_o or late_o; flow_cpl_i is registered (the
// queued bit is set a cycle later, the registered event counts as queued meanwhile).
// No handshakes: every input is an observed event; outputs are one-cycle pulses,
// take_late_o a level beside take_i.
module idn_fe_late #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           IDX_W = idn_cfg_pkg::RING_IDX_BITS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Completion ring registers and the writer's tail
    input  idn_enc_pkg::idn_regs_t                    regs_i,
    input  logic                   [       IDX_W-1:0] cpl_tail_i,
    // Abort by tag (tag below num_tags)
    input  logic                                      abort_i,
    input  logic                   [       TAG_W-1:0] abort_tag_i,
    // Tags in flight
    input  logic                   [CFG.num_tags-1:0] busy_i,
    // Completions queued: a finished command, a failed descriptor
    input  logic                                      flow_cpl_i,
    input  logic                   [       TAG_W-1:0] flow_cpl_tag_i,
    input  logic                                      bad_cpl_i,
    input  logic                   [       TAG_W-1:0] bad_cpl_tag_i,
    // Completion taken by the writer (its slot is cpl_tail_i in that cycle)
    input  logic                                      take_i,
    input  logic                   [       TAG_W-1:0] take_tag_i,
    // The completion taken in this cycle gets its abort_late bit set
    output logic                                      take_late_o,
    // Aborts that are not late, and the late ones
    output logic                                      abort_o,
    output logic                   [       TAG_W-1:0] abort_tag_o,
    output logic                                      late_o
);

  localparam int unsigned NT = CFG.num_tags;
  // Completions counted between a tag's last completion and an abort of it.
  localparam int unsigned SEQ_W = 32;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_late: invalid configuration");
  end
  if (SEQ_W <= IDX_W) begin : gen_seq_check
    $error("idn_fe_late: the sequence count must outrun the largest completion ring");
  end

  logic             flow_cpl_q;
  logic [TAG_W-1:0] flow_cpl_tag_q;
  logic [   NT-1:0] flow_cpl_vec;
  logic [   NT-1:0] queued_q;
  logic [   NT-1:0] queued;
  logic [   NT-1:0] taken_q;
  logic [SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] seq_rd;
  logic             chk_q;
  logic [TAG_W-1:0] chk_tag_q;
  logic             chk_taken_q;
  logic [SEQ_W-1:0] chk_seq_q;
  logic [IDX_W-1:0] unconsumed_q;
  logic [IDX_W-1:0] ring_mask;
  logic [IDX_W-1:0] unconsumed;
  logic [SEQ_W-1:0] age;
  logic             in_ring;
  logic             late;
  logic             mark_now;
  logic             mark_take;
  logic [   NT-1:0] mark_q;

  // ---------------------------------------------------------------------------------------
  // Completion event register. The flow's completion (valid and tag) comes at the end of
  // the tag table's update path, so it is registered here before it reaches the per-tag
  // bits. While it sits in the register (the cycle after the completion was queued), the
  // completion counts as queued: `queued` is the queued bit or the registered event.
  // Orderings, for a completion of tag T queued in cycle N:
  // - An abort checked in N or before finds T busy: applied (a completion is only queued
  //   for a tag in flight, asserted).
  // - Checked in N+1: the registered event matches, the abort is late (T not busy), and a
  //   take of T in N+1 gets take_late_o (mark_take).
  // - The writer takes the completion in N+1 at the earliest (the flow's completion queue
  //   has a registered output). A take of T in N+1 wins over the registered event, so the
  //   bit stays clear; from N+2 on, the take (chk_taken_q) and the ring compare decide.
  // - No take in N+1: the bit is set at the end of N+1 and counts from N+2 on.
  // - A reuse of T needs its completion consumed first; a later completion of T enters
  //   the same register, and a failed descriptor's completion still sets the bit at once.
  // So `queued` equals, in every cycle, the bit as set by flow_cpl_i in its own cycle.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_cpl_q     <= 1'b0;
      flow_cpl_tag_q <= '0;
    end else begin
      flow_cpl_q     <= flow_cpl_i;
      flow_cpl_tag_q <= flow_cpl_tag_i;
    end
  end

  always_comb begin : proc_flow_cpl_vec
    flow_cpl_vec = '0;
    flow_cpl_vec[flow_cpl_tag_q] = flow_cpl_q;
  end

  assign queued = queued_q | flow_cpl_vec;

  // ---------------------------------------------------------------------------------------
  // Per-tag state. A completion is queued at most once per tag at a time (a tag completes
  // once per command, and a failed descriptor of a tag in flight gives ST_TAG_BUSY, whose
  // tag the abort path treats as in flight); the writer's take clears the bit, also when
  // the completion is still in the event register.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      taken_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (bad_cpl_i && (bad_cpl_tag_i == TAG_W'(i))) begin
          queued_q[i] <= 1'b1;
        end else if (take_i && (take_tag_i == TAG_W'(i))) begin
          queued_q[i] <= 1'b0;
        end else if (flow_cpl_vec[i]) begin
          queued_q[i] <= 1'b1;
        end
        if (take_i && (take_tag_i == TAG_W'(i))) begin
          taken_q[i] <= 1'b1;
        end
      end
    end
  end

  // Completions taken by the writer since reset, modulo 2^SEQ_W.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (take_i) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Sequence number of each tag's last completion taken (valid where taken_q is set).
  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH(SEQ_W)
  ) u_seq_ram (
      .clk_i    (clk_i),
      .wr_en_i  (take_i),
      .wr_addr_i(take_tag_i),
      .wr_data_i(seq_q),
      .rd_en_i  (abort_i),
      .rd_addr_i(abort_tag_i),
      .rd_data_o(seq_rd)
  );

  // ---------------------------------------------------------------------------------------
  // Check, one cycle after the abort. The RAM returns the old number when the tag's
  // completion is taken in the abort's cycle: that take is remembered instead. A take in
  // the check cycle finds the queued bit still set. The count and the ring occupancy are
  // registered in the read cycle, so the check compares values of one cycle and no
  // register input reaches it combinationally; a head moved by firmware in the check
  // cycle counts from the next abort on.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_q        <= 1'b0;
      chk_tag_q    <= '0;
      chk_taken_q  <= 1'b0;
      chk_seq_q    <= '0;
      unconsumed_q <= '0;
    end else begin
      chk_q        <= abort_i;
      chk_tag_q    <= abort_tag_i;
      chk_taken_q  <= abort_i && take_i && (take_tag_i == abort_tag_i);
      chk_seq_q    <= seq_q;
      unconsumed_q <= unconsumed;
    end
  end

  // Entries written and not consumed: the last `unconsumed` completions taken. The tag's
  // completion is the age-th most recent one (age 1: the last taken).
  assign ring_mask  = IDX_W'((32'(1) << regs_i.cpl_size_log2) - 1);
  assign unconsumed = (cpl_tail_i - regs_i.cpl_head) & ring_mask;
  assign age        = chk_seq_q - seq_rd;
  assign in_ring    = taken_q[chk_tag_q] && (age <= SEQ_W'(unconsumed_q));
  assign late       = !busy_i[chk_tag_q] && (queued[chk_tag_q] || chk_taken_q || in_ring);

  // A late abort of a tag whose completion is queued: that completion, not yet taken by the
  // writer (a take in this cycle finds the queued bit still set), carries abort_late. The
  // mark is the queued part of the check only, not the ring compare, so the take path stays
  // short. A mark is cleared by the take of the tag's completion (and is set only while
  // one is queued, so it never reaches a later command of the tag).
  assign mark_now   = chk_q && !busy_i[chk_tag_q] && queued[chk_tag_q];
  assign mark_take  = mark_now && take_i && (take_tag_i == chk_tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (take_i && (take_tag_i == TAG_W'(i))) begin
          mark_q[i] <= 1'b0;
        end else if (mark_now && (chk_tag_q == TAG_W'(i))) begin
          mark_q[i] <= 1'b1;
        end
      end
    end
  end

  assign take_late_o = take_i && (mark_q[take_tag_i] || mark_take);

  assign abort_o     = chk_q && !late;
  assign abort_tag_o = chk_tag_q;
  assign late_o      = chk_q && late;

  // Register fields this unit does not read.
  logic unused_regs;
  assign unused_regs = ^regs_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_late_or_passed_once :
  assert property (@(posedge clk_i) !(abort_o && late_o));
  assert_abort_passes_next_cycle :
  assert property (@(posedge clk_i) abort_i |=> (abort_o || late_o));
  assert_mark_only_while_queued :
  assert property (@(posedge clk_i) ((mark_q & ~queued) == '0));
  assert_abort_after_completion_late :
  assert property (@(posedge clk_i)
    (chk_q && flow_cpl_q && (flow_cpl_tag_q == chk_tag_q) && !busy_i[chk_tag_q]) |-> late_o);

  // The queued bits as set in the completion's own cycle (a shadow for the check only):
  // a completion sets its tag's bit, a take clears it, a set wins. `queued` must equal it.
  logic [NT-1:0] queued_ref_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_ref_q <= '0;
    end else begin
      queued_ref_q <= (queued_ref_q & ~(NT'(take_i) << take_tag_i)) |
                      (NT'(flow_cpl_i) << flow_cpl_tag_i) | (NT'(bad_cpl_i) << bad_cpl_tag_i);
    end
  end
  assert_queued_as_in_completion_cycle :
  assert property (@(posedge clk_i) (queued == queued_ref_q));
  assert_marked_abort_counted_late :
  assert property (@(posedge clk_i) mark_now |-> late_o);
  assert_no_completion_of_tag_in_flight :
  assert property (@(posedge clk_i) flow_cpl_i |-> busy_i[flow_cpl_tag_i]);
`endif

endmodule
