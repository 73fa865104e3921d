// idn_test_retry_slverr: SLVERR during a retry. A full-page read whose sector 0 has t+1
// errors on the first read only (so the block retries) while the host buffer of the
// command answers SLVERR: the command completes once, with AXI_ERROR, and the die and the
// block serve the next read of the page normally.
class idn_test_retry_slverr extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "retry_slverr");
  endfunction

  virtual task body();
    idn_cmd c;
    int unsigned d;
    int unsigned t;
    d = 14 % NUM_DIES;
    t = T_MIN;
    env.preload_page(d, 52, 0, t);
    env.inject_random(d, idn_ref_model::row_of(52, 0), 0, t, t + 1, 1);
    c = env.new_read(d, 52, 0, full_mask(), t, 0, 3);
    for (int unsigned i = 0; i < c.seg_count; i++)
      env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], AXI_RESP_SLVERR, 0, 1);
    c.expect_axi_error = 1;
    env.fw.post(c, 0);
    env.fw.wait_idle(400000, "after the retried read");
    env.fw.post(env.new_read(d, 52, 0, full_mask(), t), 1);
  endtask
endclass
