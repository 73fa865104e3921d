// idn_test_axi_error: SLVERR on the host writes of a read's data, DECERR on another, and
// SLVERR on the host reads of a program's data: each completes with AXI_ERROR exactly
// once; commands on other buffers in flight at the same time complete normally.
class idn_test_axi_error extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "axi_error");
  endfunction

  function void fail_buffer(idn_cmd c, logic [1:0] resp, bit on_read, bit on_write);
    for (int unsigned i = 0; i < c.seg_count; i++)
    env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], resp, on_read, on_write);
    c.expect_axi_error = 1;
  endfunction

  virtual task body();
    idn_cmd c;
    env.preload_page(6 % NUM_DIES, 40, 0, T_MIN);
    env.preload_page(7 % NUM_DIES, 40, 0, T_MIN);
    env.preload_page(8 % NUM_DIES, 42, 0, T_MAX);
    c = env.new_read(6 % NUM_DIES, 40, 0, full_mask(), T_MIN);
    fail_buffer(c, AXI_RESP_SLVERR, 0, 1);
    env.fw.post(c, 0);
    c = env.new_read(7 % NUM_DIES, 40, 0, full_mask(), T_MIN);
    fail_buffer(c, AXI_RESP_DECERR, 0, 1);
    env.fw.post(c, 1);
    c = env.new_program(9 % NUM_DIES, 44, 0, T_MIN);
    fail_buffer(c, AXI_RESP_SLVERR, 1, 0);
    env.fw.post(c, 2);
    env.fw.post(env.new_read(8 % NUM_DIES, 42, 0, full_mask(), T_MAX), 3);
    env.fw.post(env.new_program(10 % NUM_DIES, 44, 0, T_MIN), 3);
    env.fw.wait_idle(400000, "after the AXI errors");
    env.cov.sample_event(idn_coverage::EV_AXI_ERROR);
    env.fw.post(env.new_read(10 % NUM_DIES, 44, 0, full_mask(), T_MIN), 0);
  endtask
endclass
