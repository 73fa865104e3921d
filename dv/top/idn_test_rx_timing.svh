// idn_test_rx_timing: the PHY model varies its receive timing while full-page reads with
// t errors per sector run on every die: (a) the bytes of one group split over two or more
// cycles, (b) pauses of up to six cycles inside data phases, (c) the pair mode, in which
// two channels deliver their data-out bytes in the same cycles, all three together in (d).
// Every decoded sector must stay bit exact (scoreboard) and the corrected counts as the
// model predicts. Fails when a knob never fired (split cycles, pauses, or paired cycles
// where the configuration has two channels).
class idn_test_rx_timing extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "rx_timing");
  endfunction

  task reads_on_all_dies(int unsigned blk);
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      int unsigned t;
      t = (d % 2) ? T_MAX : T_MIN;
      env.preload_page(d, blk, 0, t);
      for (int unsigned s = 0; s < PAGE_SECTORS; s++)
      env.inject_random(d, idn_ref_model::row_of(blk, 0), s, t, t);
    end
    for (int unsigned d = 0; d < NUM_DIES; d++)
      env.fw.post(env.new_read(d, blk, 0, full_mask(), (d % 2) ? T_MAX : T_MIN), d % 4, 0);
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(drain_cycles, $sformatf("after the reads of block %0d", blk));
  endtask

  virtual task body();
    longint unsigned split;
    longint unsigned pause;
    split = 0;
    pause = 0;
    env.set_rx_timing(40, 0, 0);
    reads_on_all_dies(110);
    env.set_rx_timing(0, 4, 0);
    reads_on_all_dies(112);
    env.set_rx_timing(0, 0, 1);
    reads_on_all_dies(114);
    env.set_rx_timing(30, 3, 1);
    reads_on_all_dies(116);
    env.set_rx_timing(0, 0, 0);
    foreach (env.phy[c]) begin
      split += env.phy[c].rx_split_cycles;
      pause += env.phy[c].rx_pause_cycles;
    end
    idn_dv_log::info($sformatf(
                     "rx_timing: %0d split cycles, %0d pause cycles, %0d paired cycles",
                     split,
                     pause,
                     env.rx_pair_both_cycles
                     ));
    if (split == 0 || pause == 0 || (NUM_CH > 1 && env.rx_pair_both_cycles == 0))
      idn_dv_log::error("rx_timing: a receive-timing knob never took effect");
  endtask
endclass
