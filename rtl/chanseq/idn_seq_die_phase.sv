// idn_seq_die_phase: phase engine of one die context. Runs one bus job of the die's
// operation as phy ops, one op per accepted cycle: set features, a page read command
// (two-plane: 32h, t_dbsy, plane 1 in the same phase), a single command (reset, suspend,
// resume; RESET LUN with its row), the data out of a read, a program or an erase.
// With cache_i a read's last confirm is 31h; a program's is 15h with cache_late_i high at
// its last data-in (decided there: cf_o, cf_cache_o), else 10h; with cw_ok_i instead the
// phase ends with CE off and the confirm waits off the bus, up to cache_wait cycles, for
// cache_late_i, then goes alone in a control phase. Command jobs end with t_wb, CE off.
// Data moves in one data phase per plane: one column address, then the sectors back to
// back, each its pitch on the packed page; a change column (05h-E0h, 85h) only at a gap of
// the mask. A data phase ends early at a sector boundary when another die's control phase
// waits (split_i) and resumes with a change column. Each sector's op is offered only
// shortly before the previous one ends on the bus (pacing): a command waits one sector.
// Latency: the first op of a job is offered the cycle after start_i; then one op per cycle
// while granted, a data phase's next sector paced after the previous one. done_o is
// high with the accepted last op of the job.
// Handshakes: start_i is a one-cycle request taken only while idle; bus_req_o is held with
// a stable pop_o until pop_fire_i (it is low while pacing; the bus stays granted). abort_i
// (a channel flush: the adapter drops the ops sent) ends the job at once, without done_o.
module idn_seq_die_phase #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           LDIE      = 0,
    parameter type                   nand_op_t = logic,
    parameter type                   phy_op_t  = logic
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                         regs_i,
    // Job request from the operation flow
    input  logic                                                           start_i,
    input  idn_seq_pkg::seq_job_e                                          job_i,
    input  idn_enc_pkg::opc_idx_e                                          sc_idx_i,
    input  logic                                                           cache_i,
    input  logic                                                           cache_late_i,
    input  logic                                                           cw_ok_i,
    input  logic                                                           cont_i,
    output logic                                                           cf_o,
    output logic                                                           cf_cache_o,
    input  logic                                                           ft_default_i,
    input  logic                                                           split_i,
    input  logic                                                           abort_i,
    output logic                                                           idle_o,
    output logic                                                           done_o,
    // Operation of the job and the read's frames
    input  nand_op_t                                                       op_i,
    input  logic                   [1:0][idn_cfg_pkg::frame_bits(CFG)-1:0] rd_frame_i,
    // Bus: request, data phase (not a control phase), accepted op, op payload
    output logic                                                           bus_req_o,
    output logic                                                           bus_data_o,
    input  logic                                                           pop_fire_i,
    output phy_op_t                                                        pop_o
);

  import idn_enc_pkg::*;
  import idn_seq_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned SEC_BITS = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned ROW_BITS = 24;
  localparam logic [2:0] ADDR_COL0 = 3'd0;  // address cycle index: column byte 0
  localparam logic [2:0] ADDR_COL1 = 3'd1;  // column byte 1, last of a column-only address
  localparam logic [2:0] ADDR_ROW0 = 3'd2;  // first row cycle (erase starts here)
  localparam logic [2:0] ADDR_ROW1 = 3'd3;  // second row cycle
  localparam logic [2:0] ADDR_LAST = 3'd4;  // last row cycle
  // Pacing of a data phase: the next sector's op is offered this many cycles after the
  // current one was accepted, a little less than the current one's entries on the bus (one
  // byte group per entry), so that it reaches the adapter before the current one ends and a
  // split can still be decided at that sector boundary (ops in the bus register slice are
  // committed). Every sector moves its pitch, at least the pitch at t_min.
  localparam int unsigned PACE_MARGIN = 8;
  localparam int unsigned MIN_ENTRIES = idn_cfg_pkg::sector_pitch(CFG, CFG.t_min) / CFG.dq_beats;
  localparam int unsigned PACE_MIN = (MIN_ENTRIES > 2 * PACE_MARGIN) ?
                                     MIN_ENTRIES - PACE_MARGIN : PACE_MARGIN;
  localparam int unsigned PACE_BITS = $clog2(PACE_MIN + 1);
  localparam int unsigned CW_BITS = 16;  // regs_i.cache_wait

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_phase: invalid configuration");
  end
  if ($bits(nand_op_t) <= 1 || $bits(phy_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_phase: type parameters must be overridden");
  end


  // ---------------------------------------------------------------------------------------
  // States: every state but PH_IDLE emits one phy op and advances when it is accepted.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [5:0] {
    PH_IDLE,
    FT_CMD,       // set features: EFh
    FT_ADDR,      // feature address
    FT_ADL,       // t_adl
    FT_DATA,      // P1..P4
    FT_TFEAT,     // t_feat on the bus, from the last parameter to the next command
    FT_CEOFF,     // end of the feature phase
    RC_CMD1,      // page read: 00h
    RC_ADDR,      // 2 column (zero) and 3 row cycles
    RC_CMD2,      // 30h, or 32h for plane 0 of a two-plane read
    RC_DBSY,      // t_dbsy after 32h, then plane 1
    SC_CMD,       // single command: reset, suspend, resume, RESET LUN
    SC_ADDR,      // RESET LUN: 3 row cycles (the die's LUN address)
    CF_WB,        // t_wb after a confirm command
    CF_CEOFF,     // end of a confirm phase
    DO_RR,        // t_rr: from ready to the first read strobe of the read's data out
    DO_CMD1,      // 06h (if valid) for the first column of each plane of a read, else 05h
    DO_ADDR,      // 2 column cycles (06h: and 3 row cycles)
    DO_CMD2,      // E0h
    DO_CCS,       // t_ccs
    DO_DOUT,      // sector data out into its slot
    DO_PACE,      // no op: the next sector waits until the current one is nearly sent
    DO_RHW,       // t_rhw, before a change column or the end of the phase
    DO_CEOFF,     // end of the plane's data phase, or a split
    PG_CMD1,      // 80h
    PG_ADDR,      // column of the first sector and row
    PG_ADL,       // t_adl
    PG_CHG_CMD,   // 85h
    PG_CHG_ADDR,  // 2 column cycles
    PG_CHG_CCS,   // t_ccs
    PG_DIN,       // sector data in from its slot
    PG_PACE,      // no op: the next sector waits until the current one is nearly sent
    PG_CEOFF,     // split of the program's data phase; it resumes with 85h
    PG_CW_CEOFF,  // end of the data phase: the confirm waits for the continuation
    PG_CW_WAIT,   // no op, off the bus: the die waits for its continuation
    PG_CMD2,      // 10h, or 11h after plane 0 of a two-plane program
    PG_DBSY,      // t_dbsy after 11h, then plane 1
    ER_CMD1,      // 60h
    ER_ADDR,      // 3 row cycles
    ER_CMD2,      // D0h, or D1h after plane 0 of a two-plane erase
    ER_DBSY       // t_dbsy after D1h, then plane 1
  } phase_e;

  phase_e                   state_q;
  phase_e                   state_d;
  opc_idx_e                 sc_idx_q;  // single command of SC_CMD
  logic                     cache_q;  // confirm with 31h (read) or 15h (program)
  logic                     p_q;  // plane
  logic                     p_d;
  logic     [  SECTORS-1:0] rem_q;  // sectors of the plane still to transfer
  logic     [  SECTORS-1:0] rem_d;
  logic     [ SEC_BITS-1:0] s_q;  // current sector
  logic     [ SEC_BITS-1:0] s_d;
  logic     [          2:0] a_q;  // address cycle index
  logic     [          2:0] a_d;
  logic                     first_q;  // first column address of a plane
  logic                     first_d;
  logic                     pl_end_q;  // the last data out of the plane has been sent
  logic                     pl_end_d;
  logic                     split_q;  // the data out phase ends at this sector boundary
  logic                     split_d;
  logic                     follow_q;  // the sector sent last is followed by the next one
  logic                     follow_d;
  logic     [PACE_BITS-1:0] pace_q;  // cycles until the next sector's op is offered
  logic     [PACE_BITS-1:0] pace_d;
  logic                     pace_end;
  logic     [  CW_BITS-1:0] cw_cnt_q;  // cycles left of the confirm wait
  logic                     cw_go;  // the last data-in ends: the confirm waits off the bus
  logic                     cw_end;  // the confirm wait ends: the confirm is decided
  logic                     cw_own_q;  // the confirm runs in a control phase of its own
  logic                     cont_q;  // the program continues a cache sequence

  // ---------------------------------------------------------------------------------------
  // Decoded fields of the operation at the current position
  // ---------------------------------------------------------------------------------------
  logic                     two_plane;
  logic     [ ROW_BITS-1:0] row;
  logic     [ SEC_BITS-1:0] rem_next;
  logic     [  SECTORS-1:0] rem_after;
  logic                     rem_last;
  logic                     contiguous;  // the next sector of the mask is the next one

  logic                     plane0_last;  // plane 0 of a two-plane job ends
  logic                     plane_first;  // first column address of a plane of a read, 06h
  logic                     enh_ok;  // Change Read Column Enhanced (06h) is valid
  logic                     addr_last;  // last address cycle of the current state
  logic                     fire;
  logic                     sc_lun;  // the single command is RESET LUN: row cycles follow
  logic                     start_lun;  // ... for the job that starts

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

  assign two_plane   = op_i.two_plane;
  assign row         = ROW_BITS'({op_i.plane[p_q].block, op_i.plane[p_q].page});
  assign rem_after   = rem_q & ~(SECTORS'(1) << s_q);
  assign rem_next    = first_set(rem_after);
  assign rem_last    = (rem_after == '0);
  // Every data out and data in moves the sector's pitch (the codeword and its pad on the
  // packed page), so the die's column lands on the next sector's start: contiguous
  // sectors follow in the data phase, and only a gap of the mask needs a change column.
  assign contiguous  = !rem_last && (32'(rem_next) == 32'(s_q) + 1);
  assign plane0_last = two_plane && !p_q;
  assign enh_ok      = regs_i.opcode_valid[OPC_CHG_RCOL_ENH];
  assign plane_first = first_q && enh_ok;
  assign fire        = pop_fire_i;
  assign sc_lun      = (sc_idx_q == OPC_RESET_LUN);
  assign start_lun   = (job_i == JOB_SINGLE) && (sc_idx_i == OPC_RESET_LUN);

  // A column-only address (change column) ends at ADDR_COL1; the 06h that starts the data
  // out of each plane of a read (one- or two-plane, after 30h or a cache read step) carries
  // the row of the job's op too, so the die outputs that plane's register whatever page it
  // was given last (a cache continuation's, the other plane of a two-plane read). With 06h
  // not valid every data out starts with 05h, column-only: the die outputs the plane it was
  // given last, which is the op's own, since no op is formed that would need 06h to name
  // its plane (no two-plane read, no cache read step into the other plane; die scheduler
  // and idn_seq_die_chain).
  always_comb begin
    unique case (state_q)
      DO_ADDR:     addr_last = (a_q == ADDR_LAST) || ((a_q == ADDR_COL1) && !plane_first);
      PG_CHG_ADDR: addr_last = (a_q == ADDR_COL1);
      default:     addr_last = (a_q == ADDR_LAST);
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Next state, by job. Each block gives the state after the accepted op of its states.
  // ---------------------------------------------------------------------------------------
  phase_e first_state;
  phase_e nxt_feat;
  phase_e nxt_cmd;
  phase_e nxt_dout;
  phase_e nxt_prog;
  phase_e nxt_erase;
  phase_e nxt_pace;

  always_comb begin : first_of_job
    unique case (job_i)
      JOB_FEAT:  first_state = FT_CMD;
      JOB_READ:  first_state = RC_CMD1;
      JOB_DOUT:  first_state = DO_RR;
      JOB_PROG:  first_state = PG_CMD1;
      JOB_ERASE: first_state = ER_CMD1;
      default:   first_state = SC_CMD;
    endcase
  end

  // Set features: EFh, address, t_adl, parameters, t_feat, CE off.
  always_comb begin : next_feature
    unique case (state_q)
      FT_CMD:   nxt_feat = FT_ADDR;
      FT_ADDR:  nxt_feat = FT_ADL;
      FT_ADL:   nxt_feat = FT_DATA;
      FT_DATA:  nxt_feat = FT_TFEAT;
      FT_TFEAT: nxt_feat = FT_CEOFF;
      default:  nxt_feat = PH_IDLE;
    endcase
  end

  // Page read command, single command, and the confirm tail (t_wb, CE off).
  always_comb begin : next_command
    unique case (state_q)
      RC_CMD1: nxt_cmd = RC_ADDR;
      RC_ADDR: nxt_cmd = addr_last ? RC_CMD2 : RC_ADDR;
      RC_CMD2: nxt_cmd = plane0_last ? RC_DBSY : CF_WB;
      RC_DBSY: nxt_cmd = RC_CMD1;
      SC_CMD:  nxt_cmd = sc_lun ? SC_ADDR : CF_WB;
      SC_ADDR: nxt_cmd = addr_last ? CF_WB : SC_ADDR;
      CF_WB:   nxt_cmd = CF_CEOFF;
      default: nxt_cmd = PH_IDLE;
    endcase
  end

  // Data out: one phase per plane, plane 0 then plane 1; contiguous sectors back to back,
  // a change column at a gap of the mask, the phase split at a sector boundary when
  // another die's control phase waits. After each sector but the plane's last the engine
  // paces (DO_PACE) and decides at the end of the pacing: split, next sector, or change
  // column.
  always_comb begin : next_data_out
    unique case (state_q)
      DO_RR:   nxt_dout = DO_CMD1;
      DO_CMD1: nxt_dout = DO_ADDR;
      DO_ADDR: nxt_dout = addr_last ? DO_CMD2 : DO_ADDR;
      DO_CMD2: nxt_dout = DO_CCS;
      DO_CCS:  nxt_dout = DO_DOUT;
      DO_DOUT: nxt_dout = rem_last ? DO_RHW : DO_PACE;
      DO_RHW:  nxt_dout = (pl_end_q || split_q) ? DO_CEOFF : DO_CMD1;
      default: nxt_dout = (!pl_end_q || plane0_last) ? DO_CMD1 : PH_IDLE;
    endcase
  end

  // The pacing ends: the decision of the sector boundary. A program's data phase splits
  // with a CE release and resumes with a change write column (85h), which an ECC sector
  // gets anyway.
  assign pace_end = ((state_q == DO_PACE) || (state_q == PG_PACE)) && (pace_q == '0);

  always_comb begin : next_after_pace
    if (state_q == PG_PACE) begin
      nxt_pace = split_i ? PG_CEOFF : (follow_q ? PG_DIN : PG_CHG_CMD);
    end else begin
      nxt_pace = (follow_q && !split_i) ? DO_DOUT : DO_RHW;
    end
  end

  // Program: 80h, address, data of each sector (85h between non-contiguous sectors),
  // 11h and t_dbsy after plane 0 of a two-plane program, 10h and the confirm tail.
  always_comb begin : next_program
    unique case (state_q)
      PG_CMD1:     nxt_prog = PG_ADDR;
      PG_ADDR:     nxt_prog = addr_last ? PG_ADL : PG_ADDR;
      PG_ADL:      nxt_prog = PG_DIN;
      PG_CHG_CMD:  nxt_prog = PG_CHG_ADDR;
      PG_CHG_ADDR: nxt_prog = addr_last ? PG_CHG_CCS : PG_CHG_ADDR;
      PG_CHG_CCS:  nxt_prog = PG_DIN;
      PG_DIN:      nxt_prog = !rem_last ? PG_PACE : (cw_go ? PG_CW_CEOFF : PG_CMD2);
      PG_CEOFF:    nxt_prog = PG_CHG_CMD;
      PG_CW_CEOFF: nxt_prog = PG_CW_WAIT;
      PG_CMD2:     nxt_prog = plane0_last ? PG_DBSY : CF_WB;
      default:     nxt_prog = PG_CMD1;
    endcase
  end

  // Erase: 60h, row, D1h and t_dbsy (plane 0 of two-plane), 60h, row, D0h, confirm tail.
  always_comb begin : next_erase
    unique case (state_q)
      ER_CMD1: nxt_erase = ER_ADDR;
      ER_ADDR: nxt_erase = addr_last ? ER_CMD2 : ER_ADDR;
      ER_CMD2: nxt_erase = plane0_last ? ER_DBSY : CF_WB;
      default: nxt_erase = ER_CMD1;
    endcase
  end

  always_comb begin : next_state
    state_d = state_q;
    if (abort_i) begin
      state_d = PH_IDLE;
    end else if (start_i) begin
      state_d = first_state;
    end else if (pace_end) begin
      state_d = nxt_pace;
    end else if (cw_end) begin
      state_d = PG_CMD2;
    end else if (fire) begin
      unique case (state_q)
        FT_CMD, FT_ADDR, FT_ADL, FT_DATA, FT_TFEAT, FT_CEOFF: state_d = nxt_feat;
        RC_CMD1, RC_ADDR, RC_CMD2, RC_DBSY, SC_CMD, SC_ADDR, CF_WB, CF_CEOFF: state_d = nxt_cmd;
        DO_RR, DO_CMD1, DO_ADDR, DO_CMD2, DO_CCS, DO_DOUT, DO_RHW, DO_CEOFF: state_d = nxt_dout;
        PG_CMD1, PG_ADDR, PG_ADL, PG_CHG_CMD, PG_CHG_ADDR, PG_CHG_CCS, PG_DIN, PG_CEOFF, PG_CMD2,
        PG_DBSY, PG_CW_CEOFF:
        state_d = nxt_prog;
        ER_CMD1, ER_ADDR, ER_CMD2, ER_DBSY: state_d = nxt_erase;
        default: state_d = PH_IDLE;
      endcase
    end
  end

  // The job ends with its CE off: the feature or confirm phase, or the last sector's data
  // out phase.
  assign done_o = fire && ((state_q == FT_CEOFF) || (state_q == CF_CEOFF) ||
                           ((state_q == DO_CEOFF) && pl_end_q && !plane0_last));
  assign idle_o = (state_q == PH_IDLE);

  // A program's confirm is decided as the engine enters it (the confirm op then stays
  // stable until the bus takes it).
  assign cf_o = (state_d == PG_CMD2) && (state_q != PG_CMD2);
  assign cf_cache_o = cache_late_i;

  // Confirm wait: at the last data-in of the last plane, with no continuation in the slot
  // and the wait allowed (cw_ok_i, registered control of idn_seq_die_chain), the data
  // phase ends with CE off (the bus goes to other dies; the die keeps its data-in open
  // across CE high, as for a split) and the engine waits. It ends when the continuation is
  // in the slot (15h), when the wait is no longer allowed or cache_wait cycles have passed
  // (10h); the confirm then goes in a control phase of its own. A channel flush (abort_i)
  // ends it at once like any job.
  assign cw_go = cw_ok_i && !cache_late_i && !plane0_last;
  assign cw_end = (state_q == PG_CW_WAIT) && (cache_late_i || !cw_ok_i || (cw_cnt_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_cnt_q <= '0;
    end else if (fire && (state_q == PG_DIN) && (state_d == PG_CW_CEOFF)) begin
      cw_cnt_q <= regs_i.cache_wait;
    end else if (((state_q == PG_CW_CEOFF) || (state_q == PG_CW_WAIT)) && (cw_cnt_q != '0)) begin
      cw_cnt_q <= cw_cnt_q - 1'b1;
    end
  end

  // A program that continues a cache sequence asks for the bus as a control phase would
  // (its first op, 80h): the data phase of another die is split at its next sector
  // boundary and the bus goes to it first. Its predecessor is in the array, and its data-in
  // must end before that program does for the cache register to hide tPROG; a plain data
  // phase of another die (up to a two-plane page) would take longer. Once granted, the
  // phase is a data phase like any other (split by control phases, not by data phases).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cont_q <= 1'b0;
    end else if (start_i) begin
      cont_q <= cont_i && (job_i == JOB_PROG);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_own_q <= 1'b0;
    end else if (start_i || abort_i) begin
      cw_own_q <= 1'b0;
    end else if (cw_end) begin
      cw_own_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Position: address cycle, plane, sector walk.
  // ---------------------------------------------------------------------------------------
  always_comb begin : next_address
    a_d = a_q;
    if (start_i) begin
      a_d = ((job_i == JOB_ERASE) || start_lun) ? ADDR_ROW0 : ADDR_COL0;
    end else if (fire) begin
      unique case (state_q)
        RC_ADDR, DO_ADDR, PG_ADDR, PG_CHG_ADDR, ER_ADDR, SC_ADDR: a_d = a_q + 1'b1;
        PG_CHG_CMD, DO_DOUT, DO_CEOFF, PG_DBSY, RC_DBSY:          a_d = ADDR_COL0;
        ER_CMD2:                                                  a_d = ADDR_ROW0;
        default:                                                  a_d = a_q;
      endcase
    end
  end

  always_comb begin : next_plane
    p_d = p_q;
    if (start_i) begin
      p_d = 1'b0;
    end else if (fire && plane0_last) begin
      unique case (state_q)
        DO_CEOFF: p_d = pl_end_q;
        PG_DBSY:  p_d = 1'b1;
        RC_DBSY:  p_d = 1'b1;
        ER_CMD2:  p_d = 1'b1;
        default:  p_d = p_q;
      endcase
    end
  end

  always_comb begin : next_sector
    rem_d   = rem_q;
    s_d     = s_q;
    first_d = first_q;
    if (start_i) begin
      rem_d   = op_i.plane[0].mask;
      s_d     = first_set(op_i.plane[0].mask);
      first_d = 1'b1;
    end else if (fire) begin
      unique case (state_q)
        PG_DIN: begin
          rem_d = rem_after;
          s_d   = rem_next;
        end
        PG_DBSY: begin
          rem_d = op_i.plane[1].mask;
          s_d   = first_set(op_i.plane[1].mask);
        end
        DO_DOUT: begin
          first_d = 1'b0;
          if (!rem_last) begin
            rem_d = rem_after;
            s_d   = rem_next;
          end
        end
        DO_CEOFF: begin
          if (pl_end_q && plane0_last) begin
            rem_d   = op_i.plane[1].mask;
            s_d     = first_set(op_i.plane[1].mask);
            first_d = 1'b1;
          end
        end
        default: begin
          rem_d = rem_q;
        end
      endcase
    end
  end

  // End of the plane with each data out; split at the end of the pacing after it.
  always_comb begin : next_data_out_end
    pl_end_d = pl_end_q;
    split_d  = split_q;
    follow_d = follow_q;
    if (start_i) begin
      pl_end_d = 1'b0;
      split_d  = 1'b0;
      follow_d = 1'b0;
    end else if (fire && (state_q == DO_DOUT)) begin
      pl_end_d = rem_last;
      split_d  = 1'b0;
      follow_d = contiguous;
    end else if (fire && (state_q == PG_DIN)) begin
      follow_d = contiguous;
    end else if (pace_end) begin
      split_d = split_i;
    end
  end

  // Pacing count: loaded with each data out or data in (the plane's last is not paced).
  always_comb begin : next_pace
    pace_d = pace_q;
    if (fire && ((state_q == DO_DOUT) || (state_q == PG_DIN))) begin
      pace_d = PACE_BITS'(PACE_MIN);
    end else if (((state_q == DO_PACE) || (state_q == PG_PACE)) && (pace_q != '0)) begin
      pace_d = pace_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= PH_IDLE;
      sc_idx_q <= OPC_RESET;
      cache_q  <= 1'b0;
      p_q      <= 1'b0;
      rem_q    <= '0;
      s_q      <= '0;
      a_q      <= '0;
      first_q  <= 1'b0;
      pl_end_q <= 1'b0;
      split_q  <= 1'b0;
      follow_q <= 1'b0;
      pace_q   <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        sc_idx_q <= sc_idx_i;
        cache_q  <= cache_i;
      end else if (cf_o) begin
        cache_q <= cache_late_i;
      end
      p_q      <= p_d;
      rem_q    <= rem_d;
      s_q      <= s_d;
      a_q      <= a_d;
      first_q  <= first_d;
      pl_end_q <= pl_end_d;
      split_q  <= split_d;
      follow_q <= follow_d;
      pace_q   <= pace_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bus op of the current state.
  // ---------------------------------------------------------------------------------------
  logic     [                    7:0] addr_byte;
  logic     [                   15:0] col_mark;
  opc_idx_e                           cmd_idx;
  opc_idx_e                           read_cf_idx;  // confirm of the last plane of a read
  opc_idx_e                           prog_cf_idx;  // confirm of the last plane of a program
  logic                               sec_raw;
  logic     [idn_cfg_pkg::T_BITS-1:0] sec_t;

  // The column of the current sector (s_q * sector_pitch(t)) is put in by the channel's
  // encoder from the op's sector and t (col_mark); a page read's column is zero.
  always_comb begin : address_byte
    unique case (a_q)
      ADDR_ROW0: addr_byte = row[7:0];
      ADDR_ROW1: addr_byte = row[15:8];
      ADDR_LAST: addr_byte = row[23:16];
      default:   addr_byte = 8'h00;
    endcase
  end

  always_comb begin : column_mark
    col_mark = LEN_PITCH;
    if (state_q != RC_ADDR) begin
      if (a_q == ADDR_COL0) begin
        col_mark = LEN_COL_LO;
      end else if (a_q == ADDR_COL1) begin
        col_mark = LEN_COL_HI;
      end
    end
  end

  assign read_cf_idx = cache_q ? OPC_READ_CACHE_SEQ : OPC_READ_2;
  assign prog_cf_idx = cache_q ? OPC_PROG_CACHE : OPC_PROG_2;

  always_comb begin : command_index
    unique case (state_q)
      FT_CMD:     cmd_idx = OPC_SET_FEAT;
      RC_CMD1:    cmd_idx = OPC_READ_1;
      RC_CMD2:    cmd_idx = plane0_last ? OPC_READ_2PLANE : read_cf_idx;
      DO_CMD1:    cmd_idx = plane_first ? OPC_CHG_RCOL_ENH : OPC_CHG_RCOL_1;
      DO_CMD2:    cmd_idx = OPC_CHG_RCOL_2;
      PG_CMD1:    cmd_idx = OPC_PROG_1;
      PG_CHG_CMD: cmd_idx = OPC_CHG_WCOL;
      PG_CMD2:    cmd_idx = plane0_last ? OPC_PROG_2PLANE : prog_cf_idx;
      ER_CMD1:    cmd_idx = OPC_ERASE_1;
      ER_CMD2:    cmd_idx = plane0_last ? OPC_ERASE_2PLANE : OPC_ERASE_2;
      default:    cmd_idx = sc_idx_q;
    endcase
  end

  assign sec_raw = op_i.plane[p_q].raw;
  assign sec_t   = op_i.plane[p_q].t;

  always_comb begin : bus_op
    pop_o = '0;
    pop_o.die = LDIE_BITS'(LDIE);
    pop_o.kind = POP_WAIT;
    pop_o.tag = op_i.plane[p_q].tag;
    pop_o.sector = s_q;
    pop_o.t = sec_t;
    pop_o.raw = sec_raw;
    pop_o.scramble = regs_i.scramble_en && !sec_raw;
    // The page's seed (sector index 0): the encoder advances it to the sector's column.
    pop_o.seed = scramble_seed(row, 4'h0, regs_i.scramble_key);
    pop_o.len = LEN_PITCH;
    pop_o.feat_data = 32'(ft_default_i ? FEAT_DEFAULT : op_i.plane[0].retry_idx);
    bus_req_o = 1'b1;
    unique case (state_q)
      FT_CMD, RC_CMD1, RC_CMD2, SC_CMD, DO_CMD1, DO_CMD2, PG_CMD1, PG_CHG_CMD, PG_CMD2,
      ER_CMD1, ER_CMD2: begin
        pop_o.kind     = POP_CMD;
        pop_o.byte_val = 8'(cmd_idx);
      end
      RC_ADDR, DO_ADDR, PG_ADDR, PG_CHG_ADDR, ER_ADDR, SC_ADDR: begin
        pop_o.kind     = POP_ADDR;
        pop_o.byte_val = addr_byte;
        pop_o.len      = col_mark;
      end
      FT_ADDR: begin
        pop_o.kind     = POP_ADDR;
        pop_o.byte_val = regs_i.retry_feat_addr;
      end
      FT_ADL, PG_ADL:                                      pop_o.wait_cycles = regs_i.t_adl;
      DO_RHW:                                              pop_o.wait_cycles = regs_i.t_rhw;
      DO_RR:                                               pop_o.wait_cycles = regs_i.t_rr;
      // From E0h to the first read strobe t_ccs; the adapter adds t_clr and t_ar
      // (idn_phy_tx_timing).
      DO_CCS, PG_CHG_CCS:                                  pop_o.wait_cycles = regs_i.t_ccs;
      PG_DBSY, ER_DBSY, RC_DBSY:                           pop_o.wait_cycles = regs_i.t_dbsy;
      CF_WB:                                               pop_o.wait_cycles = regs_i.t_wb;
      FT_TFEAT:                                            pop_o.wait_cycles = regs_i.t_feat;
      FT_DATA:                                             pop_o.kind = POP_FEAT;
      DO_DOUT: begin
        pop_o.kind = POP_DOUT;
        pop_o.slot = {rd_frame_i[p_q], s_q};
      end
      PG_DIN: begin
        pop_o.kind = POP_DIN;
        pop_o.slot = {op_i.plane[p_q].frame, s_q};
      end
      FT_CEOFF, CF_CEOFF, DO_CEOFF, PG_CEOFF, PG_CW_CEOFF: pop_o.kind = POP_CE_OFF;
      default:                                             bus_req_o = 1'b0;
    endcase
  end

  // Data phases: the data out phases of a read and the program phase (a confirm sent after
  // the confirm wait is a control phase, and so is a cache continuation's first request).
  always_comb begin : data_phase
    unique case (state_q)
      DO_RR, DO_CMD1, DO_ADDR, DO_CMD2, DO_CCS, DO_DOUT, DO_PACE, DO_RHW, DO_CEOFF, PG_ADDR,
      PG_ADL, PG_CHG_CMD, PG_CHG_ADDR, PG_CHG_CCS, PG_DIN, PG_PACE, PG_CEOFF, PG_DBSY,
      PG_CW_CEOFF:
      bus_data_o = 1'b1;
      PG_CMD1: bus_data_o = !cont_q;
      PG_CMD2: bus_data_o = !cw_own_q;
      default: bus_data_o = 1'b0;
    endcase
  end

  // Register fields and op flags the engine does not use.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, op_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_start_only_when_idle :
  assert property (@(posedge clk_i) start_i |-> (state_q == PH_IDLE));
  assert_bus_req_held_until_fire :
  assert property (@(posedge clk_i)
    (bus_req_o && !pop_fire_i && !abort_i) |=> (bus_req_o && $stable(
      pop_o
  )));
  assert_fire_only_when_requested :
  assert property (@(posedge clk_i) pop_fire_i |-> bus_req_o);
  assert_confirm_wait_off_the_bus :
  assert property (@(posedge clk_i) (state_q == PG_CW_WAIT) |-> !bus_req_o);
  assert_confirm_wait_only_for_the_last_plane :
  assert property (@(posedge clk_i) (state_q == PG_CW_CEOFF) |-> (p_q == two_plane));
  assert_confirm_wait_ends_in_the_confirm :
  assert property (@(posedge clk_i) (cw_end && !abort_i) |=> (state_q == PG_CMD2));
  // The rows of a data out's 06h, its scrambler seed and its tags come from op_i, which
  // stays the job's op from start_i to the end (a cache sequence's prior op, not its
  // continuation, for the prior op's data out).
  assert_data_out_op_stable :
  assert property (@(posedge clk_i)
    (state_q inside {DO_RR, DO_CMD1, DO_ADDR, DO_CMD2, DO_CCS, DO_DOUT, DO_PACE, DO_RHW,
                     DO_CEOFF}) |-> $stable(
      {
        op_i.plane[0].block,
        op_i.plane[0].page,
        op_i.plane[0].tag,
        op_i.plane[1].block,
        op_i.plane[1].page,
        op_i.plane[1].tag
      }
  ));
  // No 06h while its opcode-table entry is not valid; no two-plane data out then either
  // (its plane 1 would need 06h to leave plane 0).
  assert_no_chg_rcol_enh_while_not_valid :
  assert property (@(posedge clk_i)
    (bus_req_o && (state_q == DO_CMD1) && (cmd_idx == OPC_CHG_RCOL_ENH)) |-> enh_ok);
  assert_no_two_plane_data_out_without_chg_rcol_enh :
  assert property (@(posedge clk_i) ((state_q == DO_CMD1) && two_plane) |-> enh_ok);
  // A two-plane program or erase runs only with its first plane's confirm valid and Read
  // Status Enhanced (78h) for the status of each plane after it.
  assert_two_plane_program_with_its_opcodes :
  assert property (@(posedge clk_i)
    ((state_q == PG_CMD2) && plane0_last) |->
    (regs_i.opcode_valid[OPC_PROG_2PLANE] && regs_i.opcode_valid[OPC_READ_STATUS_ENH]));
  assert_two_plane_erase_with_its_opcodes :
  assert property (@(posedge clk_i)
    ((state_q == ER_CMD2) && plane0_last) |->
    (regs_i.opcode_valid[OPC_ERASE_2PLANE] && regs_i.opcode_valid[OPC_READ_STATUS_ENH]));
`endif

endmodule
