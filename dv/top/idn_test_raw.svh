// idn_test_raw: raw program of a page (at the pitch of the descriptor's t on the packed page,
// the first pitch bytes of each host slot, unscrambled, uncoded) and raw read back; raw
// read of an ECC page with injected flips (the stored bytes with the flips, as read), at
// t_min (columns that cut across the t_max codewords) and at t_max (one codeword per
// sector); raw read of part of a page; the same at t_max.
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
    // Raw at the pitch of t_max: the sectors of the t_max page, one codeword each, and a
    // raw program at that pitch read back raw and part of it.
    env.fw.post(env.new_read(d, 12, 1, full_mask(), T_MAX, 1), 3);
    env.fw.post(env.new_program(d, 12, 2, T_MAX, 1), 3);
    env.fw.wait_idle(400000, "after the raw program at t_max");
    env.fw.post(env.new_read(d, 12, 2, full_mask(), T_MAX, 1), 0);
    env.fw.post(env.new_read(d, 12, 2, 32'hA & full_mask(), T_MAX, 1), 1);
  endtask
endclass
