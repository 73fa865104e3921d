// idn_seq_pkg: encodings shared by the units of the channel sequencer.
package idn_seq_pkg;

  // Bus jobs that the operation flow of a die context hands to its phase engine.
  typedef enum logic [2:0] {
    JOB_FEAT,    // set features (retry entry or default), t_feat, CE off
    JOB_READ,    // page read command (two-plane: 32h, t_dbsy, plane 1), t_wb, CE off
    JOB_SINGLE,  // one command (reset, suspend, resume), t_wb, CE off
    JOB_DOUT,    // data out of every sector of the read, one data phase per plane
    JOB_PROG,    // program data in of both planes and the confirm, t_wb, CE off
    JOB_ERASE    // erase of both planes and the confirm, t_wb, CE off
  } seq_job_e;

  // What a die is busy with, and so what follows ready.
  typedef enum logic [3:0] {
    BP_READ,      // tR of the current read (both planes of a two-plane read)
    BP_PE,        // tPROG or tBERS of the main operation
    BP_RESET,     // reset operation from the scheduler
    BP_SUSPEND,   // program or erase suspend before a preempting read
    BP_RECOVER,   // reset after a time-out
    BP_FEAT,      // tFEAT after a retry feature write (before the read, or the default after)
    BP_PSTAT,     // per-plane status reads (78h) after a two-plane program or erase
    BP_CACHE,     // cache read command (31h, 00h-address-31h, 3Fh) until ready (RDY)
    BP_CPROG,     // cache program confirm (15h) until the cache register is free (RDY)
    BP_CEND,      // the array after the last 15h of a chain without a successor (ARDY)
    BP_BUF_ARDY,  // a dropped continuation: the predecessor's array program (ARDY)
    BP_BUF_ECC    // FFh after a program whose data-in met a buffer error (t_rst)
  } busy_e;

  // States of a die context's operation flow (idn_seq_die_flow). ST_PHASE and ST_DOUT run
  // a job of the phase engine.
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_PHASE,      // a command job (feature, read command, single command, program, erase)
    ST_BUSY,       // die busy: idn_seq_die_poll polls, watches R/B and the time-out
    ST_ALLOC,      // one frame per plane
    ST_DOUT,       // the data out job
    ST_DO_END,     // every sector of the read is reported (PEV_DOUT_END)
    ST_FREE_WAIT,  // program frames released
    ST_DONE,       // completions
    ST_PSTAT,      // start the per-plane status reads of a two-plane program or erase
    ST_RST_WAIT,   // the operation ended (time-out, channel reset): FFh when asked
    ST_CHAIN,      // cache sequence: wait (t_rcbsy / t_cbsy) for the continuation
    ST_SUSP,       // the suspend phase (idn_seq_die_susp) and its status byte
    ST_ECC,        // a program's data-in met a buffer error: its array wait, then FFh
    ST_OFFLINE     // the die is offline: the operation ends NST_OFFLINE, no bus cycle
  } flow_e;

  // Which operation the per-plane status reads (78h) report: the main op (FAIL bits); the
  // predecessor of a cache program after its successor's 15h: FAIL while the successor's
  // array program runs (PS_PRIOR; read again as PS_PRIOR_C when the byte shows SR_ARDY, as
  // the successor's program may have ended between the reads), FAILC once it has ended
  // (PS_PRIOR_C), FAIL when the predecessor's program was the die's last (PS_PRIOR_LAST: the
  // successor was not confirmed); or both after the last page of a cache program (PS_BOTH:
  // FAILC the predecessor, FAIL the main op).
  typedef enum logic [2:0] {
    PS_MAIN,
    PS_PRIOR,
    PS_PRIOR_C,
    PS_PRIOR_LAST,
    PS_BOTH
  } pstat_e;

  // Fields of a die context's phy op that the channel's encoder (idn_seq_op_enc) fills in
  // once per channel: a POP_CMD carries its opcode table index in byte_val, a POP_DOUT or
  // POP_DIN of one sector carries len LEN_PITCH (sector_pitch(t) follows: the bytes of the
  // sector on a packed page), a POP_ADDR of a column cycle carries len LEN_COL_LO or
  // LEN_COL_HI (byte 0 or 1 of the column of the op's sector at the pitch of its t
  // follows), a POP_FEAT carries the retry table entry plus one in feat_data (FEAT_DEFAULT:
  // the default).
  localparam int unsigned OPC_IDX_BITS = 5;

  // Die time-outs count ticks of one prescaler per channel (idn_chan_seq): a tick every
  // 2^TMO_TICK_LOG2 core cycles. A time-out register of T cycles (32 bits) loads
  // floor(T / 2^TMO_TICK_LOG2) whole ticks and extra ticks: two when T has a remainder,
  // else one (the first tick after the load may come the next cycle), and one more each
  // time a held count goes on (after a suspend), since the first tick after it may come
  // the next cycle too. So a wait never times out before T cycles of its own, and an
  // uninterrupted one before T + 2^(TMO_TICK_LOG2+1). The extra count holds the load's two
  // and a resume for each of up to 15 suspends (suspend_max is four bits).
  localparam int unsigned TMO_REG_BITS = 32;
  localparam int unsigned TMO_TICK_LOG2 = 8;
  localparam int unsigned TMO_TICK_BITS = TMO_REG_BITS - TMO_TICK_LOG2;
  localparam int unsigned TMO_EXTRA_BITS = 5;
  localparam logic [15:0] LEN_PITCH = 16'd0;
  localparam logic [15:0] LEN_COL_LO = 16'd1;
  localparam logic [15:0] LEN_COL_HI = 16'd2;
  localparam logic [4:0] FEAT_DEFAULT = 5'd0;

endpackage
