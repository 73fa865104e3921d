// tb_xor: top of the XOR unit bench. Clock, idn_xor in the configuration selected at build
// time (IDN_DV_BOOT: boot, otherwise datacenter) on xor_if, handshake assertions on the
// unit's outputs (a response and a buffer request held with a stable payload until taken),
// a cycle watchdog, and the test chosen by +TEST=<name> (stripes, rebuild, errors, reset).
// Seeds: +verilator+seed+N. Exit status: non-zero on any error, assertion or time-out.
module tb_xor;
  import idn_dv_cfg_pkg::*;
  import xor_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned MAX_CYCLES = 4_000_000;

  logic clk;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  xor_if xif (.clk(clk));

  initial xif.rst_n = 1'b0;

  idn_xor #(
      .CFG        (CFG),
      .xor_cmd_t  (xor_cmd_t),
      .xor_rsp_t  (xor_rsp_t),
      .buf_req_t  (buf_req_t),
      .buf_rsp_t  (buf_rsp_t),
      .codec_job_t(codec_job_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (xif.rst_n),
      .cmd_valid_i     (xif.cmd_valid),
      .cmd_ready_o     (xif.cmd_ready),
      .cmd_i           (xif.cmd),
      .rsp_valid_o     (xif.rsp_valid),
      .rsp_ready_i     (xif.rsp_ready),
      .rsp_o           (xif.rsp),
      .tap_valid_i     (xif.tap_valid),
      .tap_i           (xif.tap),
      .enc_valid_i     (xif.enc_valid),
      .enc_i           (xif.enc),
      .buf_req_valid_o (xif.breq_valid),
      .buf_req_ready_i (xif.breq_ready),
      .buf_req_o       (xif.breq),
      .buf_rsp_valid_i (xif.brsp_valid),
      .buf_rsp_i       (xif.brsp),
      .init_done_o     (xif.init_done),
      .stripe_open_o   (xif.stripe_open),
      .stripe_closing_o(xif.stripe_closing),
      .stripe_broken_o (xif.stripe_broken),
      .rebuild_busy_o  (xif.rebuild_busy),
      .parity_done_o   (xif.parity_done),
      .sector_rebuilt_o(xif.sector_rebuilt),
      .err_o           (xif.err)
  );

  // Handshake rules of the unit's outputs.
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!xif.rst_n)
      xif.rsp_valid && !xif.rsp_ready |=> xif.rsp_valid && $stable(
      xif.rsp
  ))
  else xor_log::error("rsp_valid_o dropped or rsp_o changed before rsp_ready_i");
  a_breq_held :
  assert property (@(posedge clk) disable iff (!xif.rst_n)
      xif.breq_valid && !xif.breq_ready |=> xif.breq_valid && $stable(
      xif.breq
  ))
  else xor_log::error("buf_req_valid_o dropped or buf_req_o changed before buf_req_ready_i");
  a_levels_known :
  assert property (@(posedge clk) disable iff (!xif.rst_n) !$isunknown(
      {
        xif.cmd_ready,
        xif.rsp_valid,
        xif.breq_valid,
        xif.init_done,
        xif.stripe_open,
        xif.stripe_closing,
        xif.stripe_broken,
        xif.rebuild_busy,
        xif.parity_done,
        xif.sector_rebuilt,
        xif.err
      }
  ))
  else xor_log::error("a control output of the unit is unknown");

  initial begin
    automatic string test = "stripes";
    automatic xor_env env = new(xif);
    automatic xor_test_base t;
    void'($value$plusargs("TEST=%s", test));
    case (test)
      "stripes": begin
        automatic xor_test_stripes x = new(env);
        t = x;
      end
      "rebuild": begin
        automatic xor_test_rebuild x = new(env);
        t = x;
      end
      "errors": begin
        automatic xor_test_errors x = new(env);
        t = x;
      end
      "reset": begin
        automatic xor_test_reset x = new(env);
        t = x;
      end
      default: begin
        $display("ERROR: unknown test %s", test);
        $fatal(1, "TEST FAILED: %s", test);
      end
    endcase
    $display("INFO: test %s, configuration %s, S %0d, XW %0d, DW %0d", test, CFG_NAME, NUM_STRIPES,
             XW, DW);
    fork
      t.run();
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        xor_log::error($sformatf("watchdog: %0d cycles", MAX_CYCLES));
      end
    join_any
    disable fork;
    if (xor_log::errors != 0) begin
      $display("TEST FAILED: %s (%0d errors)", test, xor_log::errors);
      $fatal(1, "TEST FAILED: %s", test);
    end
    $display("TEST PASSED: %s", test);
    $finish;
  end
endmodule
