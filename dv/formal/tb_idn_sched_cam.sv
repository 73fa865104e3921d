// tb_idn_sched_cam: Verilator bench that runs the properties of idn_sched_cam_props as
// concurrent SVA under random legal stimulus, in the boot configuration's widths (16 tags,
// 1,024 blocks) with blocks drawn from a few values so that lookups hit: inserts of one or
// two planes into a free class (the die's operation or a preempting read) with tags not in
// flight, dones for tags in flight, lookups of random blocks, one reset under traffic. The
// bench keeps its own set of the tags in flight to choose legal stimulus. Fixed seed
// (SEED), fixed cycle count (CYCLES). A failed assertion stops the run with an error; at
// the end the bench requires lookup hits, four commands in flight and an insert beside a
// done, and prints "TEST PASSED".
module tb_idn_sched_cam #(
    parameter int unsigned NUM_TAGS   = 16,
    parameter int unsigned NUM_BLOCKS = 1024,
    parameter int unsigned SEED       = 1,
    parameter int unsigned CYCLES     = 20000
);

  localparam int unsigned LOOKUPS = 2;
  localparam int unsigned TAG_BITS = $clog2(NUM_TAGS);
  localparam int unsigned BLK_BITS = $clog2(NUM_BLOCKS);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned BLOCK_CHOICES = 6;
  localparam int unsigned MIN_EVENTS = 50;

  logic                              clk;
  logic                              rst_n;
  logic                              ins_valid;
  logic                              ins_pre;
  logic                              ins_two;
  logic                              ins_pe;
  logic [         1:0][TAG_BITS-1:0] ins_tag;
  logic [         1:0][BLK_BITS-1:0] ins_block;
  logic                              del_valid;
  logic [TAG_BITS-1:0]               del_tag;
  logic [ LOOKUPS-1:0][BLK_BITS-1:0] lk_block;
  logic [ LOOKUPS-1:0]               lk_hit;

  idn_sched_cam_props #(
      .NUM_TAGS  (NUM_TAGS),
      .NUM_BLOCKS(NUM_BLOCKS),
      .LOOKUPS   (LOOKUPS)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ins_valid_i(ins_valid),
      .ins_pre_i  (ins_pre),
      .ins_two_i  (ins_two),
      .ins_pe_i   (ins_pe),
      .ins_tag_i  (ins_tag),
      .ins_block_i(ins_block),
      .del_valid_i(del_valid),
      .del_tag_i  (del_tag),
      .lk_block_i (lk_block),
      .lk_hit_o   (lk_hit),
      .empty_o    (),
      .main_pe_o  (),
      .pre_busy_o ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [BLK_BITS-1:0] pick_block();
    return BLK_BITS'($urandom_range(BLOCK_CHOICES - 1) * 37);
  endfunction

  // A tag that is not in flight (the set never fills: at most four tags are in flight).
  function automatic logic [TAG_BITS-1:0] free_tag(input bit [NUM_TAGS-1:0] busy);
    logic [TAG_BITS-1:0] t;
    do t = TAG_BITS'($urandom_range(NUM_TAGS - 1)); while (busy[t]);
    return t;
  endfunction

  initial begin
    automatic bit [NUM_TAGS-1:0] in_flight = '0;
    automatic bit [NUM_TAGS-1:0] is_pre = '0;
    automatic int unsigned n_hit = 0;
    automatic int unsigned n_four = 0;
    automatic int unsigned n_both = 0;
    void'($urandom(SEED));
    rst_n     = 1'b0;
    ins_valid = 1'b0;
    del_valid = 1'b0;
    ins_pre   = 1'b0;
    ins_two   = 1'b0;
    ins_pe    = 1'b0;
    ins_tag   = '0;
    ins_block = '0;
    del_tag   = '0;
    lk_block  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      automatic bit [NUM_TAGS-1:0] after_del;
      automatic bit                class_busy;
      @(negedge clk);
      // Bookkeeping of the last rising edge.
      if (!rst_n) begin
        in_flight = '0;
      end else begin
        if (del_valid) in_flight[del_tag] = 1'b0;
        if (ins_valid) begin
          in_flight[ins_tag[0]] = 1'b1;
          is_pre[ins_tag[0]]    = ins_pre;
          if (ins_two) begin
            in_flight[ins_tag[1]] = 1'b1;
            is_pre[ins_tag[1]]    = ins_pre;
          end
        end
      end
      n_hit += 32'(lk_hit != '0);
      n_four += 32'($countones(in_flight) == 4);
      // A done for a tag in flight.
      del_valid = (in_flight != '0) && ($urandom_range(99) < 30);
      if (del_valid) begin
        do del_tag = TAG_BITS'($urandom_range(NUM_TAGS - 1)); while (!in_flight[del_tag]);
      end
      after_del = in_flight;
      if (del_valid) after_del[del_tag] = 1'b0;
      // An insert into a free class.
      ins_pre    = ($urandom_range(1) == 1);
      class_busy = ((after_del & (ins_pre ? is_pre : ~is_pre)) != '0);
      ins_valid  = !class_busy && ($urandom_range(99) < 40);
      ins_two    = ($urandom_range(1) == 1);
      ins_pe     = !ins_pre && ($urandom_range(1) == 1);
      ins_tag[0] = free_tag(in_flight);
      ins_tag[1] = free_tag(in_flight | (NUM_TAGS'(1) << ins_tag[0]));
      ins_block  = {pick_block(), pick_block()};
      lk_block   = {pick_block(), pick_block()};
      n_both += 32'(ins_valid && del_valid);
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: lookup hits %0d cycles with four in flight %0d insert beside a done %0d",
             n_hit, n_four, n_both);
    if (n_hit < MIN_EVENTS || n_four < MIN_EVENTS || n_both < MIN_EVENTS) begin
      $fatal(1, "tb_idn_sched_cam: stimulus did not reach hits, four in flight, insert and done");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
