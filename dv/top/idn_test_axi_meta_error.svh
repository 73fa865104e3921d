// idn_test_axi_meta_error: AXI errors outside the data transfers. (a) SLVERR on the
// completion write of a read: ERR_CAUSE bit 2 and the error interrupt. (b) SLVERR on the
// fetch of a descriptor: ERR_CAUSE bit 1 and the error interrupt. The specification does
// not say what becomes of the affected command, so both are dropped from the scoreboard
// after the cause is seen, and the test ends there.
class idn_test_axi_meta_error extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "axi_meta_error");
  endfunction

  task wait_cause(int unsigned bitn, string what);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    v = 0;
    while (!v[bitn] && n < 100) begin
      env.wait_cycles(200);
      env.apb.read(REG_ERR_CAUSE, v);
      n++;
    end
    if (!v[bitn])
      idn_dv_log::error($sformatf("axi_meta_error: no ERR_CAUSE bit %0d after %s", bitn, what));
    else if (env.irq_vif.irq_err !== 1'b1)
      idn_dv_log::error($sformatf("axi_meta_error: ERR_CAUSE bit %0d without irq_err", bitn));
    env.apb.write(REG_ERR_CAUSE, 1 << bitn);
  endtask

  virtual task body();
    idn_cmd c;
    longint unsigned a;
    // (a) completion write
    env.preload_page(0, 150, 0, T_MIN);
    c = env.new_read(0, 150, 0, 1, T_MIN);
    a = idn_fw_driver::CPL_BASE + CPL_BYTES * env.fw.cpl_head;
    env.axi.add_error_range(a, a + CPL_BYTES, AXI_RESP_SLVERR, 0, 1);
    env.fw.post(c, 0);
    wait_cause(ERR_CPL_AXI, "a failed completion write");
    env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
    // (b) descriptor fetch
    env.preload_page(1, 150, 0, T_MIN);
    c = env.new_read(1, 150, 0, 1, T_MIN);
    a = env.fw.ring_base(3) + DESC_BYTES * env.fw.ring_tail[3];
    env.axi.add_error_range(a, a + DESC_BYTES, AXI_RESP_SLVERR, 1, 0);
    env.fw.post(c, 3);
    wait_cause(ERR_DESC_AXI, "a failed descriptor fetch");
    env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
    env.cov.sample_event(idn_coverage::EV_AXI_ERROR);
  endtask
endclass
