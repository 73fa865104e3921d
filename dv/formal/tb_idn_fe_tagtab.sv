// tb_idn_fe_tagtab: Verilator bench that runs the properties of idn_fe_tagtab_props as
// concurrent SVA under random legal stimulus, in the boot configuration's 16 tags:
// acceptance of tags not in flight, events from every source (held until taken) mostly
// for tags in flight, random room per event kind, release of the update stage's tag now
// and then (never the tag accepted in the same cycle), AXI errors, aborts of any tag, held
// aborts applied to a descriptor of their tag now and then, one reset under traffic. The
// bench keeps its own set of the tags in flight and reads the pending aborts to choose
// legal stimulus. Fixed seed (SEED), fixed cycle count (CYCLES). A failed assertion stops
// the run with an error; at the end the bench requires releases, aborts that miss and
// hit, held aborts applied, and every tag in flight at once, and prints "TEST PASSED".
module tb_idn_fe_tagtab #(
    parameter int unsigned NUM_TAGS = 16,
    parameter int unsigned SEED     = 1,
    parameter int unsigned CYCLES   = 20000
);

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned NSRC = idn_fe_pkg::NUM_SRC;
  localparam int unsigned NKIND = idn_fe_pkg::NUM_EVT_KINDS;
  localparam int unsigned DATA_W = 2;
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam int unsigned MIN_EVENTS = 50;

  logic                            clk;
  logic                            rst_n;
  logic [    NSRC-1:0]             src_valid;
  logic [    NSRC-1:0]             src_ready;
  logic [    NSRC-1:0][       2:0] src_kind;
  logic [    NSRC-1:0][ TAG_W-1:0] src_tag;
  logic [    NSRC-1:0][DATA_W-1:0] src_data;
  logic [   NKIND-1:0]             room;
  logic                            accept;
  logic [   TAG_W-1:0]             accept_tag;
  logic [  DATA_W-1:0]             accept_static;
  logic                            abort;
  logic [   TAG_W-1:0]             abort_tag;
  logic                            abort_apply;
  logic [NUM_TAGS-1:0]             abort_pend;
  logic                            upd_valid;
  logic [   TAG_W-1:0]             upd_tag;
  logic [  DATA_W-1:0]             upd_prog;
  logic                            upd_release;
  logic                            upd_axi_err;
  logic                            abort_miss;
  logic [   TAG_W-1:0]             watch;

  idn_fe_tagtab_props #(
      .NUM_TAGS(NUM_TAGS)
  ) u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .src_valid_i    (src_valid),
      .src_ready_o    (src_ready),
      .src_kind_i     (src_kind),
      .src_tag_i      (src_tag),
      .src_data_i     (src_data),
      .room_i         (room),
      .accept_i       (accept),
      .accept_tag_i   (accept_tag),
      .accept_static_i(accept_static),
      .abort_i        (abort),
      .abort_tag_i    (abort_tag),
      .abort_apply_i  (abort_apply),
      .upd_valid_o    (upd_valid),
      .upd_tag_o      (upd_tag),
      .upd_prog_i     (upd_prog),
      .upd_release_i  (upd_release),
      .upd_axi_err_i  (upd_axi_err),
      .busy_o         (),
      .stop_o         (),
      .abort_pend_o   (abort_pend),
      .abort_miss_o   (abort_miss),
      .watch_i        (watch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Handshakes and abort answers as seen at the rising edge.
  logic [ NSRC-1:0] taken;
  logic             abort_missed;
  logic             abort_hit;
  logic             released;
  logic             released_lost;
  logic             applied;
  logic [TAG_W-1:0] released_tag;

  always @(posedge clk) begin
    taken         <= src_valid & src_ready;
    released      <= upd_release;
    released_tag  <= upd_tag;
    // A release of a lost record (both progress copies uncorrectable, as a row never written
    // reads in this bench) keeps its tag busy and held until reset.
    released_lost <= upd_valid && u_props.upd_lost;
    abort_missed  <= abort && abort_miss;
    abort_hit     <= abort && !abort_miss;
    applied       <= abort_apply;
  end

  initial begin
    automatic logic        [NUM_TAGS-1:0] in_flight = '0;
    automatic logic        [NUM_TAGS-1:0] held = '0;
    automatic int unsigned                accept_pct = 30;
    automatic int unsigned                release_pct = 30;
    automatic int unsigned                room_pct = 80;
    automatic int unsigned                n_release = 0;
    automatic int unsigned                n_miss = 0;
    automatic int unsigned                n_hit = 0;
    automatic int unsigned                n_full = 0;
    automatic int unsigned                n_apply = 0;
    void'($urandom(SEED));
    rst_n         = 1'b0;
    src_valid     = '0;
    src_kind      = '0;
    src_tag       = '0;
    src_data      = '0;
    room          = '1;
    accept        = 1'b0;
    accept_tag    = '0;
    accept_static = '0;
    abort         = 1'b0;
    abort_tag     = '0;
    abort_apply   = 1'b0;
    upd_prog      = '0;
    upd_release   = 1'b0;
    upd_axi_err   = 1'b0;
    watch         = TAG_W'($urandom_range(NUM_TAGS - 1));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      // Bookkeeping of the last rising edge.
      if (!rst_n) begin
        in_flight = '0;
        held      = '0;
        src_valid = '0;
      end else begin
        if (accept) begin
          in_flight[accept_tag] = 1'b1;
        end
        if (released_lost) begin
          held[released_tag] = 1'b1;
        end else if (released) begin
          in_flight[released_tag] = 1'b0;
          n_release++;
        end
        n_miss += 32'(abort_missed);
        n_hit += 32'(abort_hit);
        n_apply += 32'(applied);
        // Taken events leave the sources; the others stay as they are.
        src_valid = src_valid & ~taken;
      end
      n_full += 32'(&in_flight);
      if (cyc % PHASE_CYCLES == 0) begin
        accept_pct  = $urandom_range(5, 90);
        release_pct = $urandom_range(1, 60);
        room_pct    = $urandom_range(30, 100);
      end
      for (int unsigned s = 0; s < NSRC; s++) begin
        if (!src_valid[s] && ($urandom_range(99) < 50)) begin
          src_valid[s] = 1'b1;
          src_kind[s]  = 3'($urandom_range(5));
          src_tag[s]   = TAG_W'($urandom_range(NUM_TAGS - 1));
          src_data[s]  = DATA_W'($urandom);
        end
      end
      for (int unsigned k = 0; k < NKIND; k++) begin
        room[k] = ($urandom_range(99) < room_pct);
      end
      // A descriptor of a free tag: accepted, or, with an abort pending for its tag,
      // completed aborted (the pending abort applied) in about half of the cases.
      accept = 1'b0;
      abort_apply = 1'b0;
      if ($urandom_range(99) < accept_pct) begin
        accept_tag = TAG_W'($urandom_range(NUM_TAGS - 1));
        accept = !in_flight[accept_tag] && !abort_pend[accept_tag];
        abort_apply = abort_pend[accept_tag] && ($urandom_range(99) < 50);
      end
      accept_static = DATA_W'($urandom);
      abort = ($urandom_range(99) < 10);
      abort_tag = TAG_W'($urandom_range(NUM_TAGS - 1));
      upd_prog = DATA_W'($urandom);
      upd_axi_err = ($urandom_range(99) < 5);
      upd_release = upd_valid && in_flight[upd_tag] && !held[upd_tag] &&
                    !(accept && (accept_tag == upd_tag)) && ($urandom_range(99) < release_pct);
      rst_n = (cyc != RESET_CYCLE);
    end
    $display("figure: releases %0d aborts missed %0d hit %0d applied %0d cycles all busy %0d",
             n_release, n_miss, n_hit, n_apply, n_full);
    if (n_release < MIN_EVENTS || n_miss < MIN_EVENTS || n_hit < MIN_EVENTS ||
        n_apply < MIN_EVENTS || n_full < MIN_EVENTS) begin
      $fatal(1, "tb_idn_fe_tagtab: stimulus did not reach releases, aborts and full tags");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
