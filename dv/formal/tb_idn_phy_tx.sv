// tb_idn_phy_tx: Verilator bench that runs the properties of idn_phy_tx_props as concurrent
// SVA under random legal stimulus in the boot configuration: operations of every kind
// (held until taken; data lengths within a slot), buffer responses one per read request
// after a random delay, random receive-side handshakes, status bytes and event
// acknowledges, and a PHY transmit FIFO that returns the credit of an entry it holds after
// a random delay, in phases that let the FIFO fill and drain, with random PHY-cycle
// timing registers per phase and one reset under traffic. Stops and flushes come as the
// guard's do: a time-out stop held for a while, and flushes (stop and flush held) in which
// the PHY sometimes keeps its credits, so that the bench resynchronizes them; the PHY
// then drops what it held. The design's own assertions run too. Fixed seed (SEED), fixed
// cycle count (CYCLES). A failed assertion stops the run with an error; at the end the
// bench requires cycles with every credit spent, entries written beside a credit return,
// flushes and resyncs with entries held, and prints "TEST PASSED".
module tb_idn_phy_tx #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 40000
);
  import idn_phy_tx_props_pkg::*;

  localparam int unsigned CREDITS = CFG.phy_tx_credits;
  localparam int unsigned DIES = CFG.dies_per_channel;
  localparam int unsigned SLOT_BYTES = idn_cfg_pkg::slot_bytes(CFG);
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned PHASE_CYCLES = 128;
  localparam int unsigned MIN_EVENTS = 50;
  localparam int unsigned RSP_DEPTH = 64;
  localparam int unsigned MIN_FLUSHES = 10;
  // Cycles of a flush after which the bench resynchronizes credits still held.
  localparam int unsigned RESYNC_AFTER = 12;

  logic                         clk;
  logic                         rst_n;
  idn_enc_pkg::idn_regs_t       regs;
  logic                         stop;
  logic                         flush;
  logic                         credit_resync;
  logic                         credits_full;
  logic                         op_valid;
  logic                         op_ready;
  phy_op_t                      op;
  logic                         rx_dout_space;
  logic                         rx_port_idle;
  logic                         rx_reserve_ok;
  logic                         status_valid;
  logic                   [7:0] status_byte;
  logic                         evt_valid;
  logic                         evt_ack;
  logic                         buf_req_valid;
  logic                         buf_req_ready;
  buf_req_t                     buf_req;
  logic                         buf_rsp_valid;
  buf_rsp_t                     buf_rsp;
  logic                         phy_tx_valid;
  logic                         phy_tx_credit;

  idn_phy_tx_props u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .regs_i           (regs),
      .stop_i           (stop),
      .flush_i          (flush),
      .credit_resync_i  (credit_resync),
      .credits_full_o   (credits_full),
      .strobe_bytes_o   (),
      .op_die_o         (),
      .op_tag_o         (),
      .buf_idle_o       (),
      .op_valid_i       (op_valid),
      .op_ready_o       (op_ready),
      .op_i             (op),
      .rx_start_dout_o  (),
      .rx_start_status_o(),
      .rx_op_o          (),
      .rx_dout_space_i  (rx_dout_space),
      .rx_port_idle_i   (rx_port_idle),
      .rx_reserve_o     (),
      .rx_reserve_ok_i  (rx_reserve_ok),
      .status_valid_i   (status_valid),
      .status_byte_i    (status_byte),
      .evt_valid_o      (evt_valid),
      .evt_ack_i        (evt_ack),
      .evt_o            (),
      .din_active_o     (),
      .buf_req_valid_o  (buf_req_valid),
      .buf_req_ready_i  (buf_req_ready),
      .buf_req_o        (buf_req),
      .buf_rsp_valid_i  (buf_rsp_valid),
      .buf_rsp_i        (buf_rsp),
      .phy_tx_valid_o   (phy_tx_valid),
      .phy_tx_o         (),
      .phy_tx_credit_i  (phy_tx_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Handshakes as seen at the rising edge.
  logic op_taken;
  logic req_taken;
  logic entry_written;
  logic credit_given;
  logic resynced;

  always @(posedge clk) begin
    op_taken      <= op_valid && op_ready;
    req_taken     <= buf_req_valid && buf_req_ready && !buf_req.we;
    entry_written <= phy_tx_valid;
    credit_given  <= phy_tx_credit;
    resynced      <= credit_resync;
  end

  function automatic phy_op_t random_op();
    phy_op_t o;
    o             = '0;
    o.kind        = idn_enc_pkg::phy_op_e'($urandom_range(7));
    o.die         = $bits(o.die)'($urandom_range(DIES - 1));
    o.byte_val    = 8'($urandom);
    o.len         = 16'($urandom_range(1, SLOT_BYTES));
    o.wait_cycles = 16'($urandom_range(1, 6));
    o.slot        = $bits(o.slot)'($urandom);
    o.scramble    = 1'($urandom);
    o.seed        = 16'($urandom);
    o.feat_data   = $urandom;
    return o;
  endfunction

  initial begin
    automatic int unsigned rsp_delay        [$];
    automatic int unsigned held = 0;
    automatic int unsigned credit_pct = 50;
    automatic int unsigned n_full = 0;
    automatic int unsigned n_both = 0;
    automatic int unsigned n_ops = 0;
    automatic int unsigned n_flush = 0;
    automatic int unsigned n_resync = 0;
    automatic int unsigned stop_left = 0;
    automatic int unsigned flush_left = 0;
    automatic int unsigned flush_age = 0;
    automatic bit          phy_keeps = 1'b0;
    void'($urandom(SEED));
    rst_n            = 1'b0;
    regs             = '0;
    regs.t_wc        = 16'd1;
    regs.scramble_en = 1'b1;
    stop             = 1'b0;
    flush            = 1'b0;
    credit_resync    = 1'b0;
    op_valid         = 1'b0;
    op               = '0;
    rx_dout_space    = 1'b1;
    rx_port_idle     = 1'b1;
    rx_reserve_ok    = 1'b1;
    status_valid     = 1'b0;
    status_byte      = '0;
    evt_ack          = 1'b0;
    buf_req_ready    = 1'b0;
    buf_rsp_valid    = 1'b0;
    buf_rsp          = '0;
    phy_tx_credit    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      // Bookkeeping of the last rising edge.
      if (!rst_n) begin
        held       = 0;
        op_valid   = 1'b0;
        stop_left  = 0;
        flush_left = 0;
        rsp_delay.delete();
      end else begin
        // A resync makes the PHY drop what it holds, the entry of that cycle included.
        held = resynced ? 0 : held + 32'(entry_written) - 32'(credit_given);
        n_full += 32'(held + 32'(phy_tx_valid) == CREDITS);
        n_both += 32'(entry_written && credit_given);
        if (op_taken) begin
          op_valid = 1'b0;
          n_ops++;
        end
        if (req_taken) begin
          rsp_delay.push_back($urandom_range(0, 3));
        end
        if (buf_rsp_valid) begin
          void'(rsp_delay.pop_front());
        end
      end
      if (cyc % PHASE_CYCLES == 0) begin
        credit_pct       = $urandom_range(5, 95);
        regs.t_wc        = 16'($urandom_range(0, 3));
        regs.t_cs        = 16'($urandom_range(0, 2));
        regs.t_ch        = 16'($urandom_range(0, 2));
        regs.t_cals      = 16'($urandom_range(0, 2));
        regs.t_calh      = 16'($urandom_range(0, 2));
        regs.t_rpre      = 16'($urandom_range(0, 2));
        regs.t_rpst      = 16'($urandom_range(0, 2));
        regs.t_wpre      = 16'($urandom_range(0, 2));
        regs.t_wpst      = 16'($urandom_range(0, 2));
        regs.scramble_en = 1'($urandom);
      end
      // Guard: a time-out stop now and then; a flush (stop and flush held), in which the
      // PHY keeps its credits half the time and the credits are then resynchronized.
      credit_resync = 1'b0;
      if (flush_left != 0) begin
        flush_left--;
        flush_age++;
        if (phy_keeps && flush_age == RESYNC_AFTER && !credits_full) begin
          credit_resync = 1'b1;
          n_resync += 32'(held != 0 || entry_written);
        end
      end else if (stop_left != 0) begin
        stop_left--;
        if (stop_left == 0 || $urandom_range(99) < 5) begin
          stop_left  = 0;
          flush_left = $urandom_range(RESYNC_AFTER + 2, 3 * RESYNC_AFTER);
          flush_age  = 0;
          phy_keeps  = 1'($urandom);
          n_flush++;
        end
      end else if ($urandom_range(999) < 3) begin
        stop_left = $urandom_range(1, 20);
      end
      flush = (flush_left != 0);
      stop  = flush || (stop_left != 0);
      if (!op_valid && ($urandom_range(99) < 30)) begin
        op_valid = 1'b1;
        op = random_op();
      end
      // Buffer responses, in request order, each after its delay.
      foreach (rsp_delay[i]) begin
        if (rsp_delay[i] != 0) begin
          rsp_delay[i]--;
        end
      end
      buf_rsp_valid = (rsp_delay.size() != 0) && (rsp_delay[0] == 0);
      buf_rsp.rdata = {($bits(buf_rsp.rdata) / 32) {$urandom}};
      buf_req_ready = ($urandom_range(99) < 70) && (rsp_delay.size() < RSP_DEPTH);
      rx_dout_space = ($urandom_range(99) < 80);
      rx_port_idle  = ($urandom_range(99) < 80);
      rx_reserve_ok = ($urandom_range(99) < 80);
      status_valid  = ($urandom_range(99) < 20);
      status_byte   = 8'($urandom);
      evt_ack       = ($urandom_range(99) < 60);
      // The PHY returns the credit of an entry it holds.
      phy_tx_credit = (held != 0) && !(flush && phy_keeps) && ($urandom_range(99) < credit_pct);
      rst_n         = (cyc != RESET_CYCLE);
    end
    $display("figure: operations %0d cycles with every credit spent %0d", n_ops, n_full,
             " entries beside a return %0d flushes %0d resyncs with entries held %0d", n_both,
             n_flush, n_resync);
    if (n_full < MIN_EVENTS || n_both < MIN_EVENTS || n_ops < MIN_EVENTS) begin
      $fatal(1, "tb_idn_phy_tx: stimulus did not spend every credit or return one beside an entry");
    end
    if (n_flush < MIN_FLUSHES || n_resync < MIN_FLUSHES) begin
      $fatal(1, "tb_idn_phy_tx: stimulus did not flush or resync with entries held often enough");
    end
    $display("TEST PASSED");
    $finish;
  end

  logic unused_tb;
  assign unused_tb = ^{evt_valid, buf_req};

endmodule
