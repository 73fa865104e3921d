// idn_test_smoke: one program of a full page, then one read of the same page, with no
// injected errors, at t_min; then the same at t_max with the scrambler disabled. The first
// check that the block moves data end to end.
class idn_test_smoke extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "smoke");
  endfunction

  virtual task body();
    idn_cmd p;
    idn_cmd r;
    p = env.new_program(0, 2, 0, T_MIN);
    env.fw.post(p, 0);
    env.fw.wait_cmd(p, 200000);
    r = env.new_read(0, 2, 0, full_mask(), T_MIN);
    env.fw.post(r, 0);
    env.fw.wait_cmd(r, 200000);
    // Scrambler off (CTRL written while idle): the page is stored as plain codewords.
    env.fw.wait_idle(200000);
    env.fw.scramble_en = 0;
    env.model.scramble_en = 0;
    env.apb.write(REG_CTRL, (1 << CTRL_ENABLE));
    p = env.new_program(1, 2, 0, T_MAX);
    env.fw.post(p, 1);
    env.fw.wait_cmd(p, 200000);
    r = env.new_read(1, 2, 0, full_mask(), T_MAX);
    env.fw.post(r, 1);
  endtask
endclass
