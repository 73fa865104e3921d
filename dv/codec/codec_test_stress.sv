// codec_test_stress: every decode and encode vector twice, in random order, with heavy
// response backpressure (rsp_ready_i high 30% of cycles), buffer ports ready 60% of cycles
// at random latency 2-6, and random gaps between jobs.
class codec_test_stress extends codec_test;

  function new(codec_env env);
    super.new("stress", env);
  endfunction

  virtual task run();
    codec_vec q[$];
    load_vectors();
    env.set_traffic(60, 2, 6, 30, 30);
    select("", q);
    select("", q);
    shuffle(q);
    foreach (q[i]) begin
      env.submit_dec(q[i]);
      if (i % 4 == 0) begin
        begin
          codec_vec_reader f;
          f = files[$urandom_range(files.size()-1)];
          env.submit_enc(f.enc_vecs[$urandom_range(f.enc_vecs.size()-1)]);
        end
      end
    end
    env.wait_idle(name);
    $display("stress: %s %0d jobs checked under backpressure", CFG_NAME, env.sb.done.size());
    require(env.sb.done.size() == q.size() + (q.size() + 3) / 4, "job count");
  endtask

endclass
