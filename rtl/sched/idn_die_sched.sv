// idn_die_sched: die scheduler. Routes each command from the front end to its die's queue
// (idn_sched_dieq, eight entries, with the die's in-flight block CAM), lets one dispatch
// engine per channel (idn_sched_chan) pick among that channel's dies, and merges the
// sequencers' dones and the abort dones into one stream to the front end.
// Ordering: per die, commands leave in order except that a read goes before programs and
// erases to other blocks; no command leaves while an older command to its block is queued
// or in flight. Two queued commands with the same op and page to the two planes of a
// block pair leave as one two-plane op where the opcode table has the opcodes it needs
// valid (reads: 32h and 06h, which also lets a cache read step change plane; programs 11h,
// erases D1h, both with 78h for the per-plane status). The front end's program-pending
// hint, registered, goes per channel to the sequencers (prog_pend_o, registered) while a
// die's running program may still get its continuation (cache-program confirm wait).
// Latency: command accepted to op_valid_o at best 5 cycles; a sequencer done to done_o
// 1 cycle; an abort to its done 3 cycles when the abort-done FIFO has room.
// Handshakes: cmd, op, seq_done and done are valid/ready; abort_valid_i/abort_ready_o: an
// abort is taken while the abort request FIFO has room (an abort of a tag that is no longer
// queued does nothing here). An abort is searched only while the abort-done FIFO has room,
// so a front end that holds off dones holds off the searches, never loses a done.
module idn_die_sched #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   sched_cmd_t = logic,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Commands from the front end
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input sched_cmd_t cmd_i,
    // Abort by tag
    input logic abort_valid_i,
    output logic abort_ready_o,
    input logic [idn_cfg_pkg::tag_bits(CFG)-1:0] abort_tag_i,
    // Operations to the channel sequencers
    output logic [CFG.num_channels-1:0] op_valid_o,
    input logic [CFG.num_channels-1:0] op_ready_i,
    output nand_op_t op_o[CFG.num_channels],
    // Dones from the channel sequencers
    input logic [CFG.num_channels-1:0] seq_done_valid_i,
    output logic [CFG.num_channels-1:0] seq_done_ready_o,
    input nand_done_t seq_done_i[CFG.num_channels],
    // Dones to the front end
    output logic done_valid_o,
    input logic done_ready_i,
    output nand_done_t done_o,
    // Per channel: a one-plane read of one of its dies is in flight (frame credits)
    output logic chan_rd_one_o[CFG.num_channels],
    // Program-pending hint per global die from the front end (a program accepted, not yet
    // handed here), and per channel, one bit per die of the channel, to the sequencers: the
    // running program's continuation may still come (cache-program confirm wait)
    input logic [idn_cfg_pkg::num_dies(CFG)-1:0] prog_pend_i,
    output logic [CFG.dies_per_channel-1:0] prog_pend_o[CFG.num_channels]
);

  import idn_enc_pkg::*;

  localparam int unsigned CHANNELS = CFG.num_channels;
  localparam int unsigned DIES_CH = CFG.dies_per_channel;
  localparam int unsigned DIES = idn_cfg_pkg::num_dies(CFG);
  localparam int unsigned DIE_BITS = idn_cfg_pkg::die_bits(CFG);
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned TAG_BITS = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned SLOT_BITS = $clog2(CFG.die_queue_depth);
  localparam int unsigned PL_ABITS = LDIE_BITS + SLOT_BITS;
  localparam int unsigned ABORT_FIFO = 4;
  localparam int unsigned ABORT_REQS = 4;
  localparam int unsigned DONE_PORTS = CHANNELS + 1;
  localparam int unsigned DONE_IDX = (DONE_PORTS <= 2) ? 1 : $clog2(DONE_PORTS);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_die_sched: invalid configuration");
  end
  if ($bits(
          sched_cmd_t
      ) <= 1 || $bits(
          nand_op_t
      ) <= 1 || $bits(
          nand_done_t
      ) <= 1) begin : gen_type_check
    $error("idn_die_sched: type parameters must be overridden");
  end
  if (DIES_CH * CHANNELS != (1 << DIE_BITS) && DIES > 2) begin : gen_die_check
    $error("idn_die_sched: die index must split into channel and die on channel");
  end

  logic susp_ok;

  assign susp_ok = regs_i.suspend_en && regs_i.opcode_valid[OPC_SUSPEND] &&
                   regs_i.opcode_valid[OPC_RESUME];

  // Which operations the opcode table lets the die queues form, from its valid bits (static
  // registers), registered once for every queue. Two-plane reads and cache read steps into
  // the other plane need Change Read Column Enhanced (06h) for their data out (the
  // sequencer names each plane's page with it), a two-plane read 32h too. A two-plane
  // program needs 11h, a two-plane erase D1h, and both Read Status Enhanced (78h): the
  // sequencer reads each plane's status with it after their busy wait.
  typedef struct packed {
    logic rd_two;    // reads pair into two-plane reads
    logic rd_plane;  // a read continuation may be in the other plane
    logic pg_two;    // programs pair into two-plane programs
    logic er_two;    // erases pair into two-plane erases
  } form_ok_t;

  form_ok_t form_ok_d;
  form_ok_t form_ok_q;

  assign form_ok_d.rd_two   = regs_i.opcode_valid[OPC_READ_2PLANE] &&
                              regs_i.opcode_valid[OPC_CHG_RCOL_ENH];
  assign form_ok_d.rd_plane = regs_i.opcode_valid[OPC_CHG_RCOL_ENH];
  assign form_ok_d.pg_two   = regs_i.opcode_valid[OPC_PROG_2PLANE] &&
                              regs_i.opcode_valid[OPC_READ_STATUS_ENH];
  assign form_ok_d.er_two   = regs_i.opcode_valid[OPC_ERASE_2PLANE] &&
                              regs_i.opcode_valid[OPC_READ_STATUS_ENH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_ok_q <= '0;
    end else begin
      form_ok_q <= form_ok_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Abort: queued, then searched in every queue and against the command being accepted in
  // the same cycle. No dispatch picks while it searches. A search starts only when the
  // abort-done FIFO has room for its done, and one search runs at a time, so the room is
  // still there in the search cycle.
  // ---------------------------------------------------------------------------------------
  logic                            abort_q;
  logic [            TAG_BITS-1:0] abort_tag_q;
  logic                            abort_req_valid;
  logic [            TAG_BITS-1:0] abort_req_tag;
  logic                            abort_launch;
  logic [$clog2(ABORT_REQS+1)-1:0] abort_req_count;
  logic                            ab_fifo_ready;

  idn_fifo_sync #(
      .T    (logic [TAG_BITS-1:0]),
      .DEPTH(ABORT_REQS)
  ) u_abort_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (abort_valid_i),
      .in_ready_o (abort_ready_o),
      .in_data_i  (abort_tag_i),
      .out_valid_o(abort_req_valid),
      .out_ready_i(abort_launch),
      .out_data_o (abort_req_tag),
      .count_o    (abort_req_count)
  );

  assign abort_launch = abort_req_valid && !abort_q && ab_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_launch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_launch) begin
      abort_tag_q <= abort_req_tag;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Command routing.
  // ---------------------------------------------------------------------------------------
  logic [     DIES-1:0] push_valid;
  logic [     DIES-1:0] push_ready;
  logic [SLOT_BITS-1:0] push_slot                                           [DIES];
  logic                 cmd_drop;
  logic                 cmd_fire;
  logic [ DIE_BITS-1:0] cmd_die;

  logic [     DIES-1:0] cmd_die_sel;  // one-hot decode of the command's die
  logic [SLOT_BITS-1:0] cmd_slot;  // payload slot of the command's die

  assign cmd_die     = cmd_i.die;
  assign cmd_drop    = abort_q && (cmd_i.tag == abort_tag_q);
  assign cmd_ready_o = ((push_ready & cmd_die_sel) != '0) || cmd_drop;
  assign cmd_fire    = cmd_valid_i && cmd_ready_o && !cmd_drop;

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      cmd_die_sel[d] = (32'(cmd_die) == d);
      push_valid[d]  = cmd_valid_i && !cmd_drop && cmd_die_sel[d];
    end
  end

  // The die's free slot by a one-hot AND-OR select on the decoded die.
  always_comb begin
    cmd_slot = '0;
    for (int unsigned d = 0; d < DIES; d++) begin
      cmd_slot = cmd_slot | (push_slot[d] & {SLOT_BITS{cmd_die_sel[d]}});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Die queues.
  // ---------------------------------------------------------------------------------------
  logic       [      DIES-1:0]                prop_valid;
  logic       [      DIES-1:0]                prop_read;
  logic       [      DIES-1:0]                prop_two;
  logic       [      DIES-1:0]                prop_preempt;
  logic       [      DIES-1:0]                prop_cache;
  sched_cmd_t [           1:0]                prop_cmd        [      DIES];
  logic       [           1:0][SLOT_BITS-1:0] prop_slot       [      DIES];
  logic       [      DIES-1:0]                pick;
  logic       [      DIES-1:0]                slot_free_valid;
  logic       [ SLOT_BITS-1:0]                slot_free       [  CHANNELS];
  logic       [      DIES-1:0]                abort_hit;
  sched_cmd_t                                 abort_cmd       [      DIES];
  logic       [      DIES-1:0]                die_done;
  logic       [      DIES-1:0]                die_rd_one;
  logic       [      DIES-1:0]                pg_chain;
  logic       [      DIES-1:0]                pg_queued;
  logic       [      DIES-1:0]                pg_sent_q;
  logic       [      DIES-1:0]                pg_pend_d;
  logic       [      DIES-1:0]                fe_pend_q;
  logic       [      DIES-1:0]                pg_pend_q;
  logic       [DONE_PORTS-1:0]                arb_in_valid;
  logic       [DONE_PORTS-1:0]                arb_in_ready;
  nand_done_t                                 arb_in          [DONE_PORTS];

  for (genvar d = 0; d < DIES; d++) begin : gen_die
    localparam int unsigned CH = d / DIES_CH;

    // A done accepted from this die's channel and naming this die.
    assign die_done[d] = seq_done_valid_i[CH] && seq_done_ready_o[CH] &&
                         (32'(seq_done_i[CH].die) == d);

    idn_sched_dieq #(
        .CFG        (CFG),
        .DIE        (d),
        .sched_cmd_t(sched_cmd_t)
    ) u_dieq (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .susp_ok_i         (susp_ok),
        .read_pass_max_i   (regs_i.read_pass_max),
        .merge_wait_i      (regs_i.merge_wait),
        .read_merge_wait_i (regs_i.read_merge_wait),
        .rd_two_ok_i       (form_ok_q.rd_two),
        .rd_plane_ok_i     (form_ok_q.rd_plane),
        .pg_two_ok_i       (form_ok_q.pg_two),
        .er_two_ok_i       (form_ok_q.er_two),
        .push_valid_i      (push_valid[d]),
        .push_ready_o      (push_ready[d]),
        .push_cmd_i        (cmd_i),
        .push_slot_o       (push_slot[d]),
        .prop_valid_o      (prop_valid[d]),
        .prop_read_o       (prop_read[d]),
        .prop_two_o        (prop_two[d]),
        .prop_preempt_o    (prop_preempt[d]),
        .prop_cache_o      (prop_cache[d]),
        .prop_cmd_o        (prop_cmd[d]),
        .prop_slot_o       (prop_slot[d]),
        .pick_i            (pick[d]),
        .slot_free_valid_i (slot_free_valid[d]),
        .slot_free_i       (slot_free[CH]),
        .abort_launch_i    (abort_launch),
        .abort_launch_tag_i(abort_req_tag),
        .abort_hit_o       (abort_hit[d]),
        .abort_cmd_o       (abort_cmd[d]),
        .done_valid_i      (die_done[d]),
        .done_tag_i        (seq_done_i[CH].tag),
        .rd_one_o          (die_rd_one[d]),
        .pg_chain_o        (pg_chain[d]),
        .pg_queued_o       (pg_queued[d])
    );

    // A program picked for this die and not yet taken by its sequencer (one op in work per
    // channel: the pick and the channel's op handshake never fall in one cycle).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pg_sent_q[d] <= 1'b0;
      end else if (pick[d]) begin
        pg_sent_q[d] <= (prop_cmd[d][0].op == NOP_PROGRAM);
      end else if (op_valid_o[CH] && op_ready_i[CH]) begin
        pg_sent_q[d] <= 1'b0;
      end
    end

    // The hint to the sequencer: a continuation is on its way, or the die's open program
    // chain can take one and one is queued here or pending in the front end. A read,
    // erase or reset queued for the die, a pick of anything else and an abort that finds a
    // command of the die end it (the sequencer ends its wait when the hint falls).
    assign pg_pend_d[d] = !abort_hit[d] &&
                          (pg_sent_q[d] || (pg_chain[d] && (fe_pend_q[d] || pg_queued[d])));
  end

  // Registered once at the input, and once towards the sequencers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_pend_q <= '0;
      pg_pend_q <= '0;
    end else begin
      fe_pend_q <= prog_pend_i;
      pg_pend_q <= pg_pend_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch per channel.
  // ---------------------------------------------------------------------------------------
  for (genvar c = 0; c < CHANNELS; c++) begin : gen_chan
    localparam int unsigned BASE = c * DIES_CH;

    logic       [PL_ABITS-1:0]                pl_wr_addr;
    logic                                     pl_wr_en;
    sched_cmd_t [         1:0]                ch_prop_cmd [DIES_CH];
    logic       [         1:0][SLOT_BITS-1:0] ch_prop_slot[DIES_CH];

    for (genvar k = 0; k < DIES_CH; k++) begin : gen_map
      assign ch_prop_cmd[k]  = prop_cmd[BASE+k];
      assign ch_prop_slot[k] = prop_slot[BASE+k];
    end

    assign pl_wr_en   = cmd_fire && ((32'(cmd_die) >> LDIE_BITS) == c);
    assign pl_wr_addr = {cmd_die[LDIE_BITS-1:0], cmd_slot};

    idn_sched_chan #(
        .CFG        (CFG),
        .sched_cmd_t(sched_cmd_t),
        .nand_op_t  (nand_op_t)
    ) u_chan (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .hold_next_i      (abort_launch),
        .prop_valid_i     (prop_valid[BASE+:DIES_CH]),
        .prop_read_i      (prop_read[BASE+:DIES_CH]),
        .prop_two_i       (prop_two[BASE+:DIES_CH]),
        .prop_preempt_i   (prop_preempt[BASE+:DIES_CH]),
        .prop_cache_i     (prop_cache[BASE+:DIES_CH]),
        .prop_cmd_i       (ch_prop_cmd),
        .prop_slot_i      (ch_prop_slot),
        .pick_o           (pick[BASE+:DIES_CH]),
        .slot_free_valid_o(slot_free_valid[BASE+:DIES_CH]),
        .slot_free_o      (slot_free[c]),
        .pl_wr_en_i       (pl_wr_en),
        .pl_wr_addr_i     (pl_wr_addr),
        .pl_wr_cmd_i      (cmd_i),
        .op_valid_o       (op_valid_o[c]),
        .op_ready_i       (op_ready_i[c]),
        .op_o             (op_o[c])
    );

    assign chan_rd_one_o[c]    = (die_rd_one[BASE+:DIES_CH] != '0);
    assign prog_pend_o[c]      = pg_pend_q[BASE+:DIES_CH];
    assign arb_in_valid[c]     = seq_done_valid_i[c];
    assign seq_done_ready_o[c] = arb_in_ready[c];
    assign arb_in[c]           = seq_done_i[c];
  end

  // ---------------------------------------------------------------------------------------
  // Abort dones: a queued command found by tag, or the command accepted in the same cycle.
  // ---------------------------------------------------------------------------------------
  logic                                  ab_push;
  nand_done_t                            ab_done;
  sched_cmd_t                            ab_cmd;
  logic       [$clog2(ABORT_FIFO+1)-1:0] ab_fifo_count;

  // At most one queue hits (tags are unique): a one-hot AND-OR select of its command, and
  // the command being accepted when no queue hits.
  always_comb begin
    ab_cmd = (abort_hit == '0) ? cmd_i : '0;
    for (int unsigned d = 0; d < DIES; d++) begin
      ab_cmd = ab_cmd | (abort_cmd[d] & {$bits(sched_cmd_t) {abort_hit[d]}});
    end
  end

  assign ab_push = (abort_hit != '0) || (cmd_valid_i && cmd_drop);

  always_comb begin
    ab_done           = '0;
    ab_done.tag       = ab_cmd.tag;
    ab_done.die       = ab_cmd.die;
    ab_done.op        = ab_cmd.op;
    ab_done.status    = NST_ABORTED;
    ab_done.sr        = '0;
    ab_done.retry_idx = ab_cmd.retry_idx;
  end

  idn_fifo_sync #(
      .T    (nand_done_t),
      .DEPTH(ABORT_FIFO)
  ) u_abort_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ab_push),
      .in_ready_o (ab_fifo_ready),
      .in_data_i  (ab_done),
      .out_valid_o(arb_in_valid[CHANNELS]),
      .out_ready_i(arb_in_ready[CHANNELS]),
      .out_data_o (arb_in[CHANNELS]),
      .count_o    (ab_fifo_count)
  );

  // ---------------------------------------------------------------------------------------
  // Done merge to the front end.
  // ---------------------------------------------------------------------------------------
  logic                      merged_valid;
  logic                      merged_ready;
  nand_done_t                merged;
  logic       [DONE_IDX-1:0] merged_idx;

  idn_stream_arb #(
      .T(nand_done_t),
      .N(DONE_PORTS)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arb_in_valid),
      .in_ready_o (arb_in_ready),
      .in_data_i  (arb_in),
      .out_valid_o(merged_valid),
      .out_ready_i(merged_ready),
      .out_data_o (merged),
      .out_idx_o  (merged_idx)
  );

  idn_stream_reg #(
      .T(nand_done_t)
  ) u_done_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (merged_valid),
      .in_ready_o (merged_ready),
      .in_data_i  (merged),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o)
  );

  logic unused_signals;
  assign unused_signals = ^{merged_idx, regs_i, ab_fifo_count, ab_cmd, abort_req_count};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_abort_done_not_lost :
  assert property (@(posedge clk_i) ab_push |-> ab_fifo_ready);
  assert_abort_search_only_when_launched :
  assert property (@(posedge clk_i) ab_push |-> abort_q);
  assert_abort_hits_one_die :
  assert property (@(posedge clk_i) $onehot0(abort_hit));
  assert_cmd_valid_held :
  assert property (@(posedge clk_i) (cmd_valid_i && !cmd_ready_o) |=> cmd_valid_i);
  assert_cmd_stable :
  assert property (@(posedge clk_i) (cmd_valid_i && !cmd_ready_o) |=> $stable(cmd_i));
  assert_done_valid_held :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> done_valid_o);
  assert_done_stable :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> $stable(done_o));
  assert_cmd_die_onehot :
  assert property (@(posedge clk_i) cmd_valid_i |-> $onehot(cmd_die_sel));
  assert_cmd_die_in_range :
  assert property (@(posedge clk_i) cmd_valid_i |-> (32'(cmd_i.die) < DIES));
  // A two-plane op leaves only while its kind pairs (the opcode table is static while
  // operations run).
  for (genvar c = 0; c < CHANNELS; c++) begin : gen_two_assert
    assert_no_two_plane_op_while_pairing_off :
    assert property (@(posedge clk_i)
      (op_valid_o[c] && op_o[c].two_plane) |->
      (((op_o[c].plane[0].op == NOP_READ) && form_ok_q.rd_two) ||
       ((op_o[c].plane[0].op == NOP_PROGRAM) && form_ok_q.pg_two) ||
       ((op_o[c].plane[0].op == NOP_ERASE) && form_ok_q.er_two)));
  end
  // The hint of a program on its way lasts only while its channel has an op in work.
  for (genvar d = 0; d < DIES; d++) begin : gen_pend_assert
    assert_program_sent_only_with_a_pick :
    assert property (@(posedge clk_i) $rose(pg_sent_q[d]) |-> $past(pick[d]));
    assert_no_hint_on_abort_hit :
    assert property (@(posedge clk_i) abort_hit[d] |=> !pg_pend_q[d]);
  end
`endif

endmodule
