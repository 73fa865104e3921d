// idn_regfile_pkg: register layouts of the register file (the fields of the register
// description as packed structs), the indices of its timing and time-out arrays and their
// reset values. Used by idn_regfile only.
package idn_regfile_pkg;

  import idn_enc_pkg::*;

  localparam int unsigned TIMING_BITS = 16;
  localparam int unsigned TIMEOUT_BITS = 32;
  localparam int unsigned TAG_FIELD_BITS = 8;

  // ---------------------------------------------------------------------------------------
  // Register layouts (fields as in the register description)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [27:0] zero;
    logic        poll_rb;
    logic        suspend;
    logic        scramble;
    logic        enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [23:0] timeout;
    logic [7:0]  count;
  } irq_coal_reg_t;

  typedef struct packed {
    logic [15:0] zero_hi;
    logic [7:0]  weight;
    logic [3:0]  zero_lo;
    logic [3:0]  log2_entries;
  } ring_size_reg_t;

  typedef struct packed {
    logic [22:0] zero;
    logic        valid;
    logic [7:0]  opcode;
  } opcode_reg_t;

  typedef struct packed {
    logic [22:0] zero;
    logic        valid;
    logic [7:0]  addr;
  } retry_feat_reg_t;

  typedef struct packed {
    logic [15:0] resume_min;
    logic [11:0] zero;
    logic [3:0]  max_suspends;
  } suspend_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] merge_wait;
    logic [7:0]  zero;
    logic [7:0]  read_pass_max;
  } sched_ctrl_reg_t;

  typedef struct packed {
    logic [22:0] zero_hi;
    logic        reset_lun;    // a die's recovery reset is FAh (OPC_RESET_LUN), not FFh
    logic [3:0]  zero_lo;
    logic [3:0]  reissue_max;  // times a read cut by a channel reset is issued again
  } recov_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] cycles;  // an idle die's lone read waits this long for its plane partner
  } read_merge_reg_t;

  typedef struct packed {
    logic [15:0] index;
    logic [13:0] zero;
    logic [1:0]  ring;
  } desc_err_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] tail;
  } doorbell_reg_t;

  typedef struct packed {
    logic [29:0] zero;
    logic        err;
    logic        cpl;
  } irq_enable_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] bits;
  } erased_thresh_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] key;
  } scramble_key_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] cycles;
  } poll_interval_reg_t;

  typedef struct packed {
    logic [27:0] zero;
    logic [3:0]  log2_entries;
  } cpl_size_reg_t;

  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] head;
  } cpl_head_reg_t;

  typedef struct packed {
    logic [23:0] zero;
    logic [7:0]  channels;
  } rb_wired_reg_t;

  typedef struct packed {
    logic [23:0]               zero;
    logic [TAG_FIELD_BITS-1:0] tag;
  } abort_reg_t;

  // Timings of the PHY interface (REG_T_WC .. REG_T_DBSY, consecutive words).
  typedef enum logic [3:0] {
    PT_WC   = 4'd0,
    PT_ADL  = 4'd1,
    PT_WHR  = 4'd2,
    PT_RHW  = 4'd3,
    PT_WB   = 4'd4,
    PT_CCS  = 4'd5,
    PT_RR   = 4'd6,
    PT_FEAT = 4'd7,
    PT_DBSY = 4'd8
  } phy_timing_e;
  localparam int unsigned NUM_PHY_TIMINGS = 9;

  // ONFI bus timings (REG_T_CS .. REG_T_RCBSY, consecutive words).
  typedef enum logic [3:0] {
    BT_CS    = 4'd0,
    BT_CH    = 4'd1,
    BT_CALS  = 4'd2,
    BT_CALH  = 4'd3,
    BT_CLR   = 4'd4,
    BT_AR    = 4'd5,
    BT_RPRE  = 4'd6,
    BT_RPST  = 4'd7,
    BT_WPRE  = 4'd8,
    BT_WPST  = 4'd9,
    BT_CEH   = 4'd10,
    BT_WW    = 4'd11,
    BT_RST   = 4'd12,
    BT_CBSY  = 4'd13,
    BT_RCBSY = 4'd14
  } bus_timing_e;
  localparam int unsigned NUM_BUS_TIMINGS = 15;

  // Operation time-outs (REG_TIMEOUT_READ .. REG_TIMEOUT_MISC, consecutive words).
  typedef enum logic [1:0] {
    TO_READ  = 2'd0,
    TO_PROG  = 2'd1,
    TO_ERASE = 2'd2,
    TO_MISC  = 2'd3
  } timeout_e;
  localparam int unsigned NUM_TIMEOUTS = 4;

  // Reset values (cycles).
  localparam logic [TIMING_BITS-1:0] RST_PHY_TIMING[NUM_PHY_TIMINGS] = '{
      16'd2,  // tWC
      16'd8,  // tADL
      16'd8,  // tWHR
      16'd8,  // tRHW
      16'd8,  // tWB
      16'd8,  // tCCS
      16'd4,  // tRR
      16'd400,  // tFEAT
      16'd200  // tDBSY
  };
  localparam logic [TIMING_BITS-1:0] RST_BUS_TIMING[NUM_BUS_TIMINGS] = '{
      RST_T_CS,
      RST_T_CH,
      RST_T_CALS,
      RST_T_CALH,
      RST_T_CLR,
      RST_T_AR,
      RST_T_RPRE,
      RST_T_RPST,
      RST_T_WPRE,
      RST_T_WPST,
      RST_T_CEH,
      RST_T_WW,
      RST_T_RST,
      RST_T_CBSY,
      RST_T_RCBSY
  };
  localparam logic [TIMEOUT_BITS-1:0] RST_TIMEOUT[NUM_TIMEOUTS] = '{
      32'd200_000,  // read
      32'd1_000_000,  // program
      32'd4_000_000,  // erase
      32'd200_000  // reset, features
  };

endpackage
