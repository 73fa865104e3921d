// idn_seq_die_poll: busy wait of one die: status polling, R/B and the operation time-out.
// Started when a confirm phase (30h, 10h, D0h, FFh, suspend, resume, set features) has been
// accepted, it polls status (70h, t_whr, status byte, t_rhw, CE_OFF) every poll_interval
// cycles until SR_RDY (the first poll a wait after the confirm: t_rst after FFh,
// t_rcbsy after a cache read command, t_cbsy after a cache program confirm). Started with
// bp_i BP_CEND (the end of a cache program chain) it waits for SR_ARDY, by polling only: R/B
// shows the cache register, not the array. Where R/B is wired (rb_wired of the
// channel, or poll_rb), R/B low or a not-ready status proves that the confirm ran in the
// adapter; then it waits for R/B high instead of polling, and reads the status once more
// when the caller needs SR_FAIL. R/B high alone proves nothing (the adapter may not have run
// the confirm yet), so a die busy too briefly to be seen low is found by the first poll.
// Two time-out counters: one for the die's operation, one for a preempting read; the
// operation's count holds while the read runs. Every wait is bounded by the running count
// (ready, R/B, the status byte of a poll); a byte that comes after its poll timed out is
// dropped. Started with enh_i, it reads the status of each plane of a two-plane program or
// erase with 78h and the plane's row (read status enhanced) instead, and reports the FAIL
// and FAILC bits of each plane with ready_o.
// Latency: ready_o one cycle after the ready status byte (or R/B) is seen.
// Handshakes: start_i, leave_i, flush_i one-cycle requests; ready_o, timeout_o one-cycle
// results; bus_req_o with pop_fire_i as in idn_seq_die_ctx.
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
    output logic [1:0] pf_o,  // with ready_o after enh_i: FAIL of plane 0, plane 1
    output logic [1:0] pfc_o,  // with ready_o after enh_i: FAILC of plane 0, plane 1
    // Bus
    output logic bus_req_o,
    input logic pop_fire_i,
    output phy_op_t pop_o,
    // Status events and R/B of this die
    input logic evt_status_valid_i,
    input logic [7:0] evt_status_i,
    input logic rb_i
);

  import idn_enc_pkg::*;

  localparam int unsigned WAIT_BITS = 16;
  localparam int unsigned TMO_BITS = 32;
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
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

  poll_e                 state_q;
  poll_e                 state_d;
  logic  [WAIT_BITS-1:0] wait_q;
  logic  [WAIT_BITS-1:0] wait_d;
  logic                  rb_armed_q;  // a not-ready status proved the confirm executed
  logic                  rb_armed_d;
  logic                  stat_pend_q;
  logic                  stat_owed_q;  // a status byte of a timed-out poll is still to come
  logic                  stat_drop;
  logic  [          7:0] stat_byte_q;
  logic  [ TMO_BITS-1:0] tmo_main_q;
  logic  [ TMO_BITS-1:0] tmo_pre_q;
  logic                  tmo_expired;
  logic                  stat_take;
  logic                  rb_wait;
  logic                  rb_mode;  // completion by R/B on this channel
  logic                  enh_q;  // per-plane status reads with 78h
  logic                  enh_d;
  logic                  enh_p_q;  // plane of the 78h read
  logic                  enh_p_d;
  logic                  pf0_q;  // FAIL of plane 0 from its 78h read
  logic                  pfc0_q;  // FAILC of plane 0 from its 78h read
  logic                  ardy_q;  // ready is SR_ARDY (the array), not SR_RDY
  logic                  ardy_d;
  logic                  rdy_bit;  // the ready bit of the status byte for this wait
  logic  [          1:0] ra_q;  // row address cycle of 78h
  logic  [          1:0] ra_d;

  // The time-out of the wait and the cycles from the confirm to the first poll: t_rst
  // after FFh, the cache busy times after a cache command, the poll interval otherwise. A
  // wait for the array (SR_ARDY) follows the last 15h of a cache program sequence.
  logic  [ TMO_BITS-1:0] tmo_value;
  logic  [WAIT_BITS-1:0] first_wait;
  logic                  ardy_start;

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

  assign tmo_expired   = pre_i ? (tmo_pre_q == '0) : (tmo_main_q == '0);
  assign can_leave_o   = (state_q == PL_WAIT) && !tmo_expired;
  // Off the bus: in the wait, or after the poll phase (its byte is then dropped).
  assign can_abandon_o = (state_q == PL_WAIT) || (state_q == PL_RESULT);
  assign stat_take     = (state_q == PL_RESULT) && stat_pend_q;
  assign stat_drop     = evt_status_valid_i && stat_owed_q;
  assign rb_mode       = (regs_i.poll_rb || regs_i.rb_wired[CHANNEL]) && !ardy_q;
  assign rdy_bit       = ardy_q ? stat_byte_q[SR_ARDY] : stat_byte_q[SR_RDY];
  assign busy_seen_o   = rb_armed_d && !rb_armed_q && !flush_i && (state_q != PL_IDLE);
  assign rb_wait       = rb_mode && rb_armed_q && (wait_q == '0);
  assign sr_o          = stat_byte_q;

  // Status byte latched until the poll result is taken; the byte of a timed-out poll is
  // dropped when it comes (the adapter returns status bytes in poll order).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_pend_q <= 1'b0;
      stat_byte_q <= '0;
    end else if (evt_status_valid_i && !stat_drop) begin
      stat_pend_q <= 1'b1;
      stat_byte_q <= evt_status_i;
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

  // Time-out counters: the running wait counts down; the other holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_main_q <= '0;
      tmo_pre_q  <= '0;
    end else if (start_i && load_i) begin
      if (pre_i) begin
        tmo_pre_q <= tmo_value;
      end else begin
        tmo_main_q <= tmo_value;
      end
    end else if ((state_q != PL_IDLE) && !tmo_expired) begin
      if (pre_i) begin
        tmo_pre_q <= tmo_pre_q - 1'b1;
      end else begin
        tmo_main_q <= tmo_main_q - 1'b1;
      end
    end
  end

  // Next state. In PL_WAIT: time-out first, then leave (suspend), then R/B, then the poll.
  always_comb begin
    state_d    = state_q;
    wait_d     = wait_q;
    rb_armed_d = rb_armed_q;
    enh_d      = enh_q;
    enh_p_d    = enh_p_q;
    ra_d       = ra_q;
    ardy_d     = ardy_q;
    ready_o    = 1'b0;
    timeout_o  = 1'b0;
    unique case (state_q)
      PL_IDLE: begin
        if (start_i && enh_i) begin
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
        if (tmo_expired) begin
          state_d   = PL_IDLE;
          timeout_o = 1'b1;
        end else if (leave_i) begin
          state_d = PL_IDLE;
        end else if (rb_wait) begin
          if (rb_i && need_sr_i) begin
            state_d = PL_CMD;
          end else if (rb_i) begin
            state_d = PL_IDLE;
            ready_o = 1'b1;
          end
        end else if (rb_mode && !rb_armed_q && !rb_i) begin
          // The die is busy: the confirm has run; R/B high now means ready.
          rb_armed_d = 1'b1;
          wait_d     = RB_GUARD;
        end else if (wait_q == '0) begin
          state_d = PL_CMD;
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
        end else if (stat_pend_q && tmo_expired) begin
          // Not ready after the count ran out: the time-out is reported with this byte, so
          // a channel reset that asks to abandon the wait in this cycle does not hide it.
          state_d   = PL_IDLE;
          timeout_o = 1'b1;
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
      enh_q      <= 1'b0;
      enh_p_q    <= 1'b0;
      ra_q       <= '0;
      ardy_q     <= 1'b0;
    end else begin
      state_q    <= state_d;
      wait_q     <= wait_d;
      rb_armed_q <= rb_armed_d;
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

  // From the command (70h) or the last address cycle (78h) to the status read strobe:
  // t_whr, and at least t_clr (CLE to RE) or t_ar (ALE to RE).
  logic [WAIT_BITS-1:0] whr_wait;
  logic [WAIT_BITS-1:0] whr_min;

  assign whr_min  = enh_q ? regs_i.t_ar : regs_i.t_clr;
  assign whr_wait = (whr_min > regs_i.t_whr) ? whr_min : regs_i.t_whr;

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
        pop_o.kind        = POP_WAIT;
        pop_o.wait_cycles = whr_wait;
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
`endif

endmodule
