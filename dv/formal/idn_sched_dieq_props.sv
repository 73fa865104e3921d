// idn_sched_dieq_props: proof wrapper of idn_sched_dieq in the boot configuration (eight
// entries, 16 tags). Proves that the ageing counts of the queue never saturate: when a
// picked read (or pair) adds its passes to a queued program or erase, the sum stays within
// the 8-bit count, so the count's saturating branch is never taken and a fault on that
// branch (mutant m07 of dv/mutants/mutants.tsv) changes no reachable behaviour. The reason
// is the ageing rule: a read passes a program or erase only while its count is below
// read_pass_max_i (8 bits, so at most 254), a pair only while the count plus one is below
// it (at most 253), and a program or erase with a count above zero has no older read left
// (reads leave oldest first), so the second read of a pair passes only counts of zero or
// counts the first read passes too. The helper invariants state those three facts on the
// queue's registers (entries and the registered proposal); they are proved with the
// property, which makes it inductive.
// The environment follows the unit's contract: a pick only of a valid proposal and never
// with an abort, a slot released only while in use by no queued entry, no push of a queued
// tag; everything else (pushes, aborts, dones, register values, which may change at any
// time) is free. The queue's count, distinct tags and distinct payload slots in use are
// invariants proved with the others.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
`include "idn_typedef.svh"

module idn_sched_dieq_props #(
    localparam idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_BOOT,
    localparam int unsigned           DEPTH    = CFG.die_queue_depth,
    localparam int unsigned           IDX_BITS = $clog2(DEPTH),
    localparam int unsigned           TAG_BITS = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           BLK_BITS = idn_cfg_pkg::block_bits(CFG),
    localparam int unsigned           PG_BITS  = idn_cfg_pkg::page_bits(CFG),
    localparam int unsigned           DIE_BITS = idn_cfg_pkg::die_bits(CFG)
) (
    input logic                clk_i,
    input logic                rst_ni,
    // Register fields
    input logic                susp_ok_i,
    input logic [         7:0] read_pass_max_i,
    input logic [        15:0] merge_wait_i,
    input logic [        15:0] read_merge_wait_i,
    input logic                rd_two_ok_i,
    input logic                rd_plane_ok_i,
    input logic                pg_two_ok_i,
    input logic                er_two_ok_i,
    // Pushed command (the fields the queue keeps)
    input logic                push_valid_i,
    input logic [TAG_BITS-1:0] push_tag_i,
    input logic [         1:0] push_op_i,
    input logic [BLK_BITS-1:0] push_block_i,
    input logic [ PG_BITS-1:0] push_page_i,
    input logic [         4:0] push_retry_i,
    // Pick, slot release, abort, done
    input logic                pick_i,
    input logic                slot_free_valid_i,
    input logic [IDX_BITS-1:0] slot_free_i,
    input logic                abort_valid_i,
    input logic [TAG_BITS-1:0] abort_tag_i,
    input logic                done_valid_i,
    input logic [TAG_BITS-1:0] done_tag_i
);

  import idn_enc_pkg::*;

  `IDN_TYPEDEF_NAND(CFG)

  sched_cmd_t push_cmd;
  logic       prop_valid;
  logic       push_ready;

  always_comb begin
    push_cmd           = '0;
    push_cmd.tag       = push_tag_i;
    push_cmd.op        = nand_op_e'(push_op_i);
    push_cmd.die       = DIE_BITS'(0);
    push_cmd.block     = push_block_i;
    push_cmd.page      = push_page_i;
    push_cmd.retry_idx = push_retry_i;
  end

  // Outputs the properties do not read.
  logic [IDX_BITS-1:0] o_push_slot;
  logic o_prop_read;
  logic o_prop_two;
  logic o_prop_preempt;
  logic o_prop_cache;
  sched_cmd_t [1:0] o_prop_cmd;
  logic [1:0][IDX_BITS-1:0] o_prop_slot;
  logic o_abort_hit;
  sched_cmd_t o_abort_cmd;
  logic o_rd_one;
  logic o_pg_chain;
  logic o_pg_queued;
  logic unused_outputs;

  idn_sched_dieq #(
      .CFG        (CFG),
      .DIE        (0),
      .sched_cmd_t(sched_cmd_t)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .susp_ok_i         (susp_ok_i),
      .read_pass_max_i   (read_pass_max_i),
      .merge_wait_i      (merge_wait_i),
      .read_merge_wait_i (read_merge_wait_i),
      .rd_two_ok_i       (rd_two_ok_i),
      .rd_plane_ok_i     (rd_plane_ok_i),
      .pg_two_ok_i       (pg_two_ok_i),
      .er_two_ok_i       (er_two_ok_i),
      .push_valid_i      (push_valid_i),
      .push_ready_o      (push_ready),
      .push_cmd_i        (push_cmd),
      .push_slot_o       (o_push_slot),
      .prop_valid_o      (prop_valid),
      .prop_read_o       (o_prop_read),
      .prop_two_o        (o_prop_two),
      .prop_preempt_o    (o_prop_preempt),
      .prop_cache_o      (o_prop_cache),
      .prop_cmd_o        (o_prop_cmd),
      .prop_slot_o       (o_prop_slot),
      .pick_i            (pick_i),
      .slot_free_valid_i (slot_free_valid_i),
      .slot_free_i       (slot_free_i),
      .abort_launch_i    (abort_valid_i),
      .abort_launch_tag_i(abort_tag_i),
      .abort_hit_o       (o_abort_hit),
      .abort_cmd_o       (o_abort_cmd),
      .done_valid_i      (done_valid_i),
      .done_tag_i        (done_tag_i),
      .rd_one_o          (o_rd_one),
      .pg_chain_o        (o_pg_chain),
      .pg_queued_o       (o_pg_queued)
  );

  assign unused_outputs = ^{
      o_push_slot,
      o_prop_read,
      o_prop_two,
      o_prop_preempt,
      o_prop_cache,
      o_prop_cmd,
      o_prop_slot,
      o_abort_hit,
      o_abort_cmd,
      o_rd_one,
      o_pg_chain,
      o_pg_queued
  };

  // ------------------------------------------------------------------------------------
  // The queue's entries as the properties read them.
  // ------------------------------------------------------------------------------------
  logic [   DEPTH-1:0]      q_rd;  // a queued read
  logic [   DEPTH-1:0]      q_pe;  // a queued program or erase
  logic [   DEPTH-1:0][7:0] q_passed;
  logic [IDX_BITS-1:0]      i0;
  logic [IDX_BITS-1:0]      i1;
  logic                     p_rd;  // a valid read proposal
  logic                     p_two;  // ... of a pair

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      q_rd[i] = u_dut.valid[i] && (u_dut.ent_q[i].key.op == NOP_READ);
      q_pe[i]     = u_dut.valid[i] && ((u_dut.ent_q[i].key.op == NOP_PROGRAM) ||
                                       (u_dut.ent_q[i].key.op == NOP_ERASE));
      q_passed[i] = u_dut.ent_q[i].passed;
    end
  end

  assign i0    = u_dut.prop_i0_q;
  assign i1    = u_dut.prop_i1_q;
  assign p_rd  = u_dut.prop_valid_q && u_dut.prop_read_q;
  assign p_two = p_rd && u_dut.prop_two_q;

  // Goal: the passes a pick adds to each queued program or erase keep its count within 8
  // bits (the passes of the unit's ageing: one per picked read younger than the entry).
  logic no_overflow;

  always_comb begin
    no_overflow = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [1:0] inc;
      inc = '0;
      if (pick_i && u_dut.prop_read_q && q_pe[i]) begin
        inc = 2'(IDX_BITS'(i) < i0) + 2'(u_dut.prop_two_q && (IDX_BITS'(i) < i1));
      end
      no_overflow &= (32'(q_passed[i]) + 32'(inc) <= 32'd255);
    end
  end

  // Helper invariants.
  // older_read: a program or erase with a count above zero has no read older than it.
  // prop_read: a read proposal names the oldest queued read, with its one-hot position,
  // and every program or erase older than it has a count below 255.
  // prop_pair: a pair proposal's second read is the only other read older than its
  // position, after the first, and every program or erase older than the first read has a
  // count below 254.
  logic older_read_ok;
  logic prop_read_ok;
  logic prop_pair_ok;

  always_comb begin
    older_read_ok = 1'b1;
    prop_read_ok  = 1'b1;
    prop_pair_ok  = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        older_read_ok &= !(q_pe[i] && (q_passed[i] != '0) && q_rd[j]);
      end
    end
    if (p_rd) begin
      prop_read_ok &= q_rd[i0];
      prop_read_ok &= (u_dut.prop_v0_q == (DEPTH'(1) << i0));
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (IDX_BITS'(j) < i0) begin
          prop_read_ok &= !q_rd[j];
          prop_read_ok &= !(q_pe[j] && (q_passed[j] == 8'd255));
        end
      end
    end
    if (p_two) begin
      prop_pair_ok &= q_rd[i1] && (i0 < i1);
      prop_pair_ok &= (u_dut.prop_v1_q == (DEPTH'(1) << i1));
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if ((IDX_BITS'(j) < i1) && (IDX_BITS'(j) != i0)) begin
          prop_pair_ok &= !q_rd[j];
        end
        if (IDX_BITS'(j) < i0) begin
          prop_pair_ok &= !(q_pe[j] && (q_passed[j] >= 8'd254));
        end
      end
    end
  end

  // The count stays within the depth; the queued entries have distinct tags (the front end
  // never pushes a tag that is queued) and distinct payload slots, each in use.
  logic queue_ok;

  always_comb begin
    queue_ok = (32'(u_dut.count_q) <= DEPTH);
    for (int unsigned i = 0; i < DEPTH; i++) begin
      queue_ok &= !u_dut.valid[i] || u_dut.slot_used_q[u_dut.ent_q[i].slot];
      for (int unsigned j = 0; j < i; j++) begin
        queue_ok &= !(u_dut.valid[i] && (u_dut.ent_q[i].key.tag == u_dut.ent_q[j].key.tag));
        queue_ok &= !(u_dut.valid[i] && (u_dut.ent_q[i].slot == u_dut.ent_q[j].slot));
      end
    end
  end

  // The unit's contract.
  logic env_ok;
  logic tag_new;
  logic slot_left;  // the released slot is not a queued entry's

  always_comb begin
    tag_new   = 1'b1;
    slot_left = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      tag_new &= !(u_dut.valid[i] && (u_dut.ent_q[i].key.tag == push_tag_i));
      slot_left &= !(u_dut.valid[i] && (u_dut.ent_q[i].slot == slot_free_i));
    end
  end

  // The queue searches an abort in the cycle after its launch (its own register of it);
  // the contract's "never a pick with an abort" is about that cycle.
  assign env_ok = (!pick_i || (prop_valid && !u_dut.abort_q)) &&
                  (!slot_free_valid_i || (u_dut.slot_used_q[slot_free_i] && slot_left)) &&
                  (!push_valid_i || tag_new);

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      assume_unit_contract : assume (env_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_pass_counts_never_saturate : assert (no_overflow);
      assert_count_and_tags : assert (queue_ok);
      assert_no_read_older_than_passed_entry : assert (older_read_ok);
      assert_read_proposal_oldest_read : assert (prop_read_ok);
      assert_pair_proposal_second_read : assert (prop_pair_ok);
    end
  end

  // Reachability (cover task): a pair picked past a program or erase, and a count of two.
  always_comb begin
    if (rst_ni) begin
      cover_pair_passes_program : cover (pick_i && p_two && q_pe[0] && (i0 != '0));
      cover_count_two : cover (q_pe[0] && (q_passed[0] == 8'd2));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_unit_contract :
  assume property (@(posedge clk_i) env_ok);

  assert_pass_counts_never_saturate :
  assert property (@(posedge clk_i) no_overflow);
  assert_count_and_tags :
  assert property (@(posedge clk_i) queue_ok);
  assert_no_read_older_than_passed_entry :
  assert property (@(posedge clk_i) older_read_ok);
  assert_read_proposal_oldest_read :
  assert property (@(posedge clk_i) prop_read_ok);
  assert_pair_proposal_second_read :
  assert property (@(posedge clk_i) prop_pair_ok);
`endif

endmodule
