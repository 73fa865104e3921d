// idn_test_die_timeout_local: a die time-out resets that die alone (interface contract,
// "Per-die recovery"). Each round makes one die stuck busy (the die model's fault knob: its
// next array operation never ends until a reset) under a read, a program or an erase, while
// every other die of its channel runs a program, an erase and a read whose busy times span
// the stuck die's time-out. The stuck die's operation must complete TIMEOUT and the die
// must get FFh; every other die of the channel must complete SUCCESS (never CHAN_RESET,
// statuses and data from the reference model) and must get no FFh from the stuck die's
// command on (its command log). Rounds: each die position of channel 0 in turn, then two
// dies stuck at once (two dies of one channel where it has three or more, else one die
// on each of two channels, both channels at once). After each round every stuck die serves
// a read.
class idn_test_die_timeout_local extends idn_test_base;
  localparam int unsigned TMO_READ = 3000;
  int unsigned blk_next = 200;

  static function idn_test_base make(idn_env env_i);
    idn_test_die_timeout_local t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "die_timeout_local");
  endfunction

  virtual function void setup();
    super.setup();
    // A healthy die's program, erase and read take about 16,000 cycles one after the other:
    // it is busy when a stuck read (3,000) or a stuck program or erase (12,000) times out.
    env.set_die_times(300, 7000, 9000);
    env.fw.timeout_read = TMO_READ;
    env.fw.timeout_prog = 12000;
    env.fw.timeout_erase = 12000;
    env.fw.timeout_misc = 20000;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // FFh commands in a die's log from cycle at on.
  function int unsigned resets_since(int unsigned d, longint unsigned at);
    int unsigned n;
    n = 0;
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].opc == 8'hFF && env.dies[d].cmd_log[i].at >= at) n++;
    return n;
  endfunction

  // One round: the dies in stuck get stuck under op (0 read, 1 program, 2 erase); the other
  // dies of their channels run a program, an erase and a read each.
  task round(int unsigned stuck[$], int unsigned op, string what);
    idn_cmd victims[$];
    idn_cmd healthy[$];
    bit is_stuck[int unsigned];
    bit chans[int unsigned];
    longint unsigned t0;
    int unsigned blk;
    blk = next_block();
    t0  = env.dies[0].now;
    foreach (stuck[i]) begin
      is_stuck[stuck[i]] = 1;
      chans[stuck[i]/DIES_PER_CH] = 1;
    end
    // Healthy dies first, so that their long operations run when the stuck die's wait
    // expires.
    foreach (chans[c]) begin
      for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
        int unsigned d;
        idn_cmd p;
        d = c * DIES_PER_CH + k;
        if (is_stuck.exists(d)) continue;
        p = env.new_program(d, blk, 0, T_MIN);
        env.fw.post(p, 1);
        healthy.push_back(p);
        p = env.new_erase(d, blk + 2);
        env.fw.post(p, 2);
        healthy.push_back(p);
        env.preload_page(d, blk + 1, 0, T_MAX);
        p = env.new_read(d, blk + 1, 0, full_mask(), T_MAX);
        env.fw.post(p, 3);
        healthy.push_back(p);
      end
    end
    foreach (stuck[i]) begin
      int unsigned d;
      idn_cmd c;
      d = stuck[i];
      env.preload_page(d, blk, 0, T_MIN);
      env.inject_stuck(d);
      case (op)
        0: c = env.new_read(d, blk, 0, full_mask(), T_MIN);
        1: c = env.new_program(d, blk, 1, T_MIN);
        default: c = env.new_erase(d, blk + 2);
      endcase
      env.fw.post(c, 0);
      if (op == 1) env.model.forget_page(d, idn_ref_model::row_of(blk, 1));
      victims.push_back(c);
    end
    env.fw.wait_idle(600000, what);
    foreach (victims[i]) begin
      if (victims[i].done && victims[i].cpl.status != ST_TIMEOUT)
        idn_dv_log::error($sformatf(
                          "die_timeout_local: %s: stuck die's %s completed %h, not TIMEOUT",
                          what,
                          victims[i].describe(),
                          victims[i].cpl.status
                          ));
      if (resets_since(victims[i].die, t0) == 0)
        idn_dv_log::error($sformatf(
                          "die_timeout_local: %s: stuck die %0d got no FFh", what, victims[i].die));
    end
    foreach (chans[c]) begin
      for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
        int unsigned d;
        d = c * DIES_PER_CH + k;
        if (is_stuck.exists(d)) continue;
        if (resets_since(d, t0) != 0)
          idn_dv_log::error($sformatf(
                            "die_timeout_local: %s: healthy die %0d got %0d FFh (channel reset)",
                            what,
                            d,
                            resets_since(
                                d, t0
                            )
                            ));
      end
    end
    foreach (healthy[i]) begin
      if (healthy[i].done && healthy[i].cpl.status == ST_CHAN_RESET)
        idn_dv_log::error(
            $sformatf("die_timeout_local: %s: %s ended CHAN_RESET", what, healthy[i].describe()));
    end
    // Every stuck die was reset and serves a read.
    foreach (stuck[i]) begin
      env.preload_page(stuck[i], blk + 3, 0, T_MIN);
      env.fw.post(env.new_read(stuck[i], blk + 3, 0, full_mask(), T_MIN), 0);
    end
    env.fw.wait_idle(200000, {what, ": reads after the time-out"});
    idn_dv_log::info(
        $sformatf(
        "die_timeout_local: %s: %0d stuck, %0d healthy commands", what, stuck.size(), healthy.size()
        ));
  endtask

  virtual task body();
    int unsigned two[$];
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned one[$];
      one.push_back(k);
      round(one, k % 3, $sformatf("die %0d stuck under op %0d", k, k % 3));
    end
    if (DIES_PER_CH >= 3) begin
      two = '{0, 2};
      round(two, 0, "dies 0 and 2 of channel 0 stuck at once");
    end
    if (NUM_CH > 1) begin
      two = '{1, DIES_PER_CH + 1};
      round(two, 1, "one die stuck on each of channels 0 and 1 at once");
    end
  endtask
endclass
