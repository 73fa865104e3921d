// idn_test_erase: program pages in both planes of a block pair, erase the two blocks back
// to back (the scheduler may merge them into a two-plane erase), read the pages back as
// ERASED (also with a few flipped bits, below the erased threshold), then program and
// read the erased pages again.
class idn_test_erase extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "erase");
  endfunction

  virtual task body();
    int unsigned dies_used[$] = '{1, NUM_DIES - 1};
    foreach (dies_used[i]) begin
      int unsigned d;
      d = dies_used[i];
      for (int unsigned b = 0; b < 2; b++) begin
        env.fw.post(env.new_program(d, 10 + b, 0, T_MIN), 0);
        env.fw.post(env.new_program(d, 10 + b, 1, T_MIN), 0);
      end
    end
    env.fw.wait_idle(400000, "after the programs");
    foreach (dies_used[i]) begin
      env.fw.post(env.new_erase(dies_used[i], 10), 1, 0);
      env.fw.post(env.new_erase(dies_used[i], 11), 1, 0);
    end
    env.fw.ring_doorbell(1);
    env.fw.wait_idle(400000, "after the erases");
    foreach (dies_used[i]) begin
      int unsigned d;
      d = dies_used[i];
      for (int unsigned s = 0; s < PAGE_SECTORS; s++)
      env.inject_random(d, idn_ref_model::row_of(11, 1), s, T_MIN, 3);
      for (int unsigned b = 0; b < 2; b++)
      for (int unsigned pg = 0; pg < 2; pg++)
      env.fw.post(env.new_read(d, 10 + b, pg, full_mask(), T_MIN), 2);
    end
    env.fw.wait_idle(400000, "after the reads of erased pages");
    foreach (dies_used[i]) begin
      env.fw.post(env.new_program(dies_used[i], 10, 0, T_MAX), 3);
    end
    env.fw.wait_idle(400000, "after the second programs");
    foreach (dies_used[i]) begin
      env.fw.post(env.new_read(dies_used[i], 10, 0, full_mask(), T_MAX), 3);
    end
  endtask
endclass
