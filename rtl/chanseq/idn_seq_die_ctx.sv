// idn_seq_die_ctx: the sequencer context of one die. Holds the die's operation (and a read
// that preempts its program or erase), walks the NAND phases of the operation, and emits
// one phy_op_t per cycle while it owns the bus. A bus phase is a run of phy ops that ends
// with POP_CE_OFF; between phases (tR, tPROG, tBERS, poll interval, tFEAT) the die gives
// up the bus so that the other dies of the channel use it.
// Latency: a bus op per cycle while granted; status results are taken from PEV_STATUS.
// Handshakes: op_valid_i/op_ready_o (ready when the die can take the op), bus_req_o with
// pop_fire_i (the channel accepted pop_o), alloc_req_o/alloc_gnt_i (level/pulse),
// free_valid_o/free_ready_i and done_valid_o/done_ready_i (valid/ready).
// Ordering: dones of an operation leave plane 0 first; a preempting read's dones leave
// before the resumed program or erase's dones; after a time-out the die is reset (FFh)
// before the dones leave and before new work is taken.
module idn_seq_die_ctx #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           LDIE        = 0,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic,
    parameter type                   phy_op_t    = logic
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                    regs_i,
    // Operation intake (already routed to this die)
    input  logic                                                      op_valid_i,
    output logic                                                      op_ready_o,
    input  nand_op_t                                                  op_i,
    // Bus: request, data phase (not a control phase), accepted op, op payload
    output logic                                                      bus_req_o,
    output logic                                                      bus_data_o,
    input  logic                                                      pop_fire_i,
    output phy_op_t                                                   pop_o,
    // Adapter events for this die
    input  logic                                                      evt_status_valid_i,
    input  logic                   [                             7:0] evt_status_i,
    input  logic                                                      evt_din_end_i,
    // Synchronized R/B of this die (1: ready)
    input  logic                                                      rb_i,
    // Frame allocation (reads)
    output logic                                                      alloc_req_o,
    input  logic                                                      alloc_gnt_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    // Frame release (programs)
    output logic                                                      free_valid_o,
    input  logic                                                      free_ready_i,
    output logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o,
    // Completions
    output logic                                                      done_valid_o,
    input  logic                                                      done_ready_i,
    output nand_done_t                                                done_o
);

  import idn_enc_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned SEC_BITS = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned CNT_BITS = $clog2(2 * SECTORS + 1);
  localparam int unsigned FRAME_BITS = idn_cfg_pkg::frame_bits(CFG);
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned ROW_BITS = 24;
  localparam int unsigned COL_BITS = 16;
  localparam int unsigned SLOT_BYTES = idn_cfg_pkg::slot_bytes(CFG);
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_ENTRIES = 1 << idn_cfg_pkg::T_BITS;
  localparam int unsigned LEN_BITS = 16;
  localparam int unsigned TMO_BITS = 32;
  localparam int unsigned ADDR_COL0 = 0;  // address cycle index: column byte 0
  localparam int unsigned ADDR_COL1 = 1;  // column byte 1, last of a column-only address
  localparam int unsigned ADDR_ROW0 = 2;  // first row cycle (erase starts here)
  localparam int unsigned ADDR_LAST = 4;  // last row cycle

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_ctx: invalid configuration");
  end
  if ($bits(
          nand_op_t
      ) <= 1 || $bits(
          nand_done_t
      ) <= 1 || $bits(
          phy_op_t
      ) <= 1) begin : gen_type_check
    $error("idn_seq_die_ctx: type parameters must be overridden");
  end

  // Bytes moved by an ECC transfer at capability t: codeword_bytes(t), a constant table.
  function automatic logic [T_ENTRIES-1:0][LEN_BITS-1:0] cw_len_table();
    logic [T_ENTRIES-1:0][LEN_BITS-1:0] table_v;
    for (int unsigned t = 0; t < T_ENTRIES; t++) begin
      table_v[t] = LEN_BITS'(idn_cfg_pkg::codeword_bytes(CFG, (t <= T_MAX) ? t : T_MAX));
    end
    return table_v;
  endfunction

  localparam logic [T_ENTRIES-1:0][LEN_BITS-1:0] CW_LEN = cw_len_table();

  // ---------------------------------------------------------------------------------------
  // States. Bus states emit one phy op each; the others wait off the bus.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [5:0] {
    ST_IDLE,
    ST_START,
    ST_FT_CMD,       // set features: EFh
    ST_FT_ADDR,      // feature address
    ST_FT_ADL,       // t_adl
    ST_FT_DATA,      // P1..P4
    ST_FT_TFEAT,     // t_feat on the bus, from the last parameter to the next command
    ST_FT_CEOFF,     // end of the feature phase, then busy (tFEAT)
    ST_RC_CMD1,      // page read: 00h
    ST_RC_ADDR,      // 2 column (zero) and 3 row cycles
    ST_RC_CMD2,      // 30h, or 32h for plane 0 of a two-plane read
    ST_SC_CMD,       // single command: reset, suspend, resume
    ST_CF_WB,        // t_wb after a confirm command
    ST_CF_CEOFF,     // end of a confirm phase, then busy
    ST_BUSY,         // die busy: idn_seq_die_poll polls, watches R/B and the time-out
    ST_ALLOC,        // one frame per plane
    ST_DO_CMD1,      // 05h, or 06h for the first sector of a plane of a two-plane read
    ST_DO_ADDR,      // 2 column cycles (06h: and 3 row cycles)
    ST_DO_CMD2,      // E0h
    ST_DO_CCS,       // t_ccs
    ST_DO_DOUT,      // sector data out into its slot
    ST_DO_RHW,       // t_rhw
    ST_DO_CEOFF,
    ST_DO_END,       // every DOUT of the read is in the adapter's op stream
    ST_PG_CMD1,      // 80h
    ST_PG_ADDR,      // column of the first sector and row
    ST_PG_ADL,       // t_adl
    ST_PG_CHG_CMD,   // 85h
    ST_PG_CHG_ADDR,  // 2 column cycles
    ST_PG_CHG_CCS,   // t_ccs
    ST_PG_DIN,       // sector data in from its slot
    ST_PG_CMD2,      // 10h, or 11h after plane 0 of a two-plane program
    ST_PG_DBSY,      // t_dbsy after 11h, then plane 1
    ST_ER_CMD1,      // 60h
    ST_ER_ADDR,      // 3 row cycles
    ST_ER_CMD2,      // D0h, or D1h after plane 0 of a two-plane erase
    ST_ER_DBSY,      // t_dbsy after D1h, then plane 1
    ST_FREE_WAIT,    // program frames released
    ST_DONE          // completions
  } state_e;

  // What the die is busy with, and so what follows ready.
  typedef enum logic [2:0] {
    BP_READ,     // tR of the current read, plane p_q
    BP_PE,       // tPROG or tBERS of the main operation
    BP_RESET,    // reset operation from the scheduler
    BP_SUSPEND,  // program or erase suspend before a preempting read
    BP_RECOVER,  // reset after a time-out
    BP_FEAT      // tFEAT after a retry feature write (before the read, or the default after)
  } busy_e;

  state_e state_q;
  state_e state_d;
  busy_e bp_q;
  busy_e bp_d;

  // Operations. main: the die's operation; pre: a read that preempts a program or erase.
  nand_op_t main_op;
  logic main_valid;
  nand_op_t pre_op;
  logic pre_valid;
  logic cur_pre_q;  // the phases run for the preempting read
  logic cur_pre_d;
  nand_op_t cur_op;

  // Phase position.
  logic p_q;  // plane
  logic p_d;
  logic [SECTORS-1:0] rem_q;  // sectors of the plane still to transfer
  logic [SECTORS-1:0] rem_d;
  logic [SEC_BITS-1:0] s_q;  // current sector
  logic [SEC_BITS-1:0] s_d;
  logic [2:0] a_q;  // address cycle index
  logic [2:0] a_d;
  logic first_q;  // first sector of a plane
  logic first_d;
  logic ft_default_q;  // feature write restores the default
  logic ft_default_d;
  opc_idx_e sc_idx_q;  // single command of ST_SC_CMD
  opc_idx_e sc_idx_d;
  logic tmo_load_q;  // load the time-out when the busy wait starts
  logic tmo_load_d;
  logic timeout_q;  // a time-out ended the operation
  logic timeout_d;

  // Status.
  logic [7:0] main_sr_q;
  logic [7:0] pre_sr_q;
  nand_status_e main_st_q;
  nand_status_e main_st_d;
  nand_status_e pre_st_q;
  nand_status_e pre_st_d;

  // Frames and transfer counts.
  logic [1:0][FRAME_BITS-1:0] rd_frame_q;
  logic [CNT_BITS-1:0] din_cnt_q;
  logic [1:0] free_need_q;
  logic pg_start;  // a program starts: clear its DIN count

  // Completions pending: [0] main plane 0, [1] main plane 1, [2] pre plane 0, [3] pre 1.
  logic [3:0] done_pend_q;
  logic [3:0] done_pend_d;
  logic [3:0] done_sel;

  // ---------------------------------------------------------------------------------------
  // Decoded fields of the current operation
  // ---------------------------------------------------------------------------------------
  logic two_plane;
  nand_op_e cur_kind;
  logic [ROW_BITS-1:0] row;
  logic [COL_BITS-1:0] col;
  logic [SEC_BITS-1:0] rem_next;
  logic [SECTORS-1:0] rem_after;
  logic rem_last;
  logic contiguous;
  logic [CNT_BITS-1:0] cnt_p0;
  logic [CNT_BITS-1:0] cnt_total;
  logic use_retry;
  logic susp_ok;
  logic busy_need_sr;
  logic poll_ready;
  logic poll_timeout;
  logic poll_can_leave;
  logic poll_leave;
  logic [7:0] poll_sr;

  assign cur_op = cur_pre_q ? pre_op : main_op;
  assign two_plane = cur_op.two_plane;
  assign cur_kind = cur_op.plane[0].op;
  assign row = ROW_BITS'({cur_op.plane[p_q].block, cur_op.plane[p_q].page});
  assign col = COL_BITS'(32'(s_q) * SLOT_BYTES);
  assign use_retry = (cur_op.plane[0].retry_idx != '0) && regs_i.retry_feat_valid;
  assign susp_ok    = regs_i.suspend_en && regs_i.opcode_valid[OPC_SUSPEND] &&
                      regs_i.opcode_valid[OPC_RESUME];

  // Lowest set bit of a sector mask.
  function automatic logic [SEC_BITS-1:0] first_set(input logic [SECTORS-1:0] mask);
    logic [SEC_BITS-1:0] idx;
    idx = '0;
    for (int i = SECTORS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        idx = SEC_BITS'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [CNT_BITS-1:0] popcount(input logic [SECTORS-1:0] mask);
    logic [CNT_BITS-1:0] n;
    n = '0;
    for (int unsigned i = 0; i < SECTORS; i++) begin
      n = n + CNT_BITS'(mask[i]);
    end
    return n;
  endfunction

  assign rem_after    = rem_q & ~(SECTORS'(1) << s_q);
  assign rem_next     = first_set(rem_after);
  assign rem_last     = (rem_after == '0);
  // A raw program moves the whole stride, so the next sector follows without a column
  // change; an ECC program moves codeword_bytes(t) < slot_bytes and needs 85h.
  assign contiguous   = cur_op.plane[p_q].raw && (32'(rem_next) == 32'(s_q) + 1);
  assign cnt_p0       = popcount(cur_op.plane[0].mask);
  assign cnt_total    = cnt_p0 + (two_plane ? popcount(cur_op.plane[1].mask) : CNT_BITS'(0));

  // Program and erase report the status register; read, reset, suspend need only ready.
  assign busy_need_sr = (bp_q == BP_PE);

  // ---------------------------------------------------------------------------------------
  // Operation slots and completions.
  // ---------------------------------------------------------------------------------------
  logic main_release;
  logic pre_release;

  idn_seq_die_slots #(
      .CFG        (CFG),
      .nand_op_t  (nand_op_t),
      .nand_done_t(nand_done_t)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_valid_i    (op_valid_i),
      .op_ready_o    (op_ready_o),
      .op_i          (op_i),
      .main_op_o     (main_op),
      .main_valid_o  (main_valid),
      .pre_op_o      (pre_op),
      .pre_valid_o   (pre_valid),
      .idle_i        (state_q == ST_IDLE),
      .main_release_i(main_release),
      .pre_release_i (pre_release),
      .cur_pre_i     (cur_pre_q),
      .done_active_i (state_q == ST_DONE),
      .done_pend_i   (done_pend_q),
      .done_sel_o    (done_sel),
      .main_st_i     (main_st_q),
      .pre_st_i      (pre_st_q),
      .main_sr_i     (main_sr_q),
      .pre_sr_i      (pre_sr_q),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

  // ---------------------------------------------------------------------------------------
  // Program data-in ends.
  // ---------------------------------------------------------------------------------------
  // DIN ends of the main program release its frames. A read's DOUT ends are not awaited:
  // the adapter runs ops in order, so whatever this die does next follows the data out on
  // the bus, and the front end learns that each sector is in the buffer from the codec.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      din_cnt_q <= '0;
    end else if (pg_start) begin
      din_cnt_q <= '0;
    end else if (evt_din_end_i) begin
      din_cnt_q <= din_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Program frame release: plane 0's frame once its DINs ended, then plane 1's.
  // ---------------------------------------------------------------------------------------
  logic                free_p;
  logic                free_fire;
  logic [CNT_BITS-1:0] free_thresh;

  assign free_p       = !free_need_q[0];
  assign free_thresh  = free_p ? cnt_total : cnt_p0;
  assign free_valid_o = (free_need_q != '0) && (din_cnt_q >= free_thresh);
  assign free_frame_o = main_op.plane[free_p].frame;
  assign free_fire    = free_valid_o && free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_need_q <= '0;
    end else if (pg_start) begin
      free_need_q <= {main_op.two_plane, 1'b1};
    end else if (free_fire) begin
      free_need_q[free_p] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frame allocation for the current read, one frame per plane, plane 0 first.
  // ---------------------------------------------------------------------------------------
  assign alloc_req_o = (state_q == ST_ALLOC);

  always_ff @(posedge clk_i) begin
    if (alloc_gnt_i && alloc_req_o) begin
      rd_frame_q[p_q] <= alloc_frame_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Busy wait: status polling, R/B and time-outs in idn_seq_die_poll.
  // ---------------------------------------------------------------------------------------
  logic                   poll_start;
  logic    [TMO_BITS-1:0] tmo_value;
  logic                   poll_bus_req;
  phy_op_t                poll_pop;
  logic                   seq_bus_req;
  phy_op_t                seq_pop;

  always_comb begin
    unique case (bp_q)
      BP_READ: tmo_value = regs_i.timeout_read;
      BP_PE:
      tmo_value = (main_op.plane[0].op == NOP_ERASE) ? regs_i.timeout_erase : regs_i.timeout_prog;
      default: tmo_value = regs_i.timeout_misc;
    endcase
  end

  logic suspend_now;

  // A preempting read waits and the die's program or erase is in its busy wait.
  assign suspend_now = !cur_pre_q && (bp_q == BP_PE) && pre_valid && susp_ok;
  assign poll_start  = ((state_q == ST_CF_CEOFF) || (state_q == ST_FT_CEOFF)) && pop_fire_i;
  assign poll_leave  = (state_q == ST_BUSY) && suspend_now && poll_can_leave;

  idn_seq_die_poll #(
      .CFG     (CFG),
      .LDIE    (LDIE),
      .phy_op_t(phy_op_t)
  ) u_poll (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs_i),
      .start_i           (poll_start),
      .load_i            (tmo_load_q),
      .tmo_value_i       (tmo_value),
      .pre_i             (cur_pre_q),
      .need_sr_i         (busy_need_sr),
      .leave_i           (poll_leave),
      .can_leave_o       (poll_can_leave),
      .ready_o           (poll_ready),
      .sr_o              (poll_sr),
      .timeout_o         (poll_timeout),
      .bus_req_o         (poll_bus_req),
      .pop_fire_i        (pop_fire_i && poll_bus_req),
      .pop_o             (poll_pop),
      .evt_status_valid_i(evt_status_valid_i),
      .evt_status_i      (evt_status_i),
      .rb_i              (rb_i)
  );

  // The poller asks for the bus only while this context waits in ST_BUSY, off the bus.
  assign bus_req_o = seq_bus_req || poll_bus_req;
  assign pop_o     = poll_bus_req ? poll_pop : seq_pop;

  // ---------------------------------------------------------------------------------------
  // Phase sequencer: next state.
  // ---------------------------------------------------------------------------------------

  always_comb begin
    state_d      = state_q;
    bp_d         = bp_q;
    cur_pre_d    = cur_pre_q;
    p_d          = p_q;
    rem_d        = rem_q;
    s_d          = s_q;
    a_d          = a_q;
    first_d      = first_q;
    ft_default_d = ft_default_q;
    sc_idx_d     = sc_idx_q;
    tmo_load_d   = tmo_load_q;
    timeout_d    = timeout_q;
    main_st_d    = main_st_q;
    pre_st_d     = pre_st_q;
    done_pend_d  = done_pend_q;
    pg_start     = 1'b0;
    main_release = 1'b0;
    pre_release  = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (main_valid) begin
          state_d   = ST_START;
          cur_pre_d = 1'b0;
          timeout_d = 1'b0;
        end
      end
      ST_START: begin
        p_d        = 1'b0;
        tmo_load_d = 1'b1;
        unique case (cur_kind)
          NOP_READ: begin
            ft_default_d = 1'b0;
            state_d      = use_retry ? ST_FT_CMD : ST_RC_CMD1;
            a_d          = 3'(ADDR_COL0);
          end
          NOP_PROGRAM: begin
            pg_start = 1'b1;
            state_d  = ST_PG_CMD1;
            rem_d    = cur_op.plane[0].mask;
            s_d      = first_set(cur_op.plane[0].mask);
            a_d      = 3'(ADDR_COL0);
          end
          NOP_ERASE: begin
            state_d = ST_ER_CMD1;
            a_d     = 3'(ADDR_ROW0);
          end
          default: begin
            state_d  = ST_SC_CMD;
            sc_idx_d = OPC_RESET;
            bp_d     = BP_RESET;
          end
        endcase
      end
      // Set features: retry entry before a read, or the default after it.
      // The die is busy for tFEAT after the last parameter: t_feat on the bus keeps the
      // next command of the die (the first status poll) away from the parameters, and the
      // busy wait (timeout_misc) waits for ready before the read or the dones.
      ST_FT_CMD: begin
        if (pop_fire_i) begin
          state_d    = ST_FT_ADDR;
          bp_d       = BP_FEAT;
          tmo_load_d = 1'b1;
        end
      end
      ST_FT_ADDR:    if (pop_fire_i) state_d = ST_FT_ADL;
      ST_FT_ADL:     if (pop_fire_i) state_d = ST_FT_DATA;
      ST_FT_DATA:    if (pop_fire_i) state_d = ST_FT_TFEAT;
      ST_FT_TFEAT:   if (pop_fire_i) state_d = ST_FT_CEOFF;
      ST_FT_CEOFF:   if (pop_fire_i) state_d = ST_BUSY;
      // Page read command phase (column zero).
      ST_RC_CMD1:    if (pop_fire_i) state_d = ST_RC_ADDR;
      ST_RC_ADDR: begin
        if (pop_fire_i) begin
          a_d = a_q + 1'b1;
          if (a_q == 3'(ADDR_LAST)) begin
            state_d = ST_RC_CMD2;
          end
        end
      end
      ST_RC_CMD2: begin
        if (pop_fire_i) begin
          state_d = ST_CF_WB;
          bp_d    = BP_READ;
        end
      end
      ST_SC_CMD:     if (pop_fire_i) state_d = ST_CF_WB;
      ST_CF_WB:      if (pop_fire_i) state_d = ST_CF_CEOFF;
      ST_CF_CEOFF:   if (pop_fire_i) state_d = ST_BUSY;
      // Busy: the poller reports ready or a time-out; a time-out wins over a suspend.
      ST_BUSY: begin
        if (poll_timeout) begin
          timeout_d        = 1'b1;
          main_st_d        = NST_TIMEOUT;
          done_pend_d[1:0] = {main_op.two_plane, 1'b1};
          if (cur_pre_q) begin
            pre_st_d         = NST_TIMEOUT;
            done_pend_d[3:2] = {pre_op.two_plane, 1'b1};
          end
          if (bp_q == BP_RECOVER) begin
            state_d = ST_DONE;
          end else begin
            state_d    = ST_SC_CMD;
            sc_idx_d   = OPC_RESET;
            bp_d       = BP_RECOVER;
            tmo_load_d = 1'b1;
          end
        end else if (poll_leave) begin
          state_d    = ST_SC_CMD;
          sc_idx_d   = OPC_SUSPEND;
          bp_d       = BP_SUSPEND;
          cur_pre_d  = 1'b1;
          tmo_load_d = 1'b1;
        end
      end
      ST_ALLOC: begin
        if (alloc_gnt_i) begin
          if (two_plane && !p_q) begin
            p_d = 1'b1;
          end else begin
            p_d     = 1'b0;
            state_d = ST_DO_CMD1;
            rem_d   = cur_op.plane[0].mask;
            s_d     = first_set(cur_op.plane[0].mask);
            first_d = 1'b1;
            a_d     = 3'(ADDR_COL0);
          end
        end
      end
      // Data out, one bus phase per sector.
      ST_DO_CMD1:    if (pop_fire_i) state_d = ST_DO_ADDR;
      ST_DO_ADDR: begin
        if (pop_fire_i) begin
          a_d = a_q + 1'b1;
          if ((a_q == 3'(ADDR_LAST)) || ((a_q == 3'(ADDR_COL1)) && !(two_plane && first_q))) begin
            state_d = ST_DO_CMD2;
          end
        end
      end
      ST_DO_CMD2:    if (pop_fire_i) state_d = ST_DO_CCS;
      ST_DO_CCS:     if (pop_fire_i) state_d = ST_DO_DOUT;
      ST_DO_DOUT:    if (pop_fire_i) state_d = ST_DO_RHW;
      ST_DO_RHW:     if (pop_fire_i) state_d = ST_DO_CEOFF;
      ST_DO_CEOFF: begin
        if (pop_fire_i) begin
          a_d     = 3'(ADDR_COL0);
          first_d = 1'b0;
          if (!rem_last) begin
            state_d = ST_DO_CMD1;
            rem_d   = rem_after;
            s_d     = rem_next;
          end else if (two_plane && !p_q) begin
            state_d = ST_DO_CMD1;
            p_d     = 1'b1;
            rem_d   = cur_op.plane[1].mask;
            s_d     = first_set(cur_op.plane[1].mask);
            first_d = 1'b1;
          end else begin
            state_d = ST_DO_END;
          end
        end
      end
      ST_DO_END: begin
        if (cur_pre_q) begin
          pre_st_d         = NST_OK;
          done_pend_d[3:2] = {two_plane, 1'b1};
        end else begin
          main_st_d        = NST_OK;
          done_pend_d[1:0] = {two_plane, 1'b1};
        end
        if (use_retry) begin
          state_d      = ST_FT_CMD;
          ft_default_d = 1'b1;
        end else begin
          state_d = ST_DONE;
        end
      end
      // Program: 80h, address, data of each sector (85h between non-contiguous sectors),
      // 11h and t_dbsy after plane 0 of a two-plane program, 10h at the end.
      ST_PG_CMD1:    if (pop_fire_i) state_d = ST_PG_ADDR;
      ST_PG_ADDR: begin
        if (pop_fire_i) begin
          a_d = a_q + 1'b1;
          if (a_q == 3'(ADDR_LAST)) begin
            state_d = ST_PG_ADL;
          end
        end
      end
      ST_PG_ADL:     if (pop_fire_i) state_d = ST_PG_DIN;
      ST_PG_CHG_CMD: begin
        if (pop_fire_i) begin
          state_d = ST_PG_CHG_ADDR;
          a_d     = 3'(ADDR_COL0);
        end
      end
      ST_PG_CHG_ADDR: begin
        if (pop_fire_i) begin
          a_d = a_q + 1'b1;
          if (a_q == 3'(ADDR_COL1)) begin
            state_d = ST_PG_CHG_CCS;
          end
        end
      end
      ST_PG_CHG_CCS: if (pop_fire_i) state_d = ST_PG_DIN;
      ST_PG_DIN: begin
        if (pop_fire_i) begin
          rem_d = rem_after;
          s_d   = rem_next;
          if (rem_last) begin
            state_d = ST_PG_CMD2;
          end else if (contiguous) begin
            state_d = ST_PG_DIN;
          end else begin
            state_d = ST_PG_CHG_CMD;
          end
        end
      end
      ST_PG_CMD2: begin
        if (pop_fire_i) begin
          if (two_plane && !p_q) begin
            state_d = ST_PG_DBSY;
          end else begin
            state_d = ST_CF_WB;
            bp_d    = BP_PE;
          end
        end
      end
      ST_PG_DBSY: begin
        if (pop_fire_i) begin
          state_d = ST_PG_CMD1;
          p_d     = 1'b1;
          rem_d   = cur_op.plane[1].mask;
          s_d     = first_set(cur_op.plane[1].mask);
          a_d     = 3'(ADDR_COL0);
        end
      end
      // Erase: 60h, row, D1h and t_dbsy (plane 0 of two-plane), 60h, row, D0h.
      ST_ER_CMD1:    if (pop_fire_i) state_d = ST_ER_ADDR;
      ST_ER_ADDR: begin
        if (pop_fire_i) begin
          a_d = a_q + 1'b1;
          if (a_q == 3'(ADDR_LAST)) begin
            state_d = ST_ER_CMD2;
          end
        end
      end
      ST_ER_CMD2: begin
        if (pop_fire_i) begin
          a_d = 3'(ADDR_ROW0);
          if (two_plane && !p_q) begin
            state_d = ST_ER_DBSY;
            p_d     = 1'b1;
          end else begin
            state_d = ST_CF_WB;
            bp_d    = BP_PE;
          end
        end
      end
      ST_ER_DBSY:    if (pop_fire_i) state_d = ST_ER_CMD1;
      ST_FREE_WAIT: begin
        if (free_need_q == '0) begin
          state_d          = ST_DONE;
          done_pend_d[1:0] = {main_op.two_plane, 1'b1};
        end
      end
      ST_DONE: begin
        if (done_valid_o && done_ready_i) begin
          done_pend_d = done_pend_q & ~done_sel;
        end
        if ((done_pend_q & ~done_sel) == '0 && done_valid_o && done_ready_i) begin
          if (timeout_q || !cur_pre_q) begin
            state_d      = ST_IDLE;
            main_release = 1'b1;
            cur_pre_d    = 1'b0;
          end else begin
            // The preempting read is complete: resume the program or erase; its
            // time-out count continues from where the suspend left it.
            state_d     = ST_SC_CMD;
            sc_idx_d    = OPC_RESUME;
            bp_d        = BP_PE;
            cur_pre_d   = 1'b0;
            tmo_load_d  = 1'b0;
            pre_release = 1'b1;
          end
        end
      end
      default:       state_d = ST_IDLE;
    endcase

    // Ready from status polling (or R/B): go on with what the die was busy with.
    if ((state_q == ST_BUSY) && poll_ready) begin
      unique case (bp_q)
        BP_READ: begin
          if (two_plane && !p_q) begin
            state_d = ST_RC_CMD1;
            p_d     = 1'b1;
            a_d     = 3'(ADDR_COL0);
          end else begin
            state_d = ST_ALLOC;
            p_d     = 1'b0;
          end
        end
        BP_PE: begin
          state_d   = ST_FREE_WAIT;
          main_st_d = poll_sr[SR_FAIL] ? NST_FAIL : NST_OK;
        end
        BP_RESET: begin
          state_d          = ST_DONE;
          main_st_d        = NST_OK;
          done_pend_d[1:0] = 2'b01;
        end
        BP_FEAT: begin
          if (ft_default_q) begin
            state_d = ST_DONE;
          end else begin
            state_d = ST_RC_CMD1;
            a_d     = 3'(ADDR_COL0);
          end
        end
        BP_SUSPEND: begin
          state_d      = use_retry ? ST_FT_CMD : ST_RC_CMD1;
          ft_default_d = 1'b0;
          p_d          = 1'b0;
          a_d          = 3'(ADDR_COL0);
        end
        default: begin
          state_d = ST_DONE;
        end
      endcase
    end
  end

  // The status byte kept with each operation for its completion.
  always_ff @(posedge clk_i) begin
    if ((state_q == ST_BUSY) && poll_ready) begin
      if (cur_pre_q) begin
        pre_sr_q <= poll_sr;
      end else begin
        main_sr_q <= poll_sr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      bp_q         <= BP_READ;
      cur_pre_q    <= 1'b0;
      p_q          <= 1'b0;
      rem_q        <= '0;
      s_q          <= '0;
      a_q          <= '0;
      first_q      <= 1'b0;
      ft_default_q <= 1'b0;
      sc_idx_q     <= OPC_RESET;
      tmo_load_q   <= 1'b0;
      timeout_q    <= 1'b0;
      main_st_q    <= NST_OK;
      pre_st_q     <= NST_OK;
      done_pend_q  <= '0;
    end else begin
      state_q      <= state_d;
      bp_q         <= bp_d;
      cur_pre_q    <= cur_pre_d;
      p_q          <= p_d;
      rem_q        <= rem_d;
      s_q          <= s_d;
      a_q          <= a_d;
      first_q      <= first_d;
      ft_default_q <= ft_default_d;
      sc_idx_q     <= sc_idx_d;
      tmo_load_q   <= tmo_load_d;
      timeout_q    <= timeout_d;
      main_st_q    <= main_st_d;
      pre_st_q     <= pre_st_d;
      done_pend_q  <= done_pend_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bus op of the current state.
  // ---------------------------------------------------------------------------------------
  logic     [                    7:0] addr_byte;
  logic     [                    7:0] cmd_byte;
  opc_idx_e                           cmd_idx;
  logic                               sec_raw;
  logic     [idn_cfg_pkg::T_BITS-1:0] sec_t;

  always_comb begin
    unique case (a_q)
      3'd0:    addr_byte = (state_q == ST_RC_ADDR) ? 8'h00 : col[7:0];
      3'd1:    addr_byte = (state_q == ST_RC_ADDR) ? 8'h00 : col[15:8];
      3'd2:    addr_byte = row[7:0];
      3'd3:    addr_byte = row[15:8];
      default: addr_byte = row[23:16];
    endcase
  end

  always_comb begin
    unique case (state_q)
      ST_FT_CMD:     cmd_idx = OPC_SET_FEAT;
      ST_RC_CMD1:    cmd_idx = OPC_READ_1;
      ST_RC_CMD2:    cmd_idx = (two_plane && !p_q) ? OPC_READ_2PLANE : OPC_READ_2;
      ST_DO_CMD1:    cmd_idx = (two_plane && first_q) ? OPC_CHG_RCOL_ENH : OPC_CHG_RCOL_1;
      ST_DO_CMD2:    cmd_idx = OPC_CHG_RCOL_2;
      ST_PG_CMD1:    cmd_idx = OPC_PROG_1;
      ST_PG_CHG_CMD: cmd_idx = OPC_CHG_WCOL;
      ST_PG_CMD2:    cmd_idx = (two_plane && !p_q) ? OPC_PROG_2PLANE : OPC_PROG_2;
      ST_ER_CMD1:    cmd_idx = OPC_ERASE_1;
      ST_ER_CMD2:    cmd_idx = (two_plane && !p_q) ? OPC_ERASE_2PLANE : OPC_ERASE_2;
      default:       cmd_idx = sc_idx_q;
    endcase
  end

  assign cmd_byte = regs_i.opcode[cmd_idx];
  assign sec_raw  = cur_op.plane[p_q].raw;
  assign sec_t    = cur_op.plane[p_q].t;

  always_comb begin
    seq_pop = '0;
    seq_pop.die = LDIE_BITS'(LDIE);
    seq_pop.kind = POP_WAIT;
    seq_pop.tag = cur_op.plane[p_q].tag;
    seq_pop.sector = s_q;
    seq_pop.t = sec_t;
    seq_pop.raw = sec_raw;
    seq_pop.scramble = regs_i.scramble_en && !sec_raw;
    seq_pop.seed = scramble_seed(row, 4'(s_q), regs_i.scramble_key);
    seq_pop.len = sec_raw ? LEN_BITS'(SLOT_BYTES) : CW_LEN[sec_t];
    seq_pop.feat_data = ft_default_q ? regs_i.retry_default :
                      regs_i.retry_table[4'(cur_op.plane[0].retry_idx - 1'b1)];
    seq_bus_req = 1'b1;
    unique case (state_q)
      ST_FT_CMD, ST_RC_CMD1, ST_RC_CMD2, ST_SC_CMD, ST_DO_CMD1, ST_DO_CMD2,
      ST_PG_CMD1, ST_PG_CHG_CMD, ST_PG_CMD2, ST_ER_CMD1, ST_ER_CMD2: begin
        seq_pop.kind     = POP_CMD;
        seq_pop.byte_val = cmd_byte;
      end
      ST_RC_ADDR, ST_DO_ADDR, ST_PG_ADDR, ST_PG_CHG_ADDR, ST_ER_ADDR: begin
        seq_pop.kind     = POP_ADDR;
        seq_pop.byte_val = addr_byte;
      end
      ST_FT_ADDR: begin
        seq_pop.kind     = POP_ADDR;
        seq_pop.byte_val = regs_i.retry_feat_addr;
      end
      ST_FT_ADL, ST_PG_ADL: begin
        seq_pop.wait_cycles = regs_i.t_adl;
      end
      ST_DO_RHW: begin
        seq_pop.wait_cycles = regs_i.t_rhw;
      end
      ST_DO_CCS, ST_PG_CHG_CCS: begin
        seq_pop.wait_cycles = regs_i.t_ccs;
      end
      ST_PG_DBSY, ST_ER_DBSY: begin
        seq_pop.wait_cycles = regs_i.t_dbsy;
      end
      ST_CF_WB: begin
        seq_pop.wait_cycles = regs_i.t_wb;
      end
      ST_FT_TFEAT: begin
        seq_pop.wait_cycles = regs_i.t_feat;
      end
      ST_FT_DATA: begin
        seq_pop.kind = POP_FEAT;
      end
      ST_DO_DOUT: begin
        seq_pop.kind = POP_DOUT;
        seq_pop.slot = {rd_frame_q[p_q], s_q};
      end
      ST_PG_DIN: begin
        seq_pop.kind = POP_DIN;
        seq_pop.slot = {cur_op.plane[p_q].frame, s_q};
      end
      ST_FT_CEOFF, ST_CF_CEOFF, ST_DO_CEOFF: begin
        seq_pop.kind = POP_CE_OFF;
      end
      default: begin
        seq_bus_req = 1'b0;
      end
    endcase
  end

  // Data phases: sector data out (one phase per sector) and the program phase.
  assign bus_data_o = (state_q == ST_DO_CMD1) || (state_q == ST_DO_ADDR) ||
                      (state_q == ST_DO_CMD2) || (state_q == ST_DO_CCS) ||
                      (state_q == ST_DO_DOUT) || (state_q == ST_DO_RHW) ||
                      (state_q == ST_DO_CEOFF) || (state_q == ST_PG_CMD1) ||
                      (state_q == ST_PG_ADDR) || (state_q == ST_PG_ADL) ||
                      (state_q == ST_PG_CHG_CMD) || (state_q == ST_PG_CHG_ADDR) ||
                      (state_q == ST_PG_CHG_CCS) || (state_q == ST_PG_DIN) ||
                      (state_q == ST_PG_CMD2) || (state_q == ST_PG_DBSY);

  // Register fields and op flags this context does not use (cache_next is not built;
  // preempt is decided by the intake slot).
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, cur_op.preempt, cur_op.cache_next, main_op.preempt,
                           main_op.cache_next, pre_op.preempt, pre_op.cache_next};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_free_valid_held :
  assert property (@(posedge clk_i) (free_valid_o && !free_ready_i) |=> free_valid_o);
  assert_free_frame_stable :
  assert property (@(posedge clk_i) (free_valid_o && !free_ready_i) |=> $stable(free_frame_o));
  assert_bus_req_held_until_fire :
  assert property (@(posedge clk_i) (bus_req_o && !pop_fire_i) |=> (bus_req_o && $stable(pop_o)));
  assert_fire_only_when_requested :
  assert property (@(posedge clk_i) pop_fire_i |-> bus_req_o);
  assert_alloc_req_held_until_grant :
  assert property (@(posedge clk_i) (alloc_req_o && !alloc_gnt_i) |=> alloc_req_o);
`endif

endmodule
