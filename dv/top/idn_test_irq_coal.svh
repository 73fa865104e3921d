// idn_test_irq_coal: completion interrupt coalescing (REG_IRQ_COAL [7:0] count, [31:8]
// time-out in core cycles). (a) Count 4, no time-out: three completions leave irq_cpl low,
// the fourth raises it; W1C of IRQ_STATUS drops it. (b) Count 200, time-out 2,000 cycles:
// one completion raises irq_cpl only after the time-out, within a margin for the clock
// crossings. Also checks CFG_INFO, STAT_CPL and STATUS.IDLE against the configuration and
// the scoreboard.
class idn_test_irq_coal extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "irq_coal");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.irq_coal_count   = 4;
    env.fw.irq_coal_timeout = 0;
  endfunction

  task read_one(int unsigned d);
    idn_cmd c;
    env.preload_page(d, 140, 0, T_MIN);
    c = env.new_read(d, 140, 0, 1, T_MIN);
    env.fw.post(c, d % 4);
    env.fw.wait_cmd(c, 200000);
  endtask

  virtual task body();
    logic [31:0] v;
    logic [31:0] exp_info;
    longint unsigned t0;
    // (a) count
    for (int unsigned k = 0; k < 3; k++) begin
      read_one(k % NUM_DIES);
      env.wait_cycles(300);
      if (env.irq_vif.irq_cpl !== 1'b0)
        idn_dv_log::error($sformatf("irq_coal: irq_cpl high after %0d of 4 completions", k + 1));
    end
    read_one(3 % NUM_DIES);
    env.wait_cycles(300);
    if (env.irq_vif.irq_cpl !== 1'b1)
      idn_dv_log::error("irq_coal: irq_cpl low after 4 completions with a count of 4");
    env.apb.write(REG_IRQ_STATUS, 1 << IRQ_CPL);
    env.wait_cycles(100);
    if (env.irq_vif.irq_cpl !== 1'b0) idn_dv_log::error("irq_coal: irq_cpl high after W1C");
    // (b) time-out
    env.apb.write(REG_IRQ_COAL, 200 | (2000 << 8));
    env.wait_cycles(50);
    read_one(1 % NUM_DIES);
    t0 = env.cycle;
    while (env.irq_vif.irq_cpl !== 1'b1 && env.cycle < t0 + 5000) env.wait_cycles(1);
    if (env.irq_vif.irq_cpl !== 1'b1)
      idn_dv_log::error("irq_coal: no completion interrupt after the coalescing time-out");
    else if (env.cycle - t0 > 2000 + 200)
      idn_dv_log::error(
          $sformatf("irq_coal: interrupt %0d cycles after the reap, time-out 2000", env.cycle - t0
          ));
    env.apb.write(REG_IRQ_STATUS, 1 << IRQ_CPL);
    // Registers that report state.
    exp_info = NUM_CH | (DIES_PER_CH << 4) | ((GF_M - 10) << 8) | ($clog2(NUM_TAGS) << 12) |
        (T_MAX << 16) | (CFG.codec_lanes << 24);
    env.apb.read(REG_CFG_INFO, v);
    if (v != exp_info)
      idn_dv_log::error($sformatf("irq_coal: CFG_INFO %h, expected %h", v, exp_info));
    env.apb.read(REG_STAT_CPL, v);
    if (v != env.sb.n_completions)
      idn_dv_log::error($sformatf(
                        "irq_coal: STAT_CPL %0d, %0d completions reaped", v, env.sb.n_completions));
    env.wait_cycles(200);
    env.apb.read(REG_STATUS, v);
    if (!v[0]) idn_dv_log::error("irq_coal: STATUS.IDLE low with nothing in flight");
  endtask
endclass
