// idn_seq_die_poll: busy wait of one die: status polling, R/B, its cross-check with the
// status register, and the operation time-out. Started when a confirm phase has been
// accepted, it polls status (70h, t_whr, status byte, t_rhw, CE_OFF) every poll_interval
// cycles until SR_RDY (first poll: t_rst after FFh, t_rcbsy / t_cbsy after a cache
// command); with bp_i BP_CEND it waits for SR_ARDY by polling only. Where R/B is wired and
// trusted (rb_wired or poll_rb, the die's rb_fault bit clear), R/B low or a not-ready poll
// proves the confirm ran; then it waits for R/B high, reading the status once more when
// SR_FAIL is needed. The first poll is the status read of a die whose R/B showed ready at
// its first sample; a busy answer while R/B never showed busy (or after R/B high) is an R/B
// fault, and so is a ready answer to the status read made, while R/B still shows busy,
// before a time-out ends a wait on R/B: rb_fault_o pulses and the wait goes on by polling.
// Two time-out counters (the operation, a preempting read) count ticks of the channel's
// prescaler (tick_i, idn_seq_pkg::TMO_TICK_LOG2); the operation's holds while the read
// runs. A byte that comes after its poll timed out is dropped. With enh_i it reads each
// plane's status with 78h and reports FAIL and FAILC per plane with ready_o. With
// start_rdy_i the byte already read (start_sr_i) is the result: ready_o the cycle after.
// confirm_seen_o: a status byte, R/B low (trusted) or a PEV_TIMEOUT of read bytes owed
// (PEV_DATA_BYTES_OWED) while this wait's status byte is owed.
// Latency: ready_o one cycle after the ready status byte (or R/B) is seen.
// Handshakes: start_i, leave_i, flush_i one-cycle requests; ready_o, timeout_o, rb_fault_o
// one-cycle results; bus_req_o with pop_fire_i as in idn_seq_die_ctx.
module idn_seq_die_poll #(
    parameter idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           CHANNEL  = 0,
    parameter int unsigned           LDIE     = 0,
    parameter type                   phy_op_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Control from the phase sequencer
    input logic start_i,  // busy wait begins
    input logic load_i,  // with start_i: load the time-out of bp_i
    input idn_seq_pkg::busy_e bp_i,  // with start_i: what the die is busy with
    input logic erase_i,  // with start_i: the program or erase is an erase
    input logic enh_i,  // with start_i: read each plane's status with 78h, no busy wait
    input logic [1:0][23:0] row_i,  // row address of each plane, for 78h
    input logic pre_i,  // the wait belongs to the preempting read
    input logic need_sr_i,  // a final status byte is needed (SR_FAIL)
    input logic start_rdy_i,  // with start_i: start_sr_i, already read, shows ready
    input logic [7:0] start_sr_i,
    input logic tick_i,  // time-out prescaler tick of the channel
    input logic leave_i,  // stop waiting (suspend); with can_leave_o
    input logic flush_i,  // channel reset: abandon the wait; with can_abandon_o
    input logic abort_i,  // channel flush: a poll phase on the bus or its byte is dropped
    output logic can_leave_o,
    output logic can_abandon_o,
    // Results
    output logic ready_o,
    output logic [7:0] sr_o,
    output logic timeout_o,
    output logic busy_seen_o,  // the die is first seen busy in this wait (the confirm ran)
    output logic confirm_seen_o,  // an event of this wait proves its confirm ran (pulse)
    output logic [1:0] pf_o,  // with ready_o after enh_i: FAIL of plane 0, plane 1
    output logic [1:0] pfc_o,  // with ready_o after enh_i: FAILC of plane 0, plane 1
    // R/B cross-check: R/B disagreed with the status (pulse); R/B is trusted (level)
    output logic rb_fault_o,
    output logic rb_use_o,
    // Bus
    output logic bus_req_o,
    input logic pop_fire_i,
    output phy_op_t pop_o,
    // Status events and R/B of this die
    input logic evt_status_valid_i,
    input logic [7:0] evt_status_i,
    input logic evt_tmo_bytes_i,  // PEV_TIMEOUT on this die's op with read bytes owed
    input logic rb_i
);

  import idn_enc_pkg::*;

  localparam int unsigned WAIT_BITS = 16;
  localparam int unsigned TICK_LOG2 = idn_seq_pkg::TMO_TICK_LOG2;
  localparam int unsigned TICK_BITS = idn_seq_pkg::TMO_TICK_BITS;
  localparam int unsigned EXTRA_BITS = idn_seq_pkg::TMO_EXTRA_BITS;
  localparam int unsigned TMO_BITS = idn_seq_pkg::TMO_REG_BITS;
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned GDIE = CHANNEL * CFG.dies_per_channel + LDIE;
  // Extra ticks after the whole ticks of a time-out: the first tick may come one cycle
  // after the load, and a remainder rounds up.
  localparam logic [EXTRA_BITS-1:0] EXTRA_EVEN = EXTRA_BITS'(1);
  localparam logic [EXTRA_BITS-1:0] EXTRA_REM = EXTRA_BITS'(2);
  // After a not-ready status in R/B mode, R/B is trusted after this many cycles (the
  // two-flop synchronizer and the event path are shorter).
  localparam logic [WAIT_BITS-1:0] RB_GUARD = WAIT_BITS'(4);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_poll: invalid configuration");
  end
  if (CHANNEL >= CFG.num_channels) begin : gen_channel_check
    $error("idn_seq_die_poll: CHANNEL out of range");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_poll: phy_op_t must be overridden");
  end
  if (LDIE >= CFG.dies_per_channel || GDIE >= $bits(regs_i.rb_fault)) begin : gen_die_check
    $error("idn_seq_die_poll: LDIE out of range");
  end
  if (TICK_LOG2 == 0 || TICK_LOG2 >= TMO_BITS) begin : gen_tick_check
    $error("idn_seq_die_poll: TMO_TICK_LOG2 out of range");
  end

  typedef enum logic [3:0] {
    PL_IDLE,   // no busy wait
    PL_WAIT,   // off the bus: poll interval, R/B, time-out
    PL_CMD,    // 70h, or 78h
    PL_ROW,    // 78h: the plane's row address, 3 cycles
    PL_WHR,    // t_whr
    PL_STAT,   // status byte
    PL_RHW,    // t_rhw
    PL_CEOFF,  // end of the poll phase
    PL_RESULT  // status byte back from the adapter
  } poll_e;

  poll_e                  state_q;
  poll_e                  state_d;
  logic  [ WAIT_BITS-1:0] wait_q;
  logic  [ WAIT_BITS-1:0] wait_d;
  logic                   rb_armed_q;  // a not-ready status proved the confirm executed
  logic                   rb_armed_d;
  logic                   stat_pend_q;
  logic                   stat_owed_q;  // a status byte of a timed-out poll is still to come
  logic                   stat_drop;
  logic                   stat_await;  // the poll's status read is handed over, its byte owed
  logic  [           7:0] stat_byte_q;
  // Time-out counts in ticks: whole ticks, then the extra ticks (counted first).
  logic  [ TICK_BITS-1:0] tmo_main_q;
  logic  [EXTRA_BITS-1:0] tmo_main_x_q;
  logic  [ TICK_BITS-1:0] tmo_pre_q;
  logic  [EXTRA_BITS-1:0] tmo_pre_x_q;
  logic                   tmo_expired;
  logic                   tmo_count;  // the running count takes a tick
  logic  [ TICK_BITS-1:0] tmo_run;  // the running count
  logic  [EXTRA_BITS-1:0] tmo_run_x;
  logic  [ TICK_BITS-1:0] tmo_run_d;
  logic  [EXTRA_BITS-1:0] tmo_run_x_d;
  logic                   tmo_reload;  // the status read before a time-out: timeout_misc
  logic  [  TMO_BITS-1:0] tmo_load_val;
  logic  [ TICK_BITS-1:0] tmo_load_ticks;
  logic  [EXTRA_BITS-1:0] tmo_load_x;
  // R/B cross-check.
  logic                   rb_use;  // R/B wired for the channel and trusted for this die
  logic                   rb_bad_q;  // an R/B fault of this die, until the register shows it
  logic                   rb_low_q;  // R/B seen low (busy) in this wait
  logic                   rb_low_now;
  logic                   rb_chk_q;  // this status read follows R/B high
  logic                   rb_chk_d;
  logic                   tmo_chk_q;  // this status read comes before a time-out on R/B
  logic                   tmo_chk_d;
  logic                   fault_high;  // status busy while R/B shows ready
  logic                   fault_low;  // status ready while R/B shows busy at the time-out
  logic                   rb_fault_q;
  logic                   stat_take;
  logic                   rb_wait;
  logic                   rb_mode;  // completion by R/B on this channel
  logic                   enh_q;  // per-plane status reads with 78h
  logic                   enh_d;
  logic                   enh_p_q;  // plane of the 78h read
  logic                   enh_p_d;
  logic                   pf0_q;  // FAIL of plane 0 from its 78h read
  logic                   pfc0_q;  // FAILC of plane 0 from its 78h read
  logic                   ardy_q;  // ready is SR_ARDY (the array), not SR_RDY
  logic                   ardy_d;
  logic                   rdy_bit;  // the ready bit of the status byte for this wait
  logic  [           1:0] ra_q;  // row address cycle of 78h
  logic  [           1:0] ra_d;

  // The time-out of the wait and the cycles from the confirm to the first poll: t_rst
  // after FFh, the cache busy times after a cache command, the poll interval otherwise. A
  // wait for the array (SR_ARDY) follows the last 15h of a cache program sequence.
  logic  [  TMO_BITS-1:0] tmo_value;
  logic  [ WAIT_BITS-1:0] first_wait;
  logic                   ardy_start;

  assign ardy_start = (bp_i == idn_seq_pkg::BP_CEND);

  always_comb begin : timeout_value
    unique case (bp_i)
      idn_seq_pkg::BP_READ, idn_seq_pkg::BP_CACHE: tmo_value = regs_i.timeout_read;
      idn_seq_pkg::BP_PE, idn_seq_pkg::BP_CPROG, idn_seq_pkg::BP_CEND:
      tmo_value = erase_i ? regs_i.timeout_erase : regs_i.timeout_prog;
      default: tmo_value = regs_i.timeout_misc;
    endcase
  end

  always_comb begin : first_poll_wait
    unique case (bp_i)
      idn_seq_pkg::BP_RESET, idn_seq_pkg::BP_RECOVER: first_wait = regs_i.t_rst;
      idn_seq_pkg::BP_CACHE:                          first_wait = regs_i.t_rcbsy;
      idn_seq_pkg::BP_CPROG:                          first_wait = regs_i.t_cbsy;
      default:                                        first_wait = regs_i.poll_interval;
    endcase
  end

  assign tmo_run = pre_i ? tmo_pre_q : tmo_main_q;
  assign tmo_run_x = pre_i ? tmo_pre_x_q : tmo_main_x_q;
  assign tmo_expired = (tmo_run == '0) && (tmo_run_x == '0);
  assign can_leave_o = (state_q == PL_WAIT) && !tmo_expired;
  // Off the bus: in the wait, or after the poll phase (its byte is then dropped).
  assign can_abandon_o = (state_q == PL_WAIT) || (state_q == PL_RESULT);
  assign stat_take = (state_q == PL_RESULT) && stat_pend_q;
  assign stat_drop = evt_status_valid_i && stat_owed_q;
  assign rb_use        = (regs_i.poll_rb || regs_i.rb_wired[CHANNEL]) &&
                         !regs_i.rb_fault[GDIE] && !rb_bad_q;
  assign rb_mode = rb_use && !ardy_q;
  assign rdy_bit = ardy_q ? stat_byte_q[SR_ARDY] : stat_byte_q[SR_RDY];
  assign busy_seen_o = rb_armed_d && !rb_armed_q && !flush_i && (state_q != PL_IDLE);
  // The adapter executes a die's ops in order, so each of these follows the confirm on the
  // bus: a status byte of this wait's poll, R/B low where trusted, or the adapter's
  // time-out of read bytes strobed on the PHY interface while the byte of this wait's
  // status read (POP_STATUS handed over) is owed: the PHY had taken the confirm before the
  // status read's strobe, and it plays every entry it takes. A time-out of transmit
  // credits proves nothing: the confirm may still be in the adapter, which the flush drops.
  assign stat_await = (state_q == PL_RHW) || (state_q == PL_CEOFF) ||
                      ((state_q == PL_RESULT) && !stat_pend_q);
  assign confirm_seen_o = (state_q != PL_IDLE) &&
                          (stat_take || (rb_mode && !rb_i) || (evt_tmo_bytes_i && stat_await));
  assign rb_wait = rb_mode && rb_armed_q && (wait_q == '0);
  assign sr_o = stat_byte_q;
  assign rb_use_o = rb_use;

  // Status byte latched until the poll result is taken; the byte of a timed-out poll is
  // dropped when it comes (the adapter returns status bytes in poll order). A wait started
  // with a byte already read (a suspend that found the die suspended) takes that byte.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_pend_q <= 1'b0;
      stat_byte_q <= '0;
    end else if (evt_status_valid_i && !stat_drop) begin
      stat_pend_q <= 1'b1;
      stat_byte_q <= evt_status_i;
    end else if (start_i && start_rdy_i) begin
      stat_pend_q <= 1'b1;
      stat_byte_q <= start_sr_i;
    end else if (stat_take) begin
      stat_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_owed_q <= 1'b0;
    end else if (stat_drop || abort_i) begin
      stat_owed_q <= 1'b0;
    end else if ((state_q == PL_RESULT) && !stat_pend_q && (tmo_expired || flush_i)) begin
      stat_owed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Time-out counters, in prescaler ticks. A load takes the register's whole ticks and one
  // extra tick, two with a remainder, and a wait that goes on with a held count takes one
  // more (no wait ends before its register's cycles of its own); the running wait counts
  // the extra ticks first, then the whole ticks; the other holds.
  // ---------------------------------------------------------------------------------------
  assign tmo_reload = (state_q == PL_WAIT) && tmo_expired && rb_mode && rb_armed_q && !tmo_chk_q;
  assign tmo_load_val = tmo_reload ? regs_i.timeout_misc : tmo_value;
  assign tmo_load_ticks = tmo_load_val[TMO_BITS-1:TICK_LOG2];
  assign tmo_load_x = (tmo_load_val[TICK_LOG2-1:0] != '0) ? EXTRA_REM : EXTRA_EVEN;
  assign tmo_count = tick_i && (state_q != PL_IDLE) && !tmo_expired;

  always_comb begin : timeout_count
    tmo_run_d   = tmo_run;
    tmo_run_x_d = tmo_run_x;
    if ((start_i && load_i) || tmo_reload) begin
      tmo_run_d   = tmo_load_ticks;
      tmo_run_x_d = tmo_load_x;
    end else if (start_i && (tmo_run_x != '1)) begin
      // A held count goes on: one more tick, the next one may come at once.
      tmo_run_x_d = tmo_run_x + 1'b1;
    end else if (tmo_count && (tmo_run_x != '0)) begin
      tmo_run_x_d = tmo_run_x - 1'b1;
    end else if (tmo_count) begin
      tmo_run_d = tmo_run - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_main_q   <= '0;
      tmo_main_x_q <= '0;
      tmo_pre_q    <= '0;
      tmo_pre_x_q  <= '0;
    end else if (pre_i) begin
      tmo_pre_q   <= tmo_run_d;
      tmo_pre_x_q <= tmo_run_x_d;
    end else begin
      tmo_main_q   <= tmo_run_d;
      tmo_main_x_q <= tmo_run_x_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // R/B cross-check. A status byte that shows the die busy while R/B has not shown it busy
  // in this wait, or that was read because R/B showed ready, means R/B stuck high; a ready
  // byte read before a time-out while R/B still shows busy means R/B stuck low. Either is
  // an R/B fault: the wait goes on by polling, and the die's R/B is not used again while
  // its rb_fault bit is set (rb_bad_q covers the cycles until the register shows it).
  // ---------------------------------------------------------------------------------------
  assign rb_low_now = rb_low_q || !rb_i;
  assign fault_high = stat_take && !enh_q && !rdy_bit && rb_mode && (rb_chk_q || !rb_low_now);
  assign fault_low  = stat_take && !enh_q && rdy_bit && rb_mode && tmo_chk_q && !rb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_low_q <= 1'b0;
    end else if (start_i) begin
      rb_low_q <= 1'b0;
    end else if ((state_q != PL_IDLE) && !rb_i) begin
      rb_low_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_bad_q <= 1'b0;
    end else if (fault_high || fault_low) begin
      rb_bad_q <= 1'b1;
    end else if (regs_i.rb_fault[GDIE]) begin
      rb_bad_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_fault_q <= 1'b0;
    end else begin
      rb_fault_q <= fault_high || fault_low;
    end
  end

  assign rb_fault_o = rb_fault_q;

  // ---------------------------------------------------------------------------------------
  // Next state. In PL_WAIT: time-out first (on R/B: the status read before it), then leave
  // (suspend), then R/B, then the poll.
  // ---------------------------------------------------------------------------------------
  always_comb begin : next_state
    state_d    = state_q;
    wait_d     = wait_q;
    rb_armed_d = rb_armed_q;
    rb_chk_d   = rb_chk_q;
    tmo_chk_d  = tmo_chk_q;
    enh_d      = enh_q;
    enh_p_d    = enh_p_q;
    ra_d       = ra_q;
    ardy_d     = ardy_q;
    ready_o    = 1'b0;
    timeout_o  = 1'b0;
    unique case (state_q)
      PL_IDLE: begin
        rb_chk_d  = 1'b0;
        tmo_chk_d = 1'b0;
        if (start_i && start_rdy_i) begin
          state_d = PL_RESULT;
          enh_d   = 1'b0;
          ardy_d  = 1'b0;
        end else if (start_i && enh_i) begin
          state_d = PL_CMD;
          enh_d   = 1'b1;
          enh_p_d = 1'b0;
          ardy_d  = 1'b0;
        end else if (start_i) begin
          state_d    = PL_WAIT;
          wait_d     = first_wait;
          rb_armed_d = 1'b0;
          enh_d      = 1'b0;
          ardy_d     = ardy_start;
        end
      end
      PL_WAIT: begin
        if (tmo_reload) begin
          // A wait on R/B times out only when the status says busy too; that status read
          // is bounded by timeout_misc.
          state_d   = PL_CMD;
          rb_chk_d  = 1'b0;
          tmo_chk_d = 1'b1;
        end else if (tmo_expired) begin
          state_d   = PL_IDLE;
          timeout_o = 1'b1;
        end else if (leave_i) begin
          state_d = PL_IDLE;
        end else if (rb_wait) begin
          if (rb_i && need_sr_i) begin
            state_d  = PL_CMD;
            rb_chk_d = 1'b1;
          end else if (rb_i) begin
            state_d = PL_IDLE;
            ready_o = 1'b1;
          end
        end else if (rb_mode && !rb_armed_q && !rb_i) begin
          // The die is busy: the confirm has run; R/B high now means ready.
          rb_armed_d = 1'b1;
          wait_d     = RB_GUARD;
        end else if (wait_q == '0) begin
          state_d  = PL_CMD;
          rb_chk_d = 1'b0;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end
      PL_CMD: begin
        if (pop_fire_i) begin
          state_d = enh_q ? PL_ROW : PL_WHR;
          ra_d    = '0;
        end
      end
      PL_ROW: begin
        if (pop_fire_i) begin
          ra_d = ra_q + 1'b1;
          if (ra_q == 2'd2) begin
            state_d = PL_WHR;
          end
        end
      end
      PL_WHR:   if (pop_fire_i) state_d = PL_STAT;
      PL_STAT:  if (pop_fire_i) state_d = PL_RHW;
      PL_RHW:   if (pop_fire_i) state_d = PL_CEOFF;
      PL_CEOFF: if (pop_fire_i) state_d = PL_RESULT;
      PL_RESULT: begin
        if (!stat_pend_q && tmo_expired) begin
          state_d   = PL_IDLE;
          timeout_o = 1'b1;
        end else if (stat_pend_q && enh_q && !enh_p_q) begin
          state_d = PL_CMD;
          enh_p_d = 1'b1;
        end else if (stat_pend_q && enh_q) begin
          state_d = PL_IDLE;
          ready_o = 1'b1;
        end else if (stat_pend_q && rdy_bit) begin
          state_d = PL_IDLE;
          ready_o = 1'b1;
        end else if (stat_pend_q && (tmo_expired || tmo_chk_q)) begin
          // Not ready after the count ran out (or at the status read before a time-out on
          // R/B): the time-out is reported with this byte, so a channel reset that asks to
          // abandon the wait in this cycle does not hide it.
          state_d   = PL_IDLE;
          timeout_o = 1'b1;
        end else if (fault_high) begin
          // R/B showed ready while the die is busy: poll from now on.
          state_d    = PL_WAIT;
          rb_armed_d = 1'b1;
          wait_d     = regs_i.poll_interval;
        end else if (stat_pend_q) begin
          state_d    = PL_WAIT;
          rb_armed_d = 1'b1;
          wait_d     = rb_mode ? RB_GUARD : regs_i.poll_interval;
        end
      end
      default:  state_d = PL_IDLE;
    endcase
    // A poll cut by a channel flush (its ops or its byte dropped) is sent again.
    if (abort_i && (state_q != PL_IDLE) && (state_q != PL_WAIT) &&
        !((state_q == PL_RESULT) && stat_pend_q)) begin
      state_d = PL_WAIT;
      wait_d  = regs_i.poll_interval;
      enh_p_d = 1'b0;
    end
    if (flush_i) begin
      state_d = PL_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= PL_IDLE;
      wait_q     <= '0;
      rb_armed_q <= 1'b0;
      rb_chk_q   <= 1'b0;
      tmo_chk_q  <= 1'b0;
      enh_q      <= 1'b0;
      enh_p_q    <= 1'b0;
      ra_q       <= '0;
      ardy_q     <= 1'b0;
    end else begin
      state_q    <= state_d;
      wait_q     <= wait_d;
      rb_armed_q <= rb_armed_d;
      rb_chk_q   <= rb_chk_d;
      tmo_chk_q  <= tmo_chk_d;
      enh_q      <= enh_d;
      enh_p_q    <= enh_p_d;
      ra_q       <= ra_d;
      ardy_q     <= ardy_d;
    end
  end

  // FAIL and FAILC of plane 0, kept while plane 1 is read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf0_q  <= 1'b0;
      pfc0_q <= 1'b0;
    end else if (stat_take && enh_q && !enh_p_q) begin
      pf0_q  <= stat_byte_q[SR_FAIL];
      pfc0_q <= stat_byte_q[SR_FAILC];
    end
  end

  assign pf_o  = {stat_byte_q[SR_FAIL], pf0_q};
  assign pfc_o = {stat_byte_q[SR_FAILC], pfc0_q};

  // Poll phase ops.
  always_comb begin
    pop_o     = '0;
    pop_o.die = LDIE_BITS'(LDIE);
    bus_req_o = 1'b1;
    unique case (state_q)
      PL_CMD: begin
        pop_o.kind = POP_CMD;
        pop_o.byte_val = 8'(enh_q ? OPC_READ_STATUS_ENH : OPC_READ_STATUS);
      end
      PL_ROW: begin
        pop_o.kind     = POP_ADDR;
        pop_o.byte_val = row_i[enh_p_q][8*ra_q+:8];
      end
      PL_WHR: begin
        // t_whr from the command (70h) or the last address cycle (78h); the adapter holds
        // the status read strobe until CLE has been low t_clr entries and ALE t_ar
        // (idn_phy_tx_timing), after the t_calh hold entries of that cycle.
        pop_o.kind        = POP_WAIT;
        pop_o.wait_cycles = regs_i.t_whr;
      end
      PL_STAT: begin
        pop_o.kind = POP_STATUS;
        pop_o.len  = 16'(1);
      end
      PL_RHW: begin
        pop_o.kind        = POP_WAIT;
        pop_o.wait_cycles = regs_i.t_rhw;
      end
      PL_CEOFF: begin
        pop_o.kind = POP_CE_OFF;
      end
      default: begin
        pop_o.kind = POP_WAIT;
        bus_req_o  = 1'b0;
      end
    endcase
  end

  // Register fields the poller does not use.
  logic unused_regs;
  assign unused_regs = ^regs_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_start_only_when_idle :
  assert property (@(posedge clk_i) start_i |-> (state_q == PL_IDLE));
  assert_leave_only_when_allowed :
  assert property (@(posedge clk_i) leave_i |-> can_leave_o);
  assert_one_status_in_flight :
  assert property (@(posedge clk_i) evt_status_valid_i |-> !stat_pend_q);
  assert_start_not_with_flush :
  assert property (@(posedge clk_i) flush_i |-> !start_i);
  assert_abandon_only_when_allowed :
  assert property (@(posedge clk_i) flush_i |-> can_abandon_o);
  assert_bus_req_held_until_fire :
  assert property (@(posedge clk_i)
    (bus_req_o && !pop_fire_i && !abort_i) |=> (bus_req_o && $stable(
      pop_o
  )));
  assert_start_with_a_ready_byte_only :
  assert property (@(posedge clk_i) start_rdy_i |-> (start_i && start_sr_i[SR_RDY] && !enh_i));
  assert_ready_on_rb_only_while_trusted :
  assert property (@(posedge clk_i) (ready_o && (state_q == PL_WAIT)) |-> rb_mode);
  assert_wait_on_rb_times_out_after_a_status_read :
  assert property (@(posedge clk_i)
    (timeout_o && (state_q == PL_WAIT) && rb_mode && rb_armed_q) |-> tmo_chk_q);
  assert_rb_fault_only_where_rb_is_used :
  assert property (@(posedge clk_i) (fault_high || fault_low) |-> (rb_use && !enh_q));
  assert_rb_fault_is_a_pulse :
  assert property (@(posedge clk_i) rb_fault_o |=> !rb_fault_o);

  // A wait (other than the per-plane status reads) ends ready only after an event that
  // proves its confirm ran.
  logic sim_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_seen_q <= 1'b0;
    end else if (start_i) begin
      sim_seen_q <= 1'b0;
    end else if (confirm_seen_o) begin
      sim_seen_q <= 1'b1;
    end
  end

  assert_ready_after_confirm_seen :
  assert property (@(posedge clk_i) (ready_o && !enh_q) |-> (sim_seen_q || confirm_seen_o));

  // No wait times out before its register's cycles: the cycles each count has run (busy
  // wait cycles, as the count runs) since its load, against the value loaded.
  logic [  TMO_BITS:0] sim_cyc_q[2];
  logic [TMO_BITS-1:0] sim_val_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_cyc_q <= '{default: '0};
      sim_val_q <= '{default: '0};
    end else if ((start_i && load_i) || tmo_reload) begin
      sim_cyc_q[pre_i] <= '0;
      sim_val_q[pre_i] <= tmo_load_val;
    end else if ((state_q != PL_IDLE) && !sim_cyc_q[pre_i][TMO_BITS]) begin
      sim_cyc_q[pre_i] <= sim_cyc_q[pre_i] + 1'b1;
    end
  end

  assert_no_timeout_before_its_cycles :
  assert property (@(posedge clk_i)
    (timeout_o && tmo_expired) |-> (sim_cyc_q[pre_i] >= (TMO_BITS + 1)'(sim_val_q[pre_i])));
`endif

endmodule
