// idn_test_ring_regulators: the per-ring bandwidth regulators (doc/interfaces.rst, "Ring
// arbitration burst and bandwidth regulators"). Workload: reads of one or two sectors of
// erased pages (random die, block, page; they complete ERASED), all four rings kept topped
// up from their own tag pools (idn_test_ring_base), ring weights 1 and REG_ARB_BURST at its
// reset value. Service is measured at the hand-over to validation (idn_dv_hand_probe), in
// charged bytes (sectors in the mask times sector_bytes).
// 1. The data rate R: the charged bytes per core cycle handed over with no ring regulated,
//    over a window that opens after 2 * num_tags hand-overs.
// 2. Caps of 10 %, 20 % and 30 % of R on rings 0, 1 and 2 (REG_RING_RATE: the cap times R
//    times RING_RATE_PERIOD bytes per period, rounded; REG_RING_BURST four sectors of
//    bytes), ring 3 not regulated. Window: from the hand-over by which every ring has had
//    eight since the caps were written (and at least num_tags hand-overs), for WINDOW
//    hand-overs (1,000 datacenter). A capped ring's share is its charged bytes per cycle
//    over R; its error is the share's deviation from its programmed cap (the rounded rate
//    over R * RING_RATE_PERIOD), relative, in percent.
// 3. Ring 0 alone with its 10 % cap, other rings idle: without work conserving its share
//    must stay at its cap (its error counts in the figure); with REG_RING_RATE[16] set it
//    must exceed its cap by more than the 5 % tolerance (a capped ring alone is not held).
// Figure ring_cap_error_percent: the largest error of steps 2 and 3, target <= 5 (_boot in
// boot). Between steps the feeders stop, the rates are written to 0 and every command
// completes; each command is checked by the scoreboard.
class idn_test_ring_regulators extends idn_test_ring_base;
  localparam real CAP[3] = '{0.10, 0.20, 0.30};
  int unsigned window_n;
  int unsigned alone_n;

  function new(idn_env env_i);
    super.new(env_i, "ring_regulators");
    window_n = (CFG_NAME == "boot") ? 400 : 1000;
    alone_n  = (CFG_NAME == "boot") ? 40 : 100;
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_ring_regulators t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.ring_weight = '{1, 1, 1, 1};
    env.max_cycles = (CFG_NAME == "boot") ? 6000000 : 3000000;
    drain_cycles = 800000;
  endfunction

  virtual function idn_cmd make_ring_cmd();
    int unsigned s;
    int unsigned mask;
    s = $urandom % PAGE_SECTORS;
    mask = (1 << s);
    if ($urandom % 2) mask |= (1 << ((s + 1) % PAGE_SECTORS));
    return env.new_read(
        $urandom % NUM_DIES, 200 + $urandom % 600, $urandom % CFG.pages_per_block, mask, T_MIN
    );
  endfunction

  task set_rate(int unsigned r, int unsigned bytes, bit wc);
    env.apb.write(REG_RING_RATE + 12'(4 * r), (bytes & 32'hFFFF) | (32'(wc) << 16));
  endtask

  task clear_rates();
    for (int unsigned r = 0; r < 4; r++) set_rate(r, 0, 0);
  endtask

  // The charged bytes per cycle of ring r over the window [lo, hi).
  function real ring_rate(int unsigned lo, int unsigned hi, int unsigned r);
    int unsigned cnt[4];
    longint unsigned bytes[4];
    longint unsigned cycles;
    window(lo, hi, cnt, bytes, cycles);
    return (cycles != 0 && cnt[r] != 0) ? real'(bytes[r]) / real'(cycles) : 0.0;
  endfunction

  static function real rel_err(real got, real want);
    real d;
    d = got - want;
    if (d < 0.0) d = -d;
    return (want > 0.0) ? d * 100.0 / want : 100.0;
  endfunction

  // Ring 0 alone under its cap (work conserving or not): its share of R over alone_n
  // hand-overs after eight.
  task alone(int unsigned rate0, bit wc, real r_all, output real share);
    int unsigned start;
    int unsigned lo;
    set_rate(0, rate0, wc);
    start = idn_dv_cfg_pkg::hand_log.size();
    start_feeders(4'b0001);
    wait_hand(start, 8 + alone_n, 8000000, wc ? "ring 0 alone, work conserving" : "ring 0 alone");
    lo = start + 8;
    share = ring_rate(lo, lo + alone_n, 0) / r_all;
    stop_feeders(wc ? "after ring 0 alone, work conserving" : "after ring 0 alone");
    clear_rates();
  endtask

  virtual task body();
    int unsigned start;
    int unsigned lo;
    int unsigned hi;
    int unsigned n[4];
    longint unsigned bytes[4];
    longint unsigned cycles;
    longint unsigned total;
    int unsigned rate[3];
    real r_all;
    real worst;
    real share;
    real cap_eff;
    idn_dv_cfg_pkg::hand_log.delete();
    idn_dv_cfg_pkg::hand_record = 1;
    // 1. The data rate with no ring regulated.
    clear_rates();
    start_feeders(4'b1111);
    wait_hand(0, 2 * NUM_TAGS + window_n, 8000000, "the unregulated workload");
    window(2 * NUM_TAGS, 2 * NUM_TAGS + window_n, n, bytes, cycles);
    total = 0;
    foreach (bytes[r]) total += bytes[r];
    r_all = (cycles != 0) ? real'(total) / real'(cycles) : 0.0;
    idn_dv_log::info($sformatf(
                     {
                       "ring_regulators: data rate %0.3f bytes/cycle unregulated (",
                       "%0d descriptors, ",
                       "%0d cycles; per ring %0d %0d %0d %0d)"
                     },
                     r_all,
                     window_n,
                     cycles,
                     n[0],
                     n[1],
                     n[2],
                     n[3]
                     ));
    stop_feeders("after the unregulated workload");
    if (r_all <= 0.0) begin
      idn_dv_log::error("ring_regulators: no data rate measured");
      return;
    end
    // 2. Caps of 10, 20 and 30 % on rings 0 to 2, ring 3 not regulated.
    for (int unsigned r = 0; r < 4; r++)
      env.apb.write(REG_RING_BURST + 12'(4 * r), 4 * SECTOR_BYTES);
    foreach (rate[r]) begin
      rate[r] = int'(CAP[r] * r_all * real'(RING_RATE_PERIOD) + 0.5);
      if (rate[r] == 0) rate[r] = 1;
      set_rate(r, rate[r], 0);
    end
    start = idn_dv_cfg_pkg::hand_log.size();
    start_feeders(4'b1111);
    wait_hand(start, NUM_TAGS + 8 * 4, 8000000, "the first hand-overs under the caps");
    lo = after_each(start, 4'b1111, 8);
    if (lo < start + NUM_TAGS) lo = start + NUM_TAGS;
    hi = lo + window_n;
    wait_hand(lo, window_n, 16000000, "the capped workload");
    window(lo, hi, n, bytes, cycles);
    stop_feeders("after the capped workload");
    clear_rates();
    total = 0;
    foreach (bytes[r]) total += bytes[r];
    worst = 0.0;
    for (int unsigned r = 0; r < 4; r++) begin
      share = (cycles != 0) ? real'(bytes[r]) / real'(cycles) / r_all : 0.0;
      if (r < 3) begin
        cap_eff = real'(rate[r]) / real'(RING_RATE_PERIOD) / r_all;
        if (rel_err(share, cap_eff) > worst) worst = rel_err(share, cap_eff);
        idn_dv_log::info($sformatf(
                         {
                           "ring_regulators: ring %0d cap %0.1f %% ",
                           "(rate %0d bytes per %0d cycles, ",
                           "%0.2f %% of R): share %0.2f %% of R, %0d descriptors, ",
                           "%0.2f %% of the window's bytes, error %0.2f %%"
                         },
                         r,
                         CAP[r] * 100.0,
                         rate[r],
                         RING_RATE_PERIOD,
                         cap_eff * 100.0,
                         share * 100.0,
                         n[r],
                         (total != 0) ? real'(bytes[r]) * 100.0 / real'(total) : 0.0,
                         rel_err(
                             share, cap_eff
                         )
                         ));
      end else begin
        idn_dv_log::info($sformatf(
                         {
                           "ring_regulators: ring 3 not regulated: share %0.2f %% of R, ",
                           "%0d descriptors, ",
                           "%0.2f %% of the window's bytes"
                         },
                         share * 100.0,
                         n[r],
                         (total != 0) ? real'(bytes[r]) * 100.0 / real'(total) : 0.0
                         ));
      end
    end
    idn_dv_log::info($sformatf(
                     "ring_regulators: window of %0d descriptors, %0d cycles", window_n, cycles));
    // 3. Ring 0 alone, with and without work conserving.
    cap_eff = real'(rate[0]) / real'(RING_RATE_PERIOD) / r_all;
    alone(rate[0], 0, r_all, share);
    idn_dv_log::info($sformatf(
                     {
                       "ring_regulators: ring 0 alone, cap %0.2f %% of R: share %0.2f %%, ",
                       "error %0.2f %%"
                     },
                     cap_eff * 100.0,
                     share * 100.0,
                     rel_err(
                         share, cap_eff
                     )
                     ));
    if (rel_err(share, cap_eff) > worst) worst = rel_err(share, cap_eff);
    alone(rate[0], 1, r_all, share);
    idn_dv_log::info($sformatf(
                     {
                       "ring_regulators: ring 0 alone, work conserving, cap %0.2f %% of R: ",
                       "share %0.2f %%"
                     },
                     cap_eff * 100.0,
                     share * 100.0
                     ));
    if (share <= cap_eff * 1.05)
      idn_dv_log::error($sformatf(
                        {
                          "ring_regulators: ring 0 alone and work conserving held at ",
                          "%0.2f %% of R, ",
                          "its cap %0.2f %%"
                        },
                        share * 100.0,
                        cap_eff * 100.0
                        ));
    idn_dv_cfg_pkg::hand_record = 0;
    figure(cfg_fig("ring_cap_error_percent"), worst, "percent", "<=", 5.0);
  endtask
endclass
