// idn_tb_top: the top-level bench of Idaho-NFC for the configuration of idn_dv_cfg_pkg.
// Core clock 2.5 ns, host clock 2.0 ns. The design under test is the shipped flat top of the
// configuration (idn_top_boot or idn_top_datacenter), so its port mapping is simulated: the
// bench unpacks the flat AXI4, APB4 and PHY ports into the struct interfaces the environment
// drives and the checkers are bound to, channel c in slice c. Power-up: both resets start
// high and fall at 1 ps, before the first clock edge, so every asynchronous reset (the reset
// synchronizers first) sees a falling edge whatever the random start values are. Builds the
// environment, runs the test named by +TEST=<name> under the cycle watchdog, prints the
// summary and ends with $finish (pass) or $fatal (any error).
`include "idn_top_ports.svh"

module idn_tb_top;
  import idn_dv_cfg_pkg::*;
  import idn_dv_pkg::*;

  localparam time CORE_HALF = 1250ps;
  localparam time HOST_HALF = 1000ps;
  localparam time RESET_EDGE = 1ps;
  localparam int unsigned ID_W = CFG.axi_id_bits;
  localparam int unsigned ADDR_W = CFG.axi_addr_bits;
  localparam int unsigned DATA_W = CFG.axi_data_bits;
  localparam int unsigned REG_ADDR_W = idn_cfg_pkg::REG_ADDR_BITS;
  localparam int unsigned BEAT_BITS = BEATS * 8;

  logic clk;
  logic hclk;

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF) clk = ~clk;
  end

  initial begin
    hclk = 1'b0;
    #(333ps);
    forever #(HOST_HALF) hclk = ~hclk;
  end

  idn_clkrst_if cr_if (
      .clk (clk),
      .hclk(hclk)
  );

  // Either of the block's resets resets both of its clock domains (faults and recovery
  // chapter, "Reset under traffic"), its ports included: the interfaces, their checkers
  // and the AXI and PHY models (the system's interconnect and PHY) are reset with the
  // block by either reset. An APB transfer that a reset cuts ends unchecked.
  idn_axi_if axi_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n & cr_if.rst_n)
  );

  idn_apb_if apb_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n & cr_if.rst_n)
  );

  idn_irq_if irq_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n & cr_if.rst_n)
  );

  idn_phy_if phy_if[NUM_CH] (
      .clk  (clk),
      .rst_n(cr_if.rst_n & cr_if.hrst_n)
  );

  virtual idn_phy_if                          phy_vifs        [NUM_CH];
  bit                                         test_done;

  // Flat ports of the design, named as its ports (connected by IDN_TOP_FLAT_CONNECT).
  logic                                       clk_i;
  logic                                       rst_ni;
  logic                                       hclk_i;
  logic                                       hrst_ni;
  // AXI4 master: write address, write data, write response.
  logic              [              ID_W-1:0] m_axi_awid;
  logic              [            ADDR_W-1:0] m_axi_awaddr;
  logic              [                   7:0] m_axi_awlen;
  logic              [                   2:0] m_axi_awsize;
  logic              [                   1:0] m_axi_awburst;
  logic              [                   3:0] m_axi_awcache;
  logic              [                   2:0] m_axi_awprot;
  logic                                       m_axi_awvalid;
  logic                                       m_axi_awready;
  logic              [            DATA_W-1:0] m_axi_wdata;
  logic              [          DATA_W/8-1:0] m_axi_wstrb;
  logic                                       m_axi_wlast;
  logic                                       m_axi_wvalid;
  logic                                       m_axi_wready;
  logic              [              ID_W-1:0] m_axi_bid;
  logic              [                   1:0] m_axi_bresp;
  logic                                       m_axi_bvalid;
  logic                                       m_axi_bready;
  // AXI4 master: read address, read data.
  logic              [              ID_W-1:0] m_axi_arid;
  logic              [            ADDR_W-1:0] m_axi_araddr;
  logic              [                   7:0] m_axi_arlen;
  logic              [                   2:0] m_axi_arsize;
  logic              [                   1:0] m_axi_arburst;
  logic              [                   3:0] m_axi_arcache;
  logic              [                   2:0] m_axi_arprot;
  logic                                       m_axi_arvalid;
  logic                                       m_axi_arready;
  logic              [              ID_W-1:0] m_axi_rid;
  logic              [            DATA_W-1:0] m_axi_rdata;
  logic              [                   1:0] m_axi_rresp;
  logic                                       m_axi_rlast;
  logic                                       m_axi_rvalid;
  logic                                       m_axi_rready;
  // APB4 slave.
  logic              [        REG_ADDR_W-1:0] s_apb_paddr;
  logic              [                   2:0] s_apb_pprot;
  logic                                       s_apb_psel;
  logic                                       s_apb_penable;
  logic                                       s_apb_pwrite;
  logic              [                  31:0] s_apb_pwdata;
  logic              [                   3:0] s_apb_pstrb;
  logic              [                  31:0] s_apb_prdata;
  logic                                       s_apb_pready;
  logic                                       s_apb_pslverr;
  // Interrupts.
  logic                                       irq_cpl_o;
  logic                                       irq_err_o;
  // PHY interfaces, channel c in slice c.
  logic              [            NUM_CH-1:0] phy_tx_valid_o;
  logic              [            NUM_CH-1:0] phy_tx_credit_i;
  logic              [NUM_CH*DIES_PER_CH-1:0] phy_ce_n_o;
  logic              [            NUM_CH-1:0] phy_cle_o;
  logic              [            NUM_CH-1:0] phy_ale_o;
  logic              [      NUM_CH*BEATS-1:0] phy_we_o;
  logic              [      NUM_CH*BEATS-1:0] phy_re_o;
  logic              [  NUM_CH*BEAT_BITS-1:0] phy_dq_o;
  logic              [            NUM_CH-1:0] phy_dq_oe_o;
  logic              [            NUM_CH-1:0] phy_dqs_gate_o;
  logic              [      NUM_CH*BEATS-1:0] phy_rx_valid_i;
  logic              [  NUM_CH*BEAT_BITS-1:0] phy_rx_dq_i;
  logic              [NUM_CH*DIES_PER_CH-1:0] phy_rb_n_i;

  assign clk_i               = clk;
  assign rst_ni              = cr_if.rst_n;
  assign hclk_i              = hclk;
  assign hrst_ni             = cr_if.hrst_n;

  // AXI4: flat master ports to and from the environment's structs.
  assign axi_if.req.aw.id    = m_axi_awid;
  assign axi_if.req.aw.addr  = m_axi_awaddr;
  assign axi_if.req.aw.len   = m_axi_awlen;
  assign axi_if.req.aw.size  = m_axi_awsize;
  assign axi_if.req.aw.burst = m_axi_awburst;
  assign axi_if.req.aw.cache = m_axi_awcache;
  assign axi_if.req.aw.prot  = m_axi_awprot;
  assign axi_if.req.aw_valid = m_axi_awvalid;
  assign axi_if.req.w.data   = m_axi_wdata;
  assign axi_if.req.w.strb   = m_axi_wstrb;
  assign axi_if.req.w.last   = m_axi_wlast;
  assign axi_if.req.w_valid  = m_axi_wvalid;
  assign axi_if.req.b_ready  = m_axi_bready;
  assign axi_if.req.ar.id    = m_axi_arid;
  assign axi_if.req.ar.addr  = m_axi_araddr;
  assign axi_if.req.ar.len   = m_axi_arlen;
  assign axi_if.req.ar.size  = m_axi_arsize;
  assign axi_if.req.ar.burst = m_axi_arburst;
  assign axi_if.req.ar.cache = m_axi_arcache;
  assign axi_if.req.ar.prot  = m_axi_arprot;
  assign axi_if.req.ar_valid = m_axi_arvalid;
  assign axi_if.req.r_ready  = m_axi_rready;
  assign m_axi_awready       = axi_if.rsp.aw_ready;
  assign m_axi_wready        = axi_if.rsp.w_ready;
  assign m_axi_bid           = axi_if.rsp.b.id;
  assign m_axi_bresp         = axi_if.rsp.b.resp;
  assign m_axi_bvalid        = axi_if.rsp.b_valid;
  assign m_axi_arready       = axi_if.rsp.ar_ready;
  assign m_axi_rid           = axi_if.rsp.r.id;
  assign m_axi_rdata         = axi_if.rsp.r.data;
  assign m_axi_rresp         = axi_if.rsp.r.resp;
  assign m_axi_rlast         = axi_if.rsp.r.last;
  assign m_axi_rvalid        = axi_if.rsp.r_valid;

  // APB4: the environment's request struct to the flat slave ports and back.
  assign s_apb_paddr         = apb_if.req.paddr;
  assign s_apb_pprot         = apb_if.req.pprot;
  assign s_apb_psel          = apb_if.req.psel;
  assign s_apb_penable       = apb_if.req.penable;
  assign s_apb_pwrite        = apb_if.req.pwrite;
  assign s_apb_pwdata        = apb_if.req.pwdata;
  assign s_apb_pstrb         = apb_if.req.pstrb;
  assign apb_if.rsp.prdata   = s_apb_prdata;
  assign apb_if.rsp.pready   = s_apb_pready;
  assign apb_if.rsp.pslverr  = s_apb_pslverr;

  assign irq_if.irq_cpl      = irq_cpl_o;
  assign irq_if.irq_err      = irq_err_o;

  // PHY: slice c of every flat PHY port is channel c.
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_ch
    assign phy_if[c].tx_valid                     = phy_tx_valid_o[c];
    assign phy_if[c].tx.ce_n                      = phy_ce_n_o[c*DIES_PER_CH+:DIES_PER_CH];
    assign phy_if[c].tx.cle                       = phy_cle_o[c];
    assign phy_if[c].tx.ale                       = phy_ale_o[c];
    assign phy_if[c].tx.we                        = phy_we_o[c*BEATS+:BEATS];
    assign phy_if[c].tx.re                        = phy_re_o[c*BEATS+:BEATS];
    assign phy_if[c].tx.dq                        = phy_dq_o[c*BEAT_BITS+:BEAT_BITS];
    assign phy_if[c].tx.dq_oe                     = phy_dq_oe_o[c];
    assign phy_if[c].tx.dqs_gate                  = phy_dqs_gate_o[c];
    assign phy_tx_credit_i[c]                     = phy_if[c].credit;
    assign phy_rx_valid_i[c*BEATS+:BEATS]         = phy_if[c].rx.valid;
    assign phy_rx_dq_i[c*BEAT_BITS+:BEAT_BITS]    = phy_if[c].rx.dq;
    assign phy_rb_n_i[c*DIES_PER_CH+:DIES_PER_CH] = phy_if[c].rb_n;
    initial phy_vifs[c] = phy_if[c];
  end

  if (CFG_NAME == "boot") begin : gen_boot
    idn_top_boot u_dut (
        // verilog_format: off
        `IDN_TOP_FLAT_CONNECT
        // verilog_format: on
    );
  end else begin : gen_datacenter
    idn_top_datacenter u_dut (
        // verilog_format: off
        `IDN_TOP_FLAT_CONNECT
        // verilog_format: on
    );
  end

`ifdef IDN_DV_TRACE
  // Traced builds (make TRACE=1): every signal of the bench to the FST file named by
  // +IDN_TRACE_FILE=<path> (idn_tb_top.fst without it), from time 0.
  initial begin : trace
    automatic string path = "idn_tb_top.fst";
    void'($value$plusargs("IDN_TRACE_FILE=%s", path));
    $dumpfile(path);
    $dumpvars(0, idn_tb_top);
  end
`endif

  // Power-up: a falling edge on both resets before any clock edge (see the header); the
  // environment then holds them low and releases each at a falling edge of its clock.
  initial begin : power_up
    cr_if.rst_n  = 1'b1;
    cr_if.hrst_n = 1'b1;
    #(RESET_EDGE);
    cr_if.rst_n  = 1'b0;
    cr_if.hrst_n = 1'b0;
  end

  initial begin : run_test
    automatic idn_env       env;
    automatic idn_test_base test;
    automatic string        name = "smoke";
    #(10ps);
    void'($value$plusargs("TEST=%s", name));
    env  = new(cr_if, axi_if, apb_if, irq_if, phy_vifs);
    test = idn_test_factory::create(name, env);
    if (test == null) begin
      $display("ERROR: unknown test %s", name);
      $fatal(1, "TEST FAILED: %s", name);
    end
    $display("INFO: test %s, configuration %s", name, CFG_NAME);
    fork
      begin
        test.run();
        test_done = 1;
      end
      begin
        while (!env.watchdog_fired) @(negedge clk);
      end
    join_any
    env.report();
    if (idn_dv_log::errors != 0 || !test_done) begin
      $display("TEST FAILED: %s (%0d errors, cycle %0d)", name, idn_dv_log::errors, env.cycle);
      $fatal(1, "TEST FAILED: %s", name);
    end
    $display("TEST PASSED: %s (cycle %0d)", name, env.cycle);
    $finish;
  end
endmodule
