// codec_test_reset: reset in the middle of sectors: decode and encode jobs are started,
// reset is asserted while the lanes are reading codewords (and sectors are in the
// solvers), then released; afterwards a second set of sectors must all decode and encode
// correctly. Jobs lost in the reset are not checked.
class codec_test_reset extends codec_test;

  function new(codec_env env);
    super.new("reset", env);
  endfunction

  local function longint lane_reads();
    longint n;
    n = 0;
    for (int l = 0; l < int'(NUM_LANES); l++) n += env.bufp[l].reads;
    return n;
  endfunction

  virtual task run();
    codec_vec q[$];
    codec_vec after[$];
    longint reads0;
    int done_before;
    load_vectors();
    env.set_traffic(90, 2, 6, 70, 0);
    select("t_", q);
    shuffle(q);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 12; i++) env.submit_dec(q[(12*round+i)%q.size()]);
      env.submit_enc(files[round%files.size()].enc_vecs[0]);
      // Reset once the lanes have read a few hundred words: sectors are then in every
      // stage, and at least one lane is in the middle of a codeword.
      reads0 = lane_reads();
      for (int c = 0; c < 5000 && lane_reads() < reads0 + 40 + 30 * round; c++) begin
        env.vif.drive_point();
      end
      repeat ($urandom_range(7)) env.vif.drive_point();
      env.apply_reset(4 + round);
    end
    $display("reset: %s %0d jobs dropped by reset, %0d checked before it", CFG_NAME,
             env.sb.lost_by_reset, env.sb.done.size());
    require(env.sb.lost_by_reset > 0, "reset landed with no job in flight");
    done_before = env.sb.done.size();
    select("", after);
    shuffle(after);
    foreach (after[i]) if (i < 48) env.submit_dec(after[i]);
    foreach (files[i]) env.submit_enc(files[i].enc_vecs[1]);
    env.wait_idle(name);
    $display("reset: %s %0d jobs checked after reset", CFG_NAME, env.sb.done.size() - done_before);
    require(env.sb.done.size() - done_before > 0, "nothing checked after reset");
  endtask

endclass
