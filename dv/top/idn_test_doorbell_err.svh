// idn_test_doorbell_err: a doorbell write with an index past the ring size must set the
// doorbell cause in REG_ERR_CAUSE and raise the error interrupt; write-one-to-clear of the
// cause and of REG_IRQ_STATUS drops the interrupt; the ring keeps working afterwards.
class idn_test_doorbell_err extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "doorbell_err");
  endfunction

  virtual task body();
    logic [31:0] v;
    int unsigned waited;
    env.apb.read(REG_ERR_CAUSE, v);
    if (v[ERR_DOORBELL]) idn_dv_log::error("doorbell_err: doorbell cause set before the test");
    env.apb.write(REG_RING_DOORBELL + 12'(16 * 2), env.fw.ring_size(2));
    waited = 0;
    while (env.irq_vif.irq_err !== 1'b1 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.irq_vif.irq_err !== 1'b1)
      idn_dv_log::error("doorbell_err: no error interrupt after a doorbell past the ring size");
    else env.cov.sample_event(idn_coverage::EV_DOORBELL_ERR);
    env.apb.read(REG_ERR_CAUSE, v);
    if (!v[ERR_DOORBELL])
      idn_dv_log::error($sformatf("doorbell_err: REG_ERR_CAUSE %h without the doorbell cause", v));
    env.apb.read(REG_IRQ_STATUS, v);
    if (!v[IRQ_ERR])
      idn_dv_log::error($sformatf("doorbell_err: REG_IRQ_STATUS %h without the error bit", v));
    env.apb.write(REG_ERR_CAUSE, 1 << ERR_DOORBELL);
    env.apb.write(REG_IRQ_STATUS, 1 << IRQ_ERR);
    env.wait_cycles(100);
    env.apb.read(REG_ERR_CAUSE, v);
    if (v[ERR_DOORBELL]) idn_dv_log::error("doorbell_err: doorbell cause not cleared by W1C");
    if (env.irq_vif.irq_err !== 1'b0)
      idn_dv_log::error("doorbell_err: error interrupt still high after clearing");
    env.preload_page(5 % NUM_DIES, 30, 0, T_MIN);
    env.fw.post(env.new_read(5 % NUM_DIES, 30, 0, full_mask(), T_MIN), 2);
    env.fw.wait_idle(200000, "after the doorbell error");
    env.apb.read(REG_RING_HEAD + 12'(4 * 2), v);
    if (v[15:0] != 16'(env.fw.ring_tail[2]))
      idn_dv_log::error(
          $sformatf("doorbell_err: ring 2 head %0d, expected %0d", v[15:0], env.fw.ring_tail[2]));
    // The interrupt follows the completion's write response, which may come after the
    // firmware has already seen the entry in memory.
    waited = 0;
    while (env.fw.irq_cpl_edges == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.fw.irq_cpl_edges == 0) begin
      logic [31:0] n;
      env.apb.read(REG_IRQ_STATUS, v);
      env.apb.read(REG_STAT_CPL, n);
      idn_dv_log::error($sformatf(
                        "doorbell_err: no completion irq (irq_cpl %b, IRQ_STATUS %h, STAT_CPL %0d)",
                        env.irq_vif.irq_cpl,
                        v,
                        n
                        ));
    end
  endtask
endclass
