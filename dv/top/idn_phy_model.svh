// idn_phy_model: the NAND PHY of one channel and the dies behind it. Keeps a transmit FIFO of
// phy_tx_credits entries, plays exactly one entry per core cycle (idle cycles keep the bus idle
// with the last CE), returns one credit per played entry, decodes each entry into command, address
// and data cycles for the die selected by CE, returns read bytes rx_latency cycles after the entry
// is played (packed from beat 0, valid per byte, in request order), and drives R/B (as faults, a
// die's R/B held low or high, and the credits of played entries withheld). Receive-timing knobs the
// tests set: rx_split_pct splits the bytes due in a cycle over two or more cycles, rx_pause_pct
// inserts pauses of 1..rx_pause_max cycles inside a data phase, and the environment's pair mode
// holds the bytes of one channel (bounded) until its partner channel delivers in the same cycle;
// bytes held back drain at up to four per cycle, in order. Transmit-credit knob:
// tx_credit_delay_pct delays the credit of a played entry by 1..tx_credit_delay_max cycles
// (credits stay in order, at most one per cycle). Transmit-hold fault (hold_tx): from cycle
// hold_from to hold_until either the FIFO stalls (no entry played, no credit returned;
// afterwards the held entries play one per cycle, each with its credit, so every owed credit
// comes back late) or the credits of the entries played are lost (hold_lose: played, credit
// never returned, shown on credit_lost); hold_to_timeout stalls the FIFO from a cycle until
// the cycle after the channel's next PEV_TIMEOUT (as the flush probe counts it), so the
// owed credits come back while the adapter is stopped by that time-out and not yet
// flushing. An entry holds its FIFO slot from its push until its
// credit is returned or lost; a push while phy_tx_credits entries are held (a push without a
// credit: the PHY FIFO overflows) is an error in every test. A byte a silent die does not
// drive is never returned. Checks every timing register as a minimum, in played cycles:
// t_wc between command/address cycles, t_adl from the last address to data in, t_whr from
// a command to its first read strobe, t_rhw from the last read strobe to the next command,
// t_wb from a confirm to the first status poll, t_ccs from a change-column confirm (or the
// change-write-column address) to its first data byte, t_rr from ready to the first data
// read, t_feat from the last feature parameter to the next command, t_clr from the first
// entry with CLE low after a command cycle to the die's next read strobe (status after 70h,
// data out after E0h), t_ar from the first entry with ALE low after an address cycle to the
// die's next read strobe (status after 78h-address; data out after 05h-address-E0h), with
// any cycles between (CLE and ALE are the levels of the entries played; a cycle with no
// entry to play keeps them). A violation is an error.
class idn_phy_model;
  typedef struct {
    longint unsigned due;
    byte unsigned    dq;
    int              watch_idx;  // its record in watch_log, or -1
  } rx_byte_t;

  typedef struct {
    int unsigned     die;
    int unsigned     plane;
    int unsigned     col;
    longint unsigned at;
    realtime         at_time;  // rising edge at which the block takes the byte
    bit              on_pins;  // at_time is the edge seen on phy_rx, not the due cycle
  } watch_rec_t;

  localparam real CORE_PERIOD_PS = 2500.0;

  virtual idn_phy_if vif;
  int unsigned ch;
  int trace_ch;
  idn_nand_die dies[DIES_PER_CH];
  idn_nand_timing tm;
  int unsigned rx_latency = 3;

  longint unsigned cycle;
  phy_tx_t fifo[$];
  rx_byte_t rxq[$];
  bit s_valid;
  phy_tx_t s_tx;
  logic [DIES_PER_CH-1:0] last_ce;

  // Timing references, in played cycles; -1 when not armed.
  longint last_ca;
  longint last_re;
  longint cmd_at[DIES_PER_CH];
  bit whr_armed[DIES_PER_CH];
  longint addr_at[DIES_PER_CH];
  bit din_armed[DIES_PER_CH];
  byte unsigned addr_cmd[DIES_PER_CH];
  longint confirm_at[DIES_PER_CH];
  bit wb_armed[DIES_PER_CH];
  longint ccs_at[DIES_PER_CH];
  bit ccs_armed[DIES_PER_CH];
  longint feat_at[DIES_PER_CH];
  bit feat_armed[DIES_PER_CH];
  bit rr_armed[DIES_PER_CH];
  // CLE and ALE of the last entry played, the die of the command (address) cycle played
  // since CLE (ALE) last went low, -1 if none, and per die the cycle its CLE or ALE went
  // low after its last command or address cycle.
  bit cle_q;
  bit ale_q;
  int cle_die;
  int ale_die;
  longint cle_low_at[DIES_PER_CH];
  bit clr_armed[DIES_PER_CH];
  longint ale_low_at[DIES_PER_CH];
  bit ar_armed[DIES_PER_CH];
  // t_clr and t_ar checks made; of the t_clr checks, those where t_clr exceeds
  // t_whr - t_calh (the first read strobe is bounded by CLE low, not by the strobe);
  // t_ar checks of a read status enhanced byte.
  longint unsigned n_clr_checked;
  longint unsigned n_clr_binding;
  longint unsigned n_ar_checked;
  longint unsigned n_ar_status_enh;
  int unsigned timing_errors;

  // Receive-timing knobs (percent per cycle with bytes due) and their statistics.
  int unsigned rx_split_pct;
  int unsigned rx_pause_pct;
  int unsigned rx_pause_max = 6;
  int unsigned rx_pause_left;
  bit rx_hold;  // set by the environment's pair mode
  longint unsigned rx_split_cycles;
  longint unsigned rx_pause_cycles;
  longint unsigned rx_bytes_dropped;
  bit rx_delivered;  // bytes on phy_rx this cycle

  // Transmit-credit knob: cycles at which the credits of played entries are due, in order.
  int unsigned tx_credit_delay_pct;
  int unsigned tx_credit_delay_max = 8;
  longint unsigned credit_due[$];
  longint unsigned tx_credits_delayed;
  // Fault knobs: R/B of a die held low (busy) or high (ready) whatever the die does, and
  // transmit credits not returned (the next drop_credits played entries return none).
  typedef enum int {
    RB_DIE,
    RB_STUCK_LOW,
    RB_STUCK_HIGH
  } rb_force_e;
  rb_force_e rb_force[DIES_PER_CH];
  int unsigned drop_credits;
  int unsigned n_credits_dropped;
  // Transmit hold (hold_tx): the window [hold_from, hold_until) in PHY cycles, and whether
  // it loses the credits of the entries played (else the FIFO stalls). Statistics: cycles
  // stalled with entries held, credits lost in the window, entries held when a stall ended
  // (their credits come back one per played entry), and pushes into a full FIFO.
  longint unsigned hold_from;
  longint unsigned hold_until;
  bit hold_lose;
  longint unsigned n_hold_cycles;
  int unsigned n_hold_lost;
  int unsigned hold_owed_at_end;
  bit hold_ended;
  longint unsigned hold_end_at;  // the PHY cycle the stall ended in
  // hold_to_timeout: the stall ends at the channel's next PEV_TIMEOUT (the flush probe's
  // count past hold_pev0).
  bit hold_to_tmo;
  int unsigned hold_pev0;
  int unsigned n_tx_overflows;

  // Statistics.
  longint unsigned busy_entries;
  longint unsigned played_entries;
  bit in_window;
  longint unsigned win_busy;
  longint unsigned win_cycles;
  longint unsigned cmd_count[byte unsigned];
  byte unsigned cmd_seen[$];  // command cycles of this core cycle, for the cover points
  bit watch_on;
  int unsigned watch_col;
  watch_rec_t watch_log[$];
  longint unsigned dout_last_at[DIES_PER_CH];

  function new(int unsigned ch_i, virtual idn_phy_if vif_i, idn_nand_timing tm_i);
    ch  = ch_i;
    vif = vif_i;
    tm  = tm_i;
    for (int unsigned d = 0; d < DIES_PER_CH; d++) dies[d] = new(ch * DIES_PER_CH + d);
    trace_ch = -1;
    void'($value$plusargs("PHY_TRACE=%d", trace_ch));
    clear_timing();
  endfunction

  function void clear_timing();
    last_ca = -1;
    last_re = -1;
    for (int unsigned d = 0; d < DIES_PER_CH; d++) begin
      whr_armed[d]  = 0;
      din_armed[d]  = 0;
      wb_armed[d]   = 0;
      ccs_armed[d]  = 0;
      feat_armed[d] = 0;
      rr_armed[d]   = 0;
      clr_armed[d]  = 0;
      ar_armed[d]   = 0;
    end
    cle_q   = 0;
    ale_q   = 0;
    cle_die = -1;
    ale_die = -1;
  endfunction

  function void violation(string what, int unsigned die, longint gap, int unsigned min);
    timing_errors++;
    idn_dv_log::error(
        $sformatf("phy ch %0d die %0d: %s %0d cycles, register minimum %0d", ch, die, what, gap, min
        ));
  endfunction

  static function bit is_confirm(byte unsigned c);
    case (c)
      8'h30, 8'h31, 8'h32, 8'h3F, 8'h10, 8'h11, 8'h15, 8'hD0, 8'hD1, 8'hFF: return 1;
      default: return 0;
    endcase
  endfunction

  // +PHY_TRACE=<channel> prints every command, the address bytes and the data phases.
  int unsigned trace_din [DIES_PER_CH];
  int unsigned trace_dout[DIES_PER_CH];

  function void trace(int unsigned d, string what);
    if (int'(ch) != trace_ch) return;
    if (trace_din[d] != 0)
      $display(
          "%0t PHY ch %0d die %0d cycle %0d: %0d data in bytes", $time, ch, d, cycle, trace_din[d]
      );
    if (trace_dout[d] != 0)
      $display(
          "%0t PHY ch %0d die %0d cycle %0d: %0d data out bytes", $time, ch, d, cycle, trace_dout[d]
      );
    trace_din[d]  = 0;
    trace_dout[d] = 0;
    $display("%0t PHY ch %0d die %0d cycle %0d: %s", $time, ch, d, cycle, what);
  endfunction

  function void on_cmd(int unsigned d, byte unsigned c, longint c_at);
    trace(d, $sformatf("CMD %h (die rdy %0d sr %h)", c, dies[d].rdy(), dies[d].status()));
    if (last_ca >= 0 && c_at - last_ca < tm.t_wc) violation("t_wc", d, c_at - last_ca, tm.t_wc);
    last_ca = c_at;
    if (last_re >= 0 && c_at - last_re < tm.t_rhw) violation("t_rhw", d, c_at - last_re, tm.t_rhw);
    if (feat_armed[d]) begin
      if (c_at - feat_at[d] < tm.t_feat) violation("t_feat", d, c_at - feat_at[d], tm.t_feat);
      feat_armed[d] = 0;
    end
    if ((c == 8'h70 || c == 8'h78) && wb_armed[d]) begin
      if (c_at - confirm_at[d] < tm.t_wb) violation("t_wb", d, c_at - confirm_at[d], tm.t_wb);
      wb_armed[d] = 0;
    end
    if (is_confirm(
            c
        ) || (dies[d].suspend_defined &&
              (c == dies[d].suspend_opc || c == dies[d].resume_opc))) begin
      confirm_at[d] = c_at;
      wb_armed[d]   = 1;
    end
    if (c == 8'hE0) begin
      ccs_at[d] = c_at;
      ccs_armed[d] = 1;
      whr_armed[d] = 0;
    end else begin
      cmd_at[d] = c_at;
      whr_armed[d] = 1;
      ccs_armed[d] = 0;
    end
    addr_cmd[d]  = c;
    din_armed[d] = 0;
    cle_die      = int'(d);
    if (cmd_count.exists(c)) cmd_count[c]++;
    else cmd_count[c] = 1;
    cmd_seen.push_back(c);
    dies[d].cmd(c);
  endfunction

  function void on_addr(int unsigned d, byte unsigned a, longint c_at);
    trace(d, $sformatf("ADDR %h", a));
    if (last_ca >= 0 && c_at - last_ca < tm.t_wc) violation("t_wc", d, c_at - last_ca, tm.t_wc);
    last_ca = c_at;
    if (dies[d].enh_addr_open) begin
      // Read status enhanced: t_whr runs from its last address cycle.
      cmd_at[d] = c_at;
      whr_armed[d] = 1;
    end
    addr_at[d]   = c_at;
    din_armed[d] = 1;
    ale_die      = int'(d);
    dies[d].address(a);
  endfunction

  function void on_din(int unsigned d, byte unsigned v, longint c_at);
    trace_din[d]++;
    if (din_armed[d]) begin
      if (addr_cmd[d] == 8'h85) begin
        if (c_at - addr_at[d] < tm.t_ccs)
          violation("t_ccs (write)", d, c_at - addr_at[d], tm.t_ccs);
      end else begin
        if (c_at - addr_at[d] < tm.t_adl) violation("t_adl", d, c_at - addr_at[d], tm.t_adl);
      end
      din_armed[d] = 0;
    end
    dies[d].data_in(v);
    if (dies[d].feat_last_param) begin
      dies[d].feat_last_param = 0;
      feat_at[d] = c_at;
      feat_armed[d] = 1;
    end
  endfunction

  function bit on_dout(int unsigned d, longint c_at, longint unsigned due, output byte unsigned v);
    bit data_mode;
    bit driven;
    int unsigned plane_now;
    int unsigned col_now;
    data_mode = dies[d].is_data_mode();
    trace_dout[d]++;
    if (ccs_armed[d]) begin
      if (c_at - ccs_at[d] < tm.t_ccs) violation("t_ccs", d, c_at - ccs_at[d], tm.t_ccs);
      ccs_armed[d] = 0;
    end else if (whr_armed[d]) begin
      if (c_at - cmd_at[d] < tm.t_whr) violation("t_whr", d, c_at - cmd_at[d], tm.t_whr);
    end
    whr_armed[d] = 0;
    if (clr_armed[d]) begin
      n_clr_checked++;
      if (int'(tm.t_clr) + int'(tm.t_calh) > int'(tm.t_whr)) n_clr_binding++;
      if (c_at - cle_low_at[d] < tm.t_clr)
        violation("t_clr (CLE low to RE)", d, c_at - cle_low_at[d], tm.t_clr);
      clr_armed[d] = 0;
    end
    if (ar_armed[d]) begin
      n_ar_checked++;
      if (dies[d].out_mode == idn_nand_die::OUT_STATUS_ENH) n_ar_status_enh++;
      if (c_at - ale_low_at[d] < tm.t_ar)
        violation("t_ar (ALE low to RE)", d, c_at - ale_low_at[d], tm.t_ar);
      ar_armed[d] = 0;
    end
    if (data_mode && dies[d].became_ready) begin
      if (c_at - longint'(dies[d].ready_at) < tm.t_rr)
        violation("t_rr", d, c_at - longint'(dies[d].ready_at), tm.t_rr);
      dies[d].became_ready = 0;
    end
    last_re = c_at;
    plane_now = dies[d].plane_sel;
    col_now = dies[d].col;
    driven = dies[d].drive_out(v);
    if (!driven) begin
      rx_bytes_dropped++;
      return 0;
    end
    if (data_mode) dout_last_at[d] = due;
    if (watch_on && data_mode && col_now == watch_col) begin
      watch_rec_t r;
      r.die = d;
      r.plane = plane_now;
      r.col = col_now;
      r.at = due;
      r.at_time = $realtime + real'(due - cycle) * CORE_PERIOD_PS + CORE_PERIOD_PS / 2.0;
      r.on_pins = 0;
      watch_log.push_back(r);
    end
    return 1;
  endfunction

  function void play(phy_tx_t e);
    logic [DIES_PER_CH-1:0] sel;
    int unsigned d;
    bit strobes;
    longint c_at;
    c_at = longint'(cycle);
    played_entries++;
    sel = ~e.ce_n;
    if (e.ce_n != last_ce) begin
      last_ca = -1;
      last_ce = e.ce_n;
    end
    // CLE or ALE low after a command or address cycle: t_clr or t_ar starts for its die.
    if (cle_q && !e.cle && cle_die >= 0) begin
      cle_low_at[cle_die] = c_at;
      clr_armed[cle_die]  = 1;
      cle_die             = -1;
    end
    if (ale_q && !e.ale && ale_die >= 0) begin
      ale_low_at[ale_die] = c_at;
      ar_armed[ale_die]   = 1;
      ale_die             = -1;
    end
    cle_q   = e.cle;
    ale_q   = e.ale;
    strobes = (e.we != 0) || (e.re != 0);
    if (!strobes) return;
    busy_entries++;
    if (in_window) win_busy++;
    if ($countones(sel) != 1) begin
      idn_dv_log::error($sformatf("phy ch %0d: strobes with CE %b", ch, e.ce_n));
      return;
    end
    d = 0;
    for (int unsigned i = 0; i < DIES_PER_CH; i++) if (sel[i]) d = i;
    if (e.we != 0 && e.re != 0)
      idn_dv_log::error($sformatf("phy ch %0d: we and re in one entry", ch));
    if (e.cle && e.ale) idn_dv_log::error($sformatf("phy ch %0d: CLE and ALE together", ch));
    if (e.cle || e.ale) begin
      if ((e.we >> 1) != 0 || e.re != 0)
        idn_dv_log::error($sformatf("phy ch %0d: command or address cycle past beat 0", ch));
      if (e.we[0]) begin
        if (e.cle) on_cmd(d, e.dq[0], c_at);
        else on_addr(d, e.dq[0], c_at);
      end
      return;
    end
    if (e.we != 0) begin
      if (!e.dq_oe) idn_dv_log::error($sformatf("phy ch %0d: data in without dq_oe", ch));
      for (int unsigned b = 0; b < BEATS; b++) if (e.we[b]) on_din(d, e.dq[b], c_at);
    end
    if (e.re != 0) begin
      if (!e.dqs_gate) idn_dv_log::error($sformatf("phy ch %0d: read entry without dqs_gate", ch));
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (e.re[b]) begin
          rx_byte_t it;
          int unsigned n_watch;
          n_watch = watch_log.size();
          it.due = cycle + rx_latency;
          it.watch_idx = -1;
          if (on_dout(d, c_at, it.due, it.dq)) begin
            if (watch_log.size() > n_watch) it.watch_idx = int'(watch_log.size()) - 1;
            rxq.push_back(it);
          end
        end
      end
    end
  endfunction

  // Bytes due now (at most one cycle's worth counts for the pair mode).
  function bit rx_due();
    return rxq.size() != 0 && rxq[0].due <= cycle;
  endfunction

  // The receive bytes of this cycle: every due byte up to four, fewer when the split or
  // pause knob fires, none while held for the partner channel.
  function phy_rx_t next_rx();
    phy_rx_t     rx;
    int unsigned avail;
    int unsigned take;
    rx = '0;
    rx_delivered = 0;
    avail = 0;
    while (avail < BEATS && avail < rxq.size() && rxq[avail].due <= cycle) avail++;
    if (avail == 0) return rx;
    if (rx_pause_left != 0) begin
      rx_pause_left--;
      rx_pause_cycles++;
      return rx;
    end
    if (rx_pause_pct != 0 && ($urandom % 100) < rx_pause_pct) begin
      rx_pause_left = $urandom % rx_pause_max;
      rx_pause_cycles++;
      return rx;
    end
    if (rx_hold) return rx;
    take = avail;
    if (avail > 1 && rx_split_pct != 0 && ($urandom % 100) < rx_split_pct) begin
      take = 1 + $urandom % (avail - 1);
      rx_split_cycles++;
    end
    for (int unsigned k = 0; k < take; k++) begin
      rx_byte_t it;
      it = rxq.pop_front();
      rx.dq[k] = it.dq;
      rx.valid[k] = 1'b1;
      // A watched byte: record the rising edge at which the block takes it from phy_rx
      // (driven at this falling edge), whatever the receive-timing knobs did to it.
      if (it.watch_idx >= 0 && it.watch_idx < int'(watch_log.size())) begin
        watch_log[it.watch_idx].at_time = $realtime + CORE_PERIOD_PS / 2.0;
        watch_log[it.watch_idx].on_pins = 1;
      end
    end
    rx_delivered = 1;
    return rx;
  endfunction

  // The transmit-hold fault from cycle from_cycle to cycle to_cycle (exclusive): the FIFO
  // stalls, or with lose set the credits of the entries played meanwhile are lost. Its
  // statistics restart; hold_off ends the window and keeps them.
  function void hold_tx(longint unsigned from_cycle, longint unsigned to_cycle, bit lose);
    hold_from = from_cycle;
    hold_until = to_cycle;
    hold_lose = lose;
    hold_ended = 0;
    hold_owed_at_end = 0;
    hold_end_at = 0;
    hold_to_tmo = 0;
    n_hold_cycles = 0;
    n_hold_lost = 0;
  endfunction

  // The stall of hold_tx from cycle from_cycle until the cycle after the flush probe has
  // counted the channel's next PEV_TIMEOUT: the first held entry plays, and its credit comes
  // back, in that cycle.
  function void hold_to_timeout(longint unsigned from_cycle);
    hold_tx(from_cycle, 64'hFFFF_FFFF_FFFF_FFFF, 0);
    hold_to_tmo = 1;
    hold_pev0   = idn_dv_cfg_pkg::flush_pev_timeouts[ch];
  endfunction

  function void hold_off();
    hold_from   = 0;
    hold_until  = 0;
    hold_to_tmo = 0;
  endfunction

  function bit in_hold();
    return hold_until > hold_from && cycle >= hold_from && cycle < hold_until;
  endfunction

  // Entries holding a FIFO slot: not yet played, or played with their credit still owed.
  function int unsigned tx_held();
    return fifo.size() + credit_due.size();
  endfunction

  // One core cycle, at the falling edge: advance the dies, play one entry, return its
  // credit, drive the read bytes due now and the R/B pins.
  function void drive_cycle();
    bit credit;
    bit lost;
    bit stall;
    int unsigned held;
    phy_rx_t rx;
    logic [DIES_PER_CH-1:0] rb;
    cycle++;
    if (in_window) win_cycles++;
    for (int unsigned d = 0; d < DIES_PER_CH; d++) dies[d].tick(cycle);
    credit = 0;
    lost = 0;
    rx = '0;
    // The entry arriving now was pushed at the last rising edge, against the credits
    // driven up to the last falling edge: the slots held before this cycle's entry and
    // credit.
    held = tx_held();
    if (hold_to_tmo && idn_dv_cfg_pkg::flush_pev_timeouts[ch] != hold_pev0) begin
      hold_to_tmo = 0;
      hold_until  = cycle;
    end
    stall = in_hold() && !hold_lose;
    if (hold_until > hold_from && cycle == hold_until && !hold_ended) begin
      hold_ended = 1;
      hold_owed_at_end = held;
      hold_end_at = cycle;
    end
    if (!vif.rst_n) begin
      bus_reset();
    end else if (stall) begin
      // Stalled: nothing played, no credit returned, pushes still taken.
      if (held != 0) n_hold_cycles++;
      if (s_valid) push_entry(held);
      rx = next_rx();
    end else begin
      if (fifo.size() != 0) begin
        longint unsigned due;
        play(fifo.pop_front());
        due = cycle;
        if (tx_credit_delay_pct != 0 && ($urandom % 100) < tx_credit_delay_pct) begin
          due += 1 + $urandom % tx_credit_delay_max;
          tx_credits_delayed++;
        end
        if (credit_due.size() != 0 && due < credit_due[credit_due.size()-1])
          due = credit_due[credit_due.size()-1];
        credit_due.push_back(due);
      end
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        void'(credit_due.pop_front());
        credit = 1;
        // Credit loss (a fault knob): the entry is played, its credit never returned.
        if (drop_credits != 0) begin
          credit = 0;
          lost   = 1;
          drop_credits--;
          n_credits_dropped++;
        end else if (in_hold()) begin
          credit = 0;
          lost   = 1;
          n_hold_lost++;
        end
      end
      if (s_valid) push_entry(held);
      rx = next_rx();
    end
    for (int unsigned d = 0; d < DIES_PER_CH; d++) begin
      case (rb_force[d])
        RB_STUCK_LOW: rb[d] = 1'b0;
        RB_STUCK_HIGH: rb[d] = 1'b1;
        default: rb[d] = dies[d].rdy();
      endcase
    end
    idn_dv_cfg_pkg::phy_tx_held[ch] = tx_held();
    idn_dv_cfg_pkg::phy_cycle[ch]   = cycle;
    vif.credit <= credit;
    vif.credit_lost <= lost;
    vif.rx <= rx;
    vif.rb_n <= rb;
  endfunction

  // An entry pushed with held slots taken: the FIFO has room for phy_tx_credits entries.
  // Every overflow is counted (n_tx_overflows); the first MAX_OVERFLOW_ERRORS of the
  // channel are reported as errors, which fails the test, so that later checks stay
  // readable.
  localparam int unsigned MAX_OVERFLOW_ERRORS = 4;
  function void push_entry(int unsigned held);
    if (held >= CFG.phy_tx_credits) begin
      n_tx_overflows++;
      if (n_tx_overflows <= MAX_OVERFLOW_ERRORS)
        idn_dv_log::error($sformatf(
                          "phy ch %0d: transmit FIFO overflow: push with %0d of %0d entries held",
                          ch,
                          held,
                          CFG.phy_tx_credits
                          ));
    end
    fifo.push_back(s_tx);
  endfunction

  // The PHY's state at a reset of the block: transmit FIFO, owed credits and receive queue
  // dropped (also used when the block is reset through its host-domain reset alone).
  function void bus_reset();
    fifo.delete();
    rxq.delete();
    credit_due.delete();
    clear_timing();
    s_valid = 0;
  endfunction

  // Just after the falling edge: the entry the block pushes at the next rising edge.
  function void sample_cycle();
    s_valid = (vif.tx_valid === 1'b1) && vif.rst_n;
    s_tx = vif.tx;
  endfunction

  function void init_pins();
    vif.credit <= 1'b0;
    vif.credit_lost <= 1'b0;
    vif.rx <= '0;
    vif.rb_n <= '1;
  endfunction
endclass
