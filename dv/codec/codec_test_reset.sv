// codec_test_reset: reset in the middle of decoding: decode and encode jobs are started,
// and reset is asserted once the codec has taken a number of receive-stream groups and at
// least one stream more has ended than before the round (so sectors whose stream ended are
// in the solvers or the Chien search while other streams are between their first and last
// group), then released; afterwards a second set of sectors must all decode and encode
// correctly. Jobs lost in the reset are not checked. The test fails if no reset landed
// with a stream in the middle of its codeword or with no job in flight.
class codec_test_reset extends codec_test;

  function new(codec_env env);
    super.new("reset", env);
  endfunction

  virtual task run();
    codec_vec q[$];
    codec_vec after[$];
    longint groups0;
    longint ends0;
    longint want_groups;
    longint want_ends;
    int done_before;
    int mid_at_reset;
    load_vectors();
    env.set_traffic(90, 2, 6, 70, 0);
    select("t_", q);
    shuffle(q);
    mid_at_reset = 0;
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 12; i++) env.submit_dec(q[(12*round+i)%q.size()]);
      env.submit_enc(files[round%files.size()].enc_vecs[0]);
      groups0 = env.rx_groups;
      ends0 = env.rx_streams_done;
      want_groups = groups0 + 40;
      want_ends = ends0 + 1;
      if (round != 0) begin
        want_groups += 30;
        want_ends += 1;
      end
      for (
          int c = 0;
          c < 20000 && (env.rx_groups < want_groups ||
                        env.rx_streams_done < want_ends || env.rx_streams_mid() == 0);
          c++
      ) begin
        env.vif.drive_point();
      end
      repeat ($urandom_range(3)) env.vif.drive_point();
      $display("reset: %s round %0d at %0d groups, %0d streams ended, %0d mid-stream", CFG_NAME,
               round, env.rx_groups - groups0, env.rx_streams_done - ends0, env.rx_streams_mid());
      mid_at_reset += env.rx_streams_mid();
      env.apply_reset(4 + round);
    end
    $display("reset: %s %0d jobs dropped by reset, %0d checked before it", CFG_NAME,
             env.sb.lost_by_reset, env.sb.done.size());
    require(env.sb.lost_by_reset > 0, "reset landed with no job in flight");
    require(mid_at_reset > 0, "reset landed with no receive stream in the middle of a codeword");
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
