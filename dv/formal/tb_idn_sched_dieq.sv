// tb_idn_sched_dieq: Verilator bench that runs the properties of idn_sched_dieq_props as
// concurrent SVA under random legal stimulus in the boot configuration (eight entries, 16
// tags): pushes of reads, programs, erases and resets with tags not queued or in flight,
// on a few blocks and pages so that reads pair, pass programs and hit blocks in flight;
// picks of the proposal into a free class, never with an abort; dones of tags in flight;
// payload slots released once their command has left the queue; aborts of queued tags;
// read_pass_max_i changed while the queue is empty (small values, so that counts reach it,
// and 255).
// The bench reads the unit's proposal, slots and entries to keep its stimulus legal and
// keeps its own sets of queued and in-flight tags. Fixed seed (SEED), fixed cycle count
// (CYCLES), one reset under traffic. A failed assertion stops the run with an error; at
// the end the bench requires pairs picked past a program or erase, counts that reached
// read_pass_max_i, and prints "TEST PASSED".
module tb_idn_sched_dieq #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 100000
);

  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_BOOT;
  localparam int unsigned DEPTH = CFG.die_queue_depth;
  localparam int unsigned IDX_BITS = $clog2(DEPTH);
  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned TAG_BITS = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned BLK_BITS = idn_cfg_pkg::block_bits(CFG);
  localparam int unsigned PG_BITS = idn_cfg_pkg::page_bits(CFG);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned MIN_EVENTS = 20;

  logic                clk;
  logic                rst_n;
  logic                susp_ok;
  logic [         7:0] pass_max;
  logic                push_valid;
  logic [TAG_BITS-1:0] push_tag;
  logic [         1:0] push_op;
  logic [BLK_BITS-1:0] push_block;
  logic [ PG_BITS-1:0] push_page;
  logic                pick;
  logic                slot_free_valid;
  logic [IDX_BITS-1:0] slot_free;
  logic                abort_valid;
  logic [TAG_BITS-1:0] abort_tag;
  logic                abort_valid_d;  // the abort launched in the cycle before
  logic [TAG_BITS-1:0] abort_tag_d;
  logic                done_valid;
  logic [TAG_BITS-1:0] done_tag;

  idn_sched_dieq_props u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .susp_ok_i        (susp_ok),
      .read_pass_max_i  (pass_max),
      .merge_wait_i     (16'd4),
      .read_merge_wait_i(16'd2),
      .rd_two_ok_i      (1'b1),
      .rd_plane_ok_i    (1'b1),
      .pg_two_ok_i      (1'b1),
      .er_two_ok_i      (1'b1),
      .push_valid_i     (push_valid),
      .push_tag_i       (push_tag),
      .push_op_i        (push_op),
      .push_block_i     (push_block),
      .push_page_i      (push_page),
      .push_retry_i     (5'd0),
      .pick_i           (pick),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .abort_valid_i    (abort_valid),
      .abort_tag_i      (abort_tag),
      .done_valid_i     (done_valid),
      .done_tag_i       (done_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    automatic bit [NUM_TAGS-1:0] queued = '0;
    automatic bit [NUM_TAGS-1:0] in_flight = '0;
    automatic bit [DEPTH-1:0] left_slot = '0;  // slots of commands that left the queue
    automatic int unsigned n_pair_pass = 0;
    automatic int unsigned n_full = 0;
    automatic int unsigned n_pick = 0;
    // The proposal picked at the last rising edge.
    automatic bit pick_two = 1'b0;
    automatic bit push_took = 1'b0;
    automatic bit [1:0][TAG_BITS-1:0] pick_tag = '0;
    automatic bit [1:0][IDX_BITS-1:0] pick_slot = '0;
    void'($urandom(SEED));
    rst_n           = 1'b0;
    susp_ok         = 1'b1;
    pass_max        = 8'd2;
    push_valid      = 1'b0;
    push_tag        = '0;
    push_op         = '0;
    push_block      = '0;
    push_page       = '0;
    pick            = 1'b0;
    slot_free_valid = 1'b0;
    slot_free       = '0;
    abort_valid     = 1'b0;
    abort_valid_d   = 1'b0;
    abort_tag_d     = '0;
    abort_tag       = '0;
    done_valid      = 1'b0;
    done_tag        = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      automatic bit [NUM_TAGS-1:0] busy;
      automatic bit [NUM_TAGS-1:0] abort_cand;
      @(negedge clk);
      // Bookkeeping of the last rising edge.
      if (!rst_n) begin
        queued        = '0;
        in_flight     = '0;
        left_slot     = '0;
        abort_valid_d = 1'b0;
      end else begin
        if (push_valid && push_took) queued[push_tag] = 1'b1;
        // The queue searches an abort in the cycle after its launch: the tag leaves the
        // queue at the edge after that.
        if (abort_valid_d) queued[abort_tag_d] = 1'b0;
        abort_valid_d = abort_valid;
        abort_tag_d   = abort_tag;
        if (done_valid) in_flight[done_tag] = 1'b0;
        if (slot_free_valid) left_slot[slot_free] = 1'b0;
        if (pick) begin
          n_pick++;
          for (int unsigned p = 0; p < 2; p++) begin
            if (p == 0 || pick_two) begin
              queued[pick_tag[p]]     = 1'b0;
              in_flight[pick_tag[p]]  = 1'b1;
              left_slot[pick_slot[p]] = 1'b1;
            end
          end
        end
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        n_full += 32'(u_props.q_pe[i] && (pass_max != '0) && (u_props.q_passed[i] == pass_max));
      end
      busy = queued | in_flight;
      // A pick of the proposal into a free class, never with an abort.
      pick = u_props.prop_valid && !u_props.u_dut.cam_full && !u_props.u_dut.abort_q &&
             ($urandom_range(99) < 30);
      pick_two = u_props.u_dut.prop_two_q;
      for (int unsigned p = 0; p < 2; p++) begin
        pick_tag[p]  = u_props.u_dut.prop_cmd_o[p].tag;
        pick_slot[p] = u_props.u_dut.prop_slot_o[p];
      end
      if (pick && u_props.p_two && u_props.q_pe[0] && (u_props.i0 != '0)) n_pair_pass++;
      // Not the tag whose abort was launched in the cycle before (its search runs now).
      abort_cand  = queued & ~(abort_valid_d ? (NUM_TAGS'(1) << abort_tag_d) : '0);
      abort_valid = !pick && (abort_cand != '0) && ($urandom_range(99) < 3);
      if (abort_valid) begin
        do abort_tag = TAG_BITS'($urandom_range(NUM_TAGS - 1)); while (!abort_cand[abort_tag]);
      end
      // A done of a tag in flight; the slot of a command that has left.
      done_valid = (in_flight != '0) && ($urandom_range(99) < 8);
      if (done_valid) begin
        do done_tag = TAG_BITS'($urandom_range(NUM_TAGS - 1)); while (!in_flight[done_tag]);
      end
      slot_free_valid = (left_slot != '0) && ($urandom_range(99) < 40);
      if (slot_free_valid) begin
        do slot_free = IDX_BITS'($urandom_range(DEPTH - 1)); while (!left_slot[slot_free]);
      end
      // A push of a tag neither queued nor in flight: reads mostly, on two block pairs and
      // two pages, so that reads pair and pass the programs and erases between them.
      push_valid = (busy != '1) && ($urandom_range(99) < 25);
      push_took  = u_props.push_ready;
      if (push_valid) begin
        do push_tag = TAG_BITS'($urandom_range(NUM_TAGS - 1)); while (busy[push_tag]);
      end
      push_op    = ($urandom_range(99) < 65) ? 2'd0 : 2'($urandom_range(1, 3));
      push_block = BLK_BITS'($urandom_range(3) + 8 * $urandom_range(1));
      push_page  = PG_BITS'($urandom_range(1));
      // read_pass_max_i changes while the queue is empty: the unit's assertion that no
      // read passes an aged entry is checked at the pick against the register's value then,
      // so lowering it between a proposal and its pick would fire it.
      if ((u_props.u_dut.count_q == '0) && ($urandom_range(99) < 5)) begin
        pass_max = ($urandom_range(3) == 0) ? 8'd255 : 8'($urandom_range(3));
      end
      susp_ok = ($urandom_range(99) < 90);
      rst_n   = (cyc != RESET_CYCLE);
    end
    $display("figure: picks %0d pairs past a program or erase %0d counts at the limit %0d", n_pick,
             n_pair_pass, n_full);
    if (n_pair_pass < MIN_EVENTS || n_full < MIN_EVENTS) begin
      $fatal(1, "tb_idn_sched_dieq: stimulus did not pick pairs past programs or reach limits");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
