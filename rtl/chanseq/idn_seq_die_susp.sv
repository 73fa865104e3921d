// idn_seq_die_susp: suspend of one die context: the limits that decide a suspend, and the
// suspend phase with its status read. A suspend is due when a preempting read waits and
// the die's program or erase is in its busy wait, still busy (where R/B is wired and
// trusted, rb_use_i: R/B low; otherwise the last poll said not ready), no cache program
// predecessor is pending, the operation has been suspended fewer than suspend_max times,
// and it has run at least resume_min cycles since its last resume (counted from the die
// seen busy after the resume).
// The suspend phase (start_i) is one bus phase: OPC_SUSPEND, t_wb, 70h, t_whr, status byte,
// t_rhw, CE off. Where R/B is wired its first command is decided in the cycle it is
// committed to the bus: OPC_SUSPEND while R/B is low, else 70h (the program or erase has
// ended, so no suspend is sent). The status byte, read t_wb after the command, tells what
// the die did: ready with SR_ARDY (ended_o: the operation had ended; the byte carries its
// result), or, after a suspend sent, busy or ready with the array idle (suspended_o: the
// status after the suspend's busy decides, idn_seq_die_flow). The byte is awaited within
// the adapter's bounded status wait (PEV_TIMEOUT, a channel reset, ends the phase: abort_i).
// Latency: suspend_o is combinational; the phase's first op is offered the cycle after
// start_i; done_o is the cycle after the status byte's event.
// Handshakes: bus_req_o with pop_fire_i (held until accepted; while the first command
// waits for the bus only its opcode follows R/B); stat_wait_o while the byte is owed.
module idn_seq_die_susp #(
    parameter idn_cfg_pkg::idn_cfg_t CFG      = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           CHANNEL  = 0,
    parameter int unsigned           LDIE     = 0,
    parameter type                   phy_op_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Registers
    input idn_enc_pkg::idn_regs_t regs_i,
    // Synchronized R/B of the die (1: ready); R/B is wired and trusted (no R/B fault)
    input logic rb_i,
    input logic rb_use_i,
    // Operation flow
    input logic op_start_i,  // an op's first job starts
    input logic pe_wait_i,  // the main program or erase waits busy
    input logic pre_valid_i,  // a preempting read waits
    input logic prior_valid_i,  // a cache program predecessor is pending
    input logic susp_ok_i,  // suspend enabled, opcodes valid
    input logic start_i,  // the suspend phase starts
    input logic resume_i,  // the resume starts
    input logic busy_seen_i,  // the die was seen busy in this wait
    input logic abort_i,  // channel flush: the phase is dropped
    // A suspend is due
    output logic suspend_o,
    // Suspend phase result: the byte is back (pulse); suspended, or the status byte
    output logic done_o,
    output logic suspended_o,
    output logic ended_o,
    output logic [7:0] sr_o,
    // Bus
    output logic bus_req_o,
    input logic pop_fire_i,
    output phy_op_t pop_o,
    output logic first_cmd_o,  // the first command waits for the bus
    // Status events of this die
    input logic evt_status_valid_i,
    input logic [7:0] evt_status_i,
    output logic stat_wait_o  // the status byte is owed to this phase
);

  import idn_enc_pkg::*;

  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned CNT_BITS = 4;
  localparam int unsigned RESUME_BITS = 16;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_susp: invalid configuration");
  end
  if (CHANNEL >= CFG.num_channels) begin : gen_channel_check
    $error("idn_seq_die_susp: CHANNEL out of range");
  end
  if (LDIE >= CFG.dies_per_channel) begin : gen_die_check
    $error("idn_seq_die_susp: LDIE out of range");
  end
  if ($bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_susp: phy_op_t must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Limits.
  // ---------------------------------------------------------------------------------------
  logic [   CNT_BITS-1:0] susp_cnt_q;
  logic [RESUME_BITS-1:0] resume_wait_q;
  logic                   resume_pend_q;
  logic                   rb_mode;
  logic                   die_busy;
  logic                   taken;  // the die took a suspend

  assign rb_mode = rb_use_i;
  assign die_busy = !rb_mode || !rb_i;
  assign suspend_o = pe_wait_i && pre_valid_i && susp_ok_i && die_busy && !prior_valid_i &&
                     (susp_cnt_q < regs_i.suspend_max) && (resume_wait_q == '0) &&
                     !resume_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      susp_cnt_q <= '0;
    end else if (op_start_i) begin
      susp_cnt_q <= '0;
    end else if (taken && (susp_cnt_q != '1)) begin
      susp_cnt_q <= susp_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_wait_q <= '0;
    end else if (resume_pend_q && busy_seen_i) begin
      resume_wait_q <= regs_i.resume_min;
    end else if (resume_wait_q != '0) begin
      resume_wait_q <= resume_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_pend_q <= 1'b0;
    end else if (resume_i) begin
      resume_pend_q <= 1'b1;
    end else if (busy_seen_i || op_start_i) begin
      resume_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Suspend phase. Every state but SP_IDLE and SP_RESULT offers one op.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SP_IDLE,
    SP_CMD,       // OPC_SUSPEND, or 70h when R/B shows the die ready
    SP_WB,        // t_wb
    SP_STAT_CMD,  // 70h
    SP_WHR,       // t_whr (t_clr: the adapter's, idn_phy_tx_timing)
    SP_STAT,      // status byte
    SP_RHW,       // t_rhw
    SP_CEOFF,     // end of the phase
    SP_RESULT     // the status byte from the adapter
  } susp_e;

  susp_e       state_q;
  susp_e       state_d;
  logic        sent_q;  // the suspend command was sent
  logic        got_q;  // the status byte has come
  logic  [7:0] sr_q;
  logic        send;  // the first command is the suspend
  logic        fire;
  logic        byte_in;
  logic        byte_done;

  // The adapter returns the byte once it has read it, which may be before the phase's last
  // ops are accepted (they wait in the register slice while the adapter reads the byte).
  assign stat_wait_o = ((state_q == SP_RHW) || (state_q == SP_CEOFF) || (state_q == SP_RESULT)) &&
                       !got_q;
  assign send = die_busy;
  assign fire = pop_fire_i && bus_req_o;
  assign byte_in = stat_wait_o && evt_status_valid_i && !abort_i;
  assign byte_done = (state_q == SP_RESULT) && (got_q || byte_in) && !abort_i;

  always_comb begin : next_phase_state
    state_d = state_q;
    unique case (state_q)
      SP_IDLE:     if (start_i) state_d = SP_CMD;
      SP_CMD:      if (fire) state_d = SP_WB;
      SP_WB:       if (fire) state_d = SP_STAT_CMD;
      SP_STAT_CMD: if (fire) state_d = SP_WHR;
      SP_WHR:      if (fire) state_d = SP_STAT;
      SP_STAT:     if (fire) state_d = SP_RHW;
      SP_RHW:      if (fire) state_d = SP_CEOFF;
      SP_CEOFF:    if (fire) state_d = SP_RESULT;
      SP_RESULT:   if (byte_done) state_d = SP_IDLE;
      default:     state_d = SP_IDLE;
    endcase
    if (abort_i) begin
      state_d = SP_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SP_IDLE;
      sent_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == SP_CMD) && fire) begin
        sent_q <= send;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q <= 1'b0;
    end else if (start_i || byte_done || abort_i) begin
      got_q <= 1'b0;
    end else if (byte_in) begin
      got_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sr_q <= '0;
    end else if (byte_in) begin
      sr_q <= evt_status_i;
    end
  end

  // The result, the cycle after the byte. Ended: ready with the array idle, the operation
  // is over. Suspended: the suspend was sent and the operation is not known to be over
  // (busy in the suspend latency, or ready with SR_ARDY low: suspended already).
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= byte_done;
    end
  end

  assign done_o      = done_q && !abort_i;
  assign sr_o        = sr_q;
  assign ended_o     = sr_q[SR_RDY] && sr_q[SR_ARDY];
  assign suspended_o = sent_q && !ended_o;
  assign taken       = done_o && suspended_o;
  assign first_cmd_o = (state_q == SP_CMD);

  always_comb begin : bus_op
    pop_o      = '0;
    pop_o.die  = LDIE_BITS'(LDIE);
    pop_o.kind = POP_WAIT;
    bus_req_o  = 1'b1;
    unique case (state_q)
      SP_CMD: begin
        pop_o.kind     = POP_CMD;
        pop_o.byte_val = 8'(send ? OPC_SUSPEND : OPC_READ_STATUS);
      end
      SP_WB:    pop_o.wait_cycles = regs_i.t_wb;
      SP_STAT_CMD: begin
        pop_o.kind     = POP_CMD;
        pop_o.byte_val = 8'(OPC_READ_STATUS);
      end
      SP_WHR:   pop_o.wait_cycles = regs_i.t_whr;
      SP_STAT: begin
        pop_o.kind = POP_STATUS;
        pop_o.len  = 16'(1);
      end
      SP_RHW:   pop_o.wait_cycles = regs_i.t_rhw;
      SP_CEOFF: pop_o.kind = POP_CE_OFF;
      default:  bus_req_o = 1'b0;
    endcase
  end

  // Register fields the suspend does not use.
  logic unused_regs;
  assign unused_regs = ^regs_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_suspend_phase_only_when_due :
  assert property (@(posedge clk_i) start_i |-> (suspend_o && (state_q == SP_IDLE)));
  assert_bus_req_held_until_fire :
  assert property (@(posedge clk_i)
    (bus_req_o && !pop_fire_i && !abort_i) |=> (bus_req_o && $stable(
      pop_o.kind
  )));
  assert_only_the_first_command_follows_rb :
  assert property (@(posedge clk_i)
    (bus_req_o && !pop_fire_i && !abort_i && (state_q != SP_CMD)) |=> $stable(
      pop_o
  ));
  assert_one_status_byte_per_phase :
  assert property (@(posedge clk_i) byte_in |-> !got_q);
  assert_suspended_or_ended_not_both :
  assert property (@(posedge clk_i) done_o |-> !(suspended_o && ended_o));
`endif

endmodule
