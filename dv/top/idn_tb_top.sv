// idn_tb_top: the top-level bench of Idaho-NFC for the configuration of idn_dv_cfg_pkg.
// Core clock 2.5 ns, host clock 2.0 ns; instantiates idn_top with the struct types of
// IDN_TYPEDEF_ALL(CFG), the interfaces the environment drives and the bound checkers,
// builds the environment, runs the test named by +TEST=<name> under the cycle watchdog,
// prints the summary and ends with $finish (pass) or $fatal (any error).
module idn_tb_top;
  import idn_dv_cfg_pkg::*;
  import idn_dv_pkg::*;

  localparam time CORE_HALF = 1250ps;
  localparam time HOST_HALF = 1000ps;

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

  idn_axi_if axi_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n)
  );

  idn_apb_if apb_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n)
  );

  idn_irq_if irq_if (
      .clk  (hclk),
      .rst_n(cr_if.hrst_n)
  );

  idn_phy_if phy_if[NUM_CH] (
      .clk  (clk),
      .rst_n(cr_if.rst_n)
  );

  logic              [     NUM_CH-1:0] phy_tx_valid;
  phy_tx_t                             phy_tx        [NUM_CH];
  logic              [     NUM_CH-1:0] phy_tx_credit;
  phy_rx_t                             phy_rx        [NUM_CH];
  logic              [DIES_PER_CH-1:0] phy_rb_n      [NUM_CH];
  virtual idn_phy_if                   phy_vifs      [NUM_CH];
  bit                                  test_done;

  for (genvar c = 0; c < NUM_CH; c++) begin : gen_ch
    assign phy_if[c].tx_valid = phy_tx_valid[c];
    assign phy_if[c].tx       = phy_tx[c];
    assign phy_tx_credit[c]   = phy_if[c].credit;
    assign phy_rx[c]          = phy_if[c].rx;
    assign phy_rb_n[c]        = phy_if[c].rb_n;
    initial phy_vifs[c] = phy_if[c];
  end

  idn_top #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .phy_tx_t (phy_tx_t),
      .phy_rx_t (phy_rx_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (cr_if.rst_n),
      .hclk_i         (hclk),
      .hrst_ni        (cr_if.hrst_n),
      .axi_req_o      (axi_if.req),
      .axi_rsp_i      (axi_if.rsp),
      .apb_req_i      (apb_if.req),
      .apb_rsp_o      (apb_if.rsp),
      .irq_cpl_o      (irq_if.irq_cpl),
      .irq_err_o      (irq_if.irq_err),
      .phy_tx_valid_o (phy_tx_valid),
      .phy_tx_o       (phy_tx),
      .phy_tx_credit_i(phy_tx_credit),
      .phy_rx_i       (phy_rx),
      .phy_rb_n_i     (phy_rb_n)
  );

  initial begin : run_test
    automatic idn_env       env;
    automatic idn_test_base test;
    automatic string        name = "smoke";
    cr_if.rst_n  = 1'b0;
    cr_if.hrst_n = 1'b0;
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
