// idn_test_raw: raw program of a page (whole sector strides, unscrambled, uncoded) and raw
// read back; raw read of an ECC page with injected flips (the stored bytes with the flips,
// as read); raw read of part of a page.
class idn_test_raw extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "raw");
  endfunction

  virtual task body();
    int unsigned d;
    d = NUM_DIES / 2;
    env.fw.post(env.new_program(d, 12, 0, T_MIN, 1), 0);
    env.preload_page(d, 12, 1, T_MAX);
    for (int unsigned s = 0; s < PAGE_SECTORS; s++)
      env.inject_random(d, idn_ref_model::row_of(12, 1), s, T_MAX, 5);
    env.fw.wait_idle(400000, "after the raw program");
    env.fw.post(env.new_read(d, 12, 0, full_mask(), T_MIN, 1), 1);
    env.fw.post(env.new_read(d, 12, 1, full_mask(), T_MIN, 1), 1);
    env.fw.post(env.new_read(d, 12, 0, 32'h5 & full_mask(), T_MIN, 1), 2);
    env.fw.post(env.new_read(d, 12, 1, full_mask(), T_MAX), 2);
  endtask
endclass
