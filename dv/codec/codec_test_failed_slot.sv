// codec_test_failed_slot: what the slot holds after a decode. Every vector of the
// configuration (clean, corrected, t+1 and t+2 errors, CRC-caught miscorrections, erased
// sectors) with the scoreboard's slot rules on: after a failed sector (UNCORR, or CRC_ERR
// after correction) the whole slot holds the flash data byte for byte; after a clean or
// corrected sector the parity bytes are all as received or all corrected; after an erased
// sector the codeword is as received or all 0xFF. Fails when no failed sector was checked.
class codec_test_failed_slot extends codec_test;

  function new(codec_env env);
    super.new("failed_slot", env);
  endfunction

  virtual task run();
    codec_vec q[$];
    int failed;
    load_vectors();
    env.sb.check_slot_rules = 1;
    env.set_traffic(100, 2, 6, 80, 0);
    select("", q);
    shuffle(q);
    failed = 0;
    foreach (q[i]) begin
      if (q[i].exp_status inside {SEC_UNCORR, SEC_CRC_ERR}) failed++;
      env.submit_dec(q[i]);
    end
    env.wait_idle(name);
    $display("failed_slot: %s %0d sectors checked against the slot rules, %0d failed sectors",
             CFG_NAME, env.sb.slot_rule_checks, failed);
    require(failed > 0 && env.sb.slot_rule_checks > 0, "no failed sector checked");
  endtask

endclass
