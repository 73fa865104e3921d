// tb_codec: top of the codec testbench. Clock, reset, the idn_codec under test in the
// configuration selected at build time (CODEC_TB_BOOT), its ports on codec_if, protocol
// assertions on every handshake of the codec, a cycle watchdog, and the test chosen by
// +TEST=<name> (galois, t_switch, beyond_t, erased, stress, reset, latency, throughput).
// Receive-stream plumbing: a decode or raw job of a channel is first streamed into the
// codec's receive port from its slot (one group of dq_beats bytes per cycle, the codeword
// bytes of the job's t), and only then offered on the codec's job port, as the PHY adapter
// does; the edge of the last group's handshake is the sector's last codeword beat into the
// codec (the start of the decode latency). The stream carries the job's seq. A test that
// sets cif.rx_man[c] drives port c's stream itself (codec_rx_driver: streams ahead of
// jobs, stride tails, flushes, discards), and the port's jobs then pass without the gate.
// The flush request and its acknowledge are on cif.rx_flush and cif.rx_flush_ack.
// Exit status: non-zero on any mismatch, assertion, watchdog or missing vector file.
module tb_codec;

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;
  import codec_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;

  logic clk;
  int   assert_errors;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  codec_if cif (.clk_i(clk));

  // ---------------------------------------------------------------------------------------
  // Design under test. Lane buffer ports and the correction port come from one array.
  // ---------------------------------------------------------------------------------------
  logic     lane_req_valid[NUM_LANES];
  logic     lane_req_ready[NUM_LANES];
  buf_req_t lane_req      [NUM_LANES];
  logic     lane_rsp_valid[NUM_LANES];
  buf_rsp_t lane_rsp      [NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_port
    assign cif.buf_req_valid[l] = lane_req_valid[l];
    assign cif.buf_req[l]       = lane_req[l];
    assign lane_req_ready[l]    = cif.buf_req_ready[l];
    assign lane_rsp_valid[l]    = cif.buf_rsp_valid[l];
    assign lane_rsp[l]          = cif.buf_rsp[l];
  end

  // ---------------------------------------------------------------------------------------
  // Receive streams and the job gates of the decode ports.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned GROUP_BYTES = CFG.dq_beats;

  codec_env env_h;
  logic     dut_dec_valid[NUM_DEC_PORTS];
  logic     dut_dec_ready[NUM_DEC_PORTS];
  logic     strm_valid   [NUM_DEC_PORTS];
  logic     auto_valid   [NUM_DEC_PORTS];  // the streamer's own valid
  logic     strm_ready   [NUM_DEC_PORTS];
  rx_strm_t strm         [NUM_DEC_PORTS];
  logic     strm_flush   [NUM_DEC_PORTS];
  logic     flush_ack    [NUM_DEC_PORTS];
  logic     job_gate     [NUM_DEC_PORTS];
  logic     pair_err;

  initial env_h = null;

  for (genvar c = 0; c < NUM_DEC_PORTS; c++) begin : gen_strm
    int unsigned grp_q;
    int unsigned ngrp_q;
    int unsigned slot_q;

    assign strm_flush[c]        = cif.rx_flush[c];
    assign cif.rx_flush_ack[c]  = flush_ack[c];
    assign cif.rx_strm_ready[c] = strm_ready[c];
    assign strm_valid[c]        = cif.rx_man[c] ? cif.rx_man_valid[c] : auto_valid[c];
    assign dut_dec_valid[c]     = cif.dec_job_valid[c] && (job_gate[c] || cif.rx_man[c]);
    assign cif.dec_job_ready[c] = dut_dec_ready[c] && (job_gate[c] || cif.rx_man[c]);

    always_comb begin
      strm[c] = '0;
      if (cif.rx_man[c]) begin
        strm[c] = cif.rx_man_strm[c];
      end else if (auto_valid[c] && env_h != null) begin
        for (int unsigned k = 0; k < GROUP_BYTES; k++) begin
          strm[c].data[k] = env_h.mem.mem[slot_q][grp_q*GROUP_BYTES+k];
        end
        strm[c].first = (grp_q == 0);
        strm[c].last  = (grp_q == ngrp_q - 1);
        strm[c].dec   = (cif.dec_job[c].mode == CODEC_DEC);
        strm[c].t     = cif.dec_job[c].t;
        strm[c].seq   = cif.dec_job[c].seq;
      end
    end

    always @(posedge clk) begin
      if (!cif.rst_ni || cif.rx_man[c]) begin
        auto_valid[c] <= 1'b0;
        job_gate[c]   <= 1'b0;
        if (env_h != null) env_h.rx_mid[c] = 1'b0;
      end else if (job_gate[c]) begin
        if (dut_dec_valid[c] && dut_dec_ready[c]) begin
          job_gate[c] <= 1'b0;
        end
      end else if (auto_valid[c]) begin
        if (strm_ready[c]) begin
          env_h.rx_groups++;
          env_h.rx_mid[c] = (grp_q != ngrp_q - 1);
          if (grp_q == ngrp_q - 1) begin
            auto_valid[c] <= 1'b0;
            job_gate[c]   <= 1'b1;
            env_h.mem.last_lane_rsp_edge[slot_q] = cif.edge_no + 1;
            env_h.rx_streams_done++;
          end
          grp_q <= grp_q + 1;
        end
      end else if (cif.dec_job_valid[c] === 1'b1 && env_h != null) begin
        automatic int unsigned nbytes;
        nbytes = (cif.dec_job[c].mode == CODEC_DEC) ? codeword_bytes(CFG, int'(cif.dec_job[c].t)) :
            SECTOR_BYTES;
        auto_valid[c] <= 1'b1;
        grp_q         <= 0;
        ngrp_q        <= (nbytes + GROUP_BYTES - 1) / GROUP_BYTES;
        slot_q        <= int'(cif.dec_job[c].slot);
      end
    end
  end

  idn_codec #(
      .CFG        (CFG),
      .codec_job_t(codec_job_t),
      .codec_rsp_t(codec_rsp_t),
      .buf_req_t  (buf_req_t),
      .buf_rsp_t  (buf_rsp_t),
      .syn_t      (syn_t),
      .loc_t      (loc_t),
      .chien_out_t(chien_out_t),
      .rx_strm_t  (rx_strm_t)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (cif.rst_ni),
      .regs_i              (cif.regs),
      .dec_job_valid_i     (dut_dec_valid),
      .dec_job_ready_o     (dut_dec_ready),
      .dec_job_i           (cif.dec_job),
      .rx_strm_valid_i     (strm_valid),
      .rx_strm_ready_o     (strm_ready),
      .rx_strm_i           (strm),
      .rx_flush_i          (strm_flush),
      .rx_flush_ack_o      (flush_ack),
      .enc_job_valid_i     (cif.enc_job_valid),
      .enc_job_ready_o     (cif.enc_job_ready),
      .enc_job_i           (cif.enc_job),
      .rsp_valid_o         (cif.rsp_valid),
      .rsp_ready_i         (cif.rsp_ready),
      .rsp_o               (cif.rsp),
      .lane_buf_req_valid_o(lane_req_valid),
      .lane_buf_req_ready_i(lane_req_ready),
      .lane_buf_req_o      (lane_req),
      .lane_buf_rsp_valid_i(lane_rsp_valid),
      .lane_buf_rsp_i      (lane_rsp),
      .corr_buf_req_valid_o(cif.buf_req_valid[CORR_PORT]),
      .corr_buf_req_ready_i(cif.buf_req_ready[CORR_PORT]),
      .corr_buf_req_o      (cif.buf_req[CORR_PORT]),
      .corr_buf_rsp_valid_i(cif.buf_rsp_valid[CORR_PORT]),
      .corr_buf_rsp_i      (cif.buf_rsp[CORR_PORT]),
      .pair_err_o          (pair_err)
  );

  // ---------------------------------------------------------------------------------------
  // Test selection, reset, result.
  // ---------------------------------------------------------------------------------------
`ifdef IDN_DV_TRACE
  // Traced builds (make TRACE=1): every signal of the bench to the FST file named by
  // +IDN_TRACE_FILE=<path> (tb_codec.fst without it), from time 0.
  initial begin : trace
    automatic string path = "tb_codec.fst";
    void'($value$plusargs("IDN_TRACE_FILE=%s", path));
    $dumpfile(path);
    $dumpvars(0, tb_codec);
  end
`endif

  initial begin : main
    automatic codec_env  env;
    automatic codec_test test;
    automatic string     test_name;
    automatic int        errors;
    cif.rst_ni = 1'b0;
    cif.regs = '0;
    cif.regs.enable = 1'b1;
    foreach (cif.rx_man[c]) begin
      cif.rx_man[c]       = 1'b0;
      cif.rx_man_valid[c] = 1'b0;
      cif.rx_man_strm[c]  = '0;
      cif.rx_flush[c]     = 1'b0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "galois";
    env   = new(cif);
    env_h = env;
    unique case (test_name)
      "galois":         test = codec_test_galois::new(env);
      "t_switch":       test = codec_test_t_switch::new(env);
      "beyond_t":       test = codec_test_beyond_t::new(env);
      "erased":         test = codec_test_erased::new(env);
      "stress":         test = codec_test_stress::new(env);
      "reset":          test = codec_test_reset::new(env);
      "latency":        test = codec_test_latency::new(env);
      "throughput":     test = codec_test_throughput::new(env);
      "overlap":        test = codec_test_overlap::new(env);
      "failed_slot":    test = codec_test_failed_slot::new(env);
      "cluster":        test = codec_test_cluster::new(env);
      "galois_other_t": test = codec_test_galois_other_t::new(env);
      "flush_phases":   test = codec_test_flush_phases::new(env);
      "discard":        test = codec_test_discard::new(env);
      "pair_mismatch":  test = codec_test_pair_mismatch::new(env);
      "stream_overlap": test = codec_test_stream_overlap::new(env);
      "clean_loaded":   test = codec_test_clean_loaded::new(env);
      "t_switch_busy":  test = codec_test_t_switch_busy::new(env);
      default:          $fatal(1, "tb_codec: unknown test %s", test_name);
    endcase
    env.start();
    repeat (5) @(negedge clk);
    cif.rst_ni = 1'b1;
    repeat (2) @(negedge clk);
    test.run();
    repeat (4) @(negedge clk);
    errors = env.sb.errors + env.mem.errors + assert_errors;
    if (errors != 0) begin
      $fatal(1, "tb_codec: test %s (%s) FAILED with %0d errors", test_name, CFG_NAME, errors);
    end
    $display("tb_codec: test %s (%s) PASSED, %0d jobs checked, %0d cycles", test_name, CFG_NAME,
             env.sb.done.size(), cif.edge_no);
    $finish;
  end

  // Watchdog: a test that runs past +WATCHDOG=<cycles> is hung and fails.
  initial begin : watchdog
    automatic longint limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 2000000;
    wait (cif.edge_no >= limit);
    $fatal(1, "tb_codec: watchdog: test still running after %0d cycles", limit);
  end

  // ---------------------------------------------------------------------------------------
  // Protocol assertions on the codec's ports (valid/ready rules of doc/interfaces.rst).
  // They sample two time units after the falling edge, when the bench's inputs and the
  // design's outputs for the coming rising edge are settled: a valid and ready seen there
  // is a transfer at that rising edge.
  // ---------------------------------------------------------------------------------------
  logic smp_clk;

  initial smp_clk = 1'b0;

  always @(negedge clk) begin
    #2 smp_clk = 1'b1;
    #1 smp_clk = 1'b0;
  end

  int rsp_errors;
  int enc_errors;
  int buf_errors [NUM_BUF_PORTS];
  int dec_errors [NUM_DEC_PORTS];

  codec_hs_checker #(
      .W   ($bits(codec_rsp_t)),
      .NAME("codec response")
  ) u_rsp_check (
      .smp_clk_i(smp_clk),
      .rst_ni   (cif.rst_ni),
      .valid_i  (cif.rsp_valid),
      .ready_i  (cif.rsp_ready),
      .payload_i(cif.rsp),
      .errors_o (rsp_errors)
  );

  // Check of the bench's own encode driver.
  codec_hs_checker #(
      .W   ($bits(codec_job_t)),
      .NAME("encode job (bench)")
  ) u_enc_check (
      .smp_clk_i(smp_clk),
      .rst_ni   (cif.rst_ni),
      .valid_i  (cif.enc_job_valid),
      .ready_i  (cif.enc_job_ready),
      .payload_i(cif.enc_job),
      .errors_o (enc_errors)
  );

  for (genvar p = 0; p < NUM_BUF_PORTS; p++) begin : gen_buf_check
    codec_hs_checker #(
        .W   ($bits(buf_req_t)),
        .NAME($sformatf("buffer port %0d request", p))
    ) u_check (
        .smp_clk_i(smp_clk),
        .rst_ni   (cif.rst_ni),
        .valid_i  (cif.buf_req_valid[p]),
        .ready_i  (cif.buf_req_ready[p]),
        .payload_i(cif.buf_req[p]),
        .errors_o (buf_errors[p])
    );
  end

  // Checks of the bench's own decode drivers (and the design's ready outputs).
  for (genvar c = 0; c < NUM_DEC_PORTS; c++) begin : gen_dec_check
    codec_hs_checker #(
        .W   ($bits(codec_job_t)),
        .NAME($sformatf("decode job %0d", c))
    ) u_check (
        .smp_clk_i(smp_clk),
        .rst_ni   (cif.rst_ni),
        .valid_i  (cif.dec_job_valid[c]),
        .ready_i  (cif.dec_job_ready[c]),
        .payload_i(cif.dec_job[c]),
        .errors_o (dec_errors[c])
    );
  end

  always_comb begin
    assert_errors = rsp_errors + enc_errors;
    for (int p = 0; p < NUM_BUF_PORTS; p++) assert_errors += buf_errors[p];
    for (int c = 0; c < NUM_DEC_PORTS; c++) assert_errors += dec_errors[c];
  end

endmodule
