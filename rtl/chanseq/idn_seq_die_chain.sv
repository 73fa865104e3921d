// idn_seq_die_chain: cache sequence decisions of one die context, taken from what the next
// slot holds when the decision is due. A read whose next slot holds a continuation at the
// end of its tR, or that is marked cache_next, enters the operation flow's chain wait; a
// program is confirmed with 15h when its next slot holds a continuation as the phase engine
// reaches the confirm (pg_late_o, sampled there), and then waits after tCBSY; with the slot
// empty and the scheduler's hint (prog_pend_i) set it may first wait (pg_wait_o). A
// continuation in the next slot of the same kind and plane count (no retry feature write)
// starts the next step (promote_o; a read in the other plane only while 06h is valid): for
// reads 31h when it is the next page of the predecessor's block on every plane (rd_seq_o),
// else 00h-address-31h, then the predecessor's data out from the cache register; for
// programs its own 80h..15h/10h, whose ready gives the predecessor's status. Without a
// continuation in the slot the sequence ends at once, or, for an op marked cache_next (the
// scheduler held its continuation), after t_rcbsy / t_cbsy cycles: 3Fh for a read inside
// it (end_rd_o), the plain data out for the read at its head (end_plain_o), a wait for the
// array (SR_ARDY) for a program (end_pe_o). A channel reset ends the sequence at its wait
// (flush_chain_o; a head read first runs its data out) or before the continuation's first
// job (flush_start_o).
// Latency: decisions are combinational from the slots and the flow state; the wait count
// loads when the flow enters its chain wait.
// Handshakes: none (one-cycle decisions to the operation flow).
module idn_seq_die_chain #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   nand_op_t = logic
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t regs_i,
    // Slots
    input  nand_op_t               main_op_i,
    input  nand_op_t               next_op_i,
    input  logic                   next_valid_i,
    input  nand_op_t               prior_op_i,
    // Operation flow
    input  logic                   wait_i,         // in the chain wait
    input  logic                   wait_enter_i,   // enters the chain wait
    input  logic                   start_i,        // an op's first job starts
    input  logic                   head_i,         // a new op leaves idle
    input  logic                   rst_req_i,      // a channel reset waits
    input  logic                   cur_pre_i,      // the preempting read runs
    input  idn_enc_pkg::nand_op_e  cur_kind_i,
    input  logic                   cur_retry_i,    // the op uses retry features
    input  logic                   prog_pend_i,    // the die scheduler's program-pending hint
    // Decisions
    output logic                   rd_head_o,      // the read at ready waits
    output logic                   pg_cache_o,     // confirm the program with 15h
    output logic                   pg_late_o,      // ... decided at the confirm
    output logic                   pg_wait_o,      // the confirm may wait for it
    output logic                   rd_seq_o,       // 31h alone for the next page
    output logic                   promote_o,
    output logic                   end_rd_o,
    output logic                   end_plain_o,
    output logic                   end_pe_o,
    output logic                   flush_chain_o,
    output logic                   flush_start_o,
    output logic                   chained_o       // the main op is a continuation
);

  import idn_enc_pkg::*;

  localparam int unsigned WAIT_BITS = 16;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_chain: invalid configuration");
  end
  if ($bits(nand_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_chain: nand_op_t must be overridden");
  end

  logic     [WAIT_BITS-1:0] wait_q;
  logic                     chained_q;
  nand_op_e                 main_kind;
  logic                     main_read;
  logic                     cache_rd_ok;
  logic                     cache_pg_ok;
  logic                     plane_ok;
  logic                     next_fits;
  logic                     stop;

  assign main_kind = main_op_i.plane[0].op;
  assign main_read = (main_kind == NOP_READ);
  assign cache_rd_ok = regs_i.opcode_valid[OPC_READ_CACHE_SEQ] &&
                       regs_i.opcode_valid[OPC_READ_CACHE_END];
  assign cache_pg_ok = regs_i.opcode_valid[OPC_PROG_CACHE];
  // The prior op's data out after a cache read step names its plane with 06h; without 06h
  // (05h: the plane the die was given last) the step stays in the prior op's plane (block
  // bit 0), and a read of the other plane runs as its own read after the sequence ends.
  assign plane_ok    = !main_read || regs_i.opcode_valid[OPC_CHG_RCOL_ENH] ||
                       (next_op_i.plane[0].block[0] == main_op_i.plane[0].block[0]);
  assign next_fits   = next_valid_i && (next_op_i.plane[0].op == main_kind) &&
                       (next_op_i.two_plane == main_op_i.two_plane) &&
                       !((next_op_i.plane[0].retry_idx != '0) && regs_i.retry_feat_valid) &&
                       plane_ok;

  // ---------------------------------------------------------------------------------------
  // Which ops take part: a read or program marked cache_next, not a preempting read.
  // ---------------------------------------------------------------------------------------
  assign rd_head_o  = !cur_pre_i && (cur_kind_i == NOP_READ) &&
                      (main_op_i.cache_next || next_fits) && !cur_retry_i && cache_rd_ok;
  assign pg_cache_o = !cur_pre_i && (cur_kind_i == NOP_PROGRAM) && main_op_i.cache_next &&
                      cache_pg_ok;
  // The phase engine samples this at the program's confirm: 15h when the continuation is in
  // the next slot then (it arrived at any time while the program was in flight), else 10h.
  assign pg_late_o = !cur_pre_i && (cur_kind_i == NOP_PROGRAM) && next_fits && cache_pg_ok;
  // The confirm wait: with no continuation in the slot, the confirm of the last plane may
  // wait (up to cache_wait cycles, counted by the phase engine) while the die scheduler
  // shows that one may still come. A non-fitting op in the next slot, a channel reset that
  // waits, or the hint falling (another command to the die, an abort) ends it.
  logic prog_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_pend_q <= 1'b0;
    end else begin
      prog_pend_q <= prog_pend_i;
    end
  end

  assign pg_wait_o = !cur_pre_i && (cur_kind_i == NOP_PROGRAM) && cache_pg_ok && prog_pend_q &&
                     (regs_i.cache_wait != '0) && !next_valid_i && !rst_req_i;
  assign rd_seq_o   = (main_op_i.plane[0].block == prior_op_i.plane[0].block) &&
                      (32'(main_op_i.plane[0].page) == 32'(prior_op_i.plane[0].page) + 1) &&
                      (!main_op_i.two_plane ||
                       ((main_op_i.plane[1].block == prior_op_i.plane[1].block) &&
                        (32'(main_op_i.plane[1].page) == 32'(prior_op_i.plane[1].page) + 1)));

  // ---------------------------------------------------------------------------------------
  // The chain wait: a channel reset first, then a fitting continuation, then the end.
  // ---------------------------------------------------------------------------------------
  assign stop = !main_op_i.cache_next || (wait_q == '0) || (next_valid_i && !next_fits);
  assign flush_chain_o = wait_i && rst_req_i && (!main_read || chained_q);
  assign promote_o = wait_i && !rst_req_i && next_fits;
  assign end_rd_o = wait_i && !rst_req_i && !promote_o && stop && main_read && chained_q;
  assign end_plain_o = wait_i && main_read && !chained_q && (rst_req_i || (!promote_o && stop));
  assign end_pe_o = wait_i && !rst_req_i && !promote_o && stop && !main_read;
  assign flush_start_o = start_i && rst_req_i && chained_q;
  assign chained_o = chained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (wait_enter_i) begin
      wait_q <= main_read ? regs_i.t_rcbsy : regs_i.t_cbsy;
    end else if (wait_i && (wait_q != '0)) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chained_q <= 1'b0;
    end else if (promote_o) begin
      chained_q <= 1'b1;
    end else if (head_i) begin
      chained_q <= 1'b0;
    end
  end

  // Register fields and op fields the decisions do not use.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, main_op_i, next_op_i, prior_op_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_one_chain_decision :
  assert property (@(posedge clk_i) $onehot0(
      {promote_o, end_rd_o, end_plain_o, end_pe_o, flush_chain_o}
  ));
  assert_promote_only_with_a_continuation :
  assert property (@(posedge clk_i) promote_o |-> next_valid_i);
  assert_no_confirm_wait_with_a_continuation :
  assert property (@(posedge clk_i) pg_wait_o |-> !pg_late_o);
  assert_no_read_step_into_the_other_plane_without_chg_rcol_enh :
  assert property (@(posedge clk_i)
    (promote_o && main_read && !regs_i.opcode_valid[OPC_CHG_RCOL_ENH]) |->
    (next_op_i.plane[0].block[0] == main_op_i.plane[0].block[0]));
  assert_decisions_only_in_the_wait :
  assert property (@(posedge clk_i)
    (promote_o || end_rd_o || end_plain_o || end_pe_o || flush_chain_o) |-> wait_i);
`endif

endmodule
