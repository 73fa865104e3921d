// idn_seq_die_susp: suspend limits of one die context. A suspend is due when a preempting
// read waits and the die's program or erase is in its busy wait, still busy (where R/B is
// wired: R/B low; otherwise the last poll said not ready), no cache program predecessor
// is pending, the operation has been suspended fewer than suspend_max times, and it has
// run at least resume_min cycles since its last resume. The resume_min count starts when
// the die is seen busy again after the resume (R/B low or a not-ready poll): the resume
// has then run on the bus, whatever the adapter was still executing when it was queued.
// Latency: suspend_o is combinational from the counts and the flow's inputs.
// Handshakes: none (one-cycle events from the operation flow).
module idn_seq_die_susp #(
    parameter idn_cfg_pkg::idn_cfg_t CFG     = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           CHANNEL = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t regs_i,
    // Synchronized R/B of the die (1: ready)
    input  logic                   rb_i,
    // Operation flow
    input  logic                   op_start_i,     // an op's first job starts
    input  logic                   pe_wait_i,      // the main program or erase waits busy
    input  logic                   pre_valid_i,    // a preempting read waits
    input  logic                   prior_valid_i,  // a cache program predecessor is pending
    input  logic                   susp_ok_i,      // suspend enabled, opcodes valid
    input  logic                   leave_i,        // the suspend starts
    input  logic                   resume_i,       // the resume starts
    input  logic                   busy_seen_i,    // the die was seen busy in this wait
    // A suspend is due
    output logic                   suspend_o
);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_susp: invalid configuration");
  end
  if (CHANNEL >= CFG.num_channels) begin : gen_channel_check
    $error("idn_seq_die_susp: CHANNEL out of range");
  end

  logic [ 3:0] susp_cnt_q;
  logic [15:0] resume_wait_q;
  logic        resume_pend_q;
  logic        die_busy;

  assign die_busy = !(regs_i.poll_rb || regs_i.rb_wired[CHANNEL]) || !rb_i;
  assign suspend_o = pe_wait_i && pre_valid_i && susp_ok_i && die_busy && !prior_valid_i &&
                       (susp_cnt_q < regs_i.suspend_max) && (resume_wait_q == '0) && !resume_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      susp_cnt_q <= '0;
    end else if (op_start_i) begin
      susp_cnt_q <= '0;
    end else if (leave_i && (susp_cnt_q != '1)) begin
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

  // Register fields the limits do not use.
  logic unused_regs;
  assign unused_regs = ^regs_i;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_suspend_only_when_due :
  assert property (@(posedge clk_i) leave_i |-> suspend_o);
`endif

endmodule
