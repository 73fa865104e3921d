// idn_enc_pkg: field encodings of Idaho-NFC that do not depend on the configuration:
// descriptor and completion layouts, status codes, the NAND opcode table with its ONFI
// reset values, NAND status-register bits, the register map and the register struct that
// the register file drives into the core units. Only types, constants and functions.
package idn_enc_pkg;

  import idn_cfg_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Submission descriptor, 64 bytes, little-endian dwords.
  //   dw0 [3:0] opcode  [4] raw  [11:5] t  [15:12] retry_max  [23:16] tag  [31:24] die
  //   dw1 [15:0] block (plane in bit 0)  [31:16] page
  //   dw2 [15:0] sector mask  [19:16] segment count  [23:20] retry_first (read-retry table
  //       entry of the first retry)  [24] meta_en  [26:25] XOR idx (stripe id or
  //       stripe-table entry)  [31:27] XOR arg (by opcode, see the XOR section below)
  //   dw3 user metadata word
  //   bytes 16..63: eight 48-bit scatter segments, segment i at byte 16 + 6 i
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    DESC_OP_READ    = 4'h1,
    DESC_OP_PROGRAM = 4'h2,
    DESC_OP_ERASE   = 4'h3,
    DESC_OP_RESET   = 4'h4,
    DESC_OP_REBUILD    = 4'h5,  // rebuild a page of a stripe from its other pages
    DESC_OP_XOR_PARITY = 4'h6   // program the parity page of a stripe (closes it)
  } desc_op_e;

  typedef struct packed {
    logic [5:0]  len_gran;   // length in 64-byte granules, 0 means 64 (4 KiB)
    logic [41:0] addr_gran;  // host address bits [47:6]
  } sg_seg_t;

  localparam int unsigned SEG_BITS = $bits(sg_seg_t);

  // Descriptor dword 2 bits [31:25]: the XOR parity fields (doc/units/xor.rst). The member
  // of desc_t that carries them keeps its former name rsvd2 while the front end still
  // reads it under that name.
  localparam int unsigned XOR_ARG_BITS = 5;
  localparam int unsigned XOR_IDX_BITS = 2;

  typedef struct packed {
    logic [XOR_ARG_BITS-1:0] arg;  // dw2[31:27]: by opcode (see the XOR section below)
    logic [XOR_IDX_BITS-1:0] idx;  // dw2[26:25]: stripe id or stripe-table entry
  } desc_xor_t;

  typedef struct packed {
    sg_seg_t [SG_SEGMENTS-1:0] seg;          // bytes 16..63, segment 0 lowest
    logic [31:0]               user_meta;    // dw3
    desc_xor_t                 rsvd2;        // dw2[31:25]: the XOR fields (arg, idx)
    logic                      meta_en;      // dw2[24]: per-sector metadata from/to host
    logic [3:0]                retry_first;
    logic [3:0]                seg_count;
    logic [15:0]               sector_mask;
    logic [15:0]               page;
    logic [15:0]               block;
    logic [7:0]                die;
    logic [7:0]                tag;
    logic [3:0]                retry_max;
    logic [6:0]                t;
    logic                      raw;
    logic [3:0]                opcode;
  } desc_t;

  // ---------------------------------------------------------------------------------------
  // Completion entry, 16 bytes.
  //   dw0 [7:0] tag  [15:8] status  [17:16] ring  [21:18] retries used
  //       [22] abort_late (the abort arrived after the die executed the command; the status is
  //       the NAND result)  [24:23] plane_fail (plane 0, plane 1 of a two-plane program or
  //       erase reported FAIL)  [25] xor_rebuild  [30:26] xor_info  [31] phase
  //   dw1 [15:0] failed sector mask  [31:16] erased sector mask
  //   dw2 [7:0] largest corrected bit count of a sector  [23:8] total corrected bits
  //   dw3 [15:0] descriptor index in its ring
  // ---------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_SUCCESS       = 8'h00,  // every selected sector delivered
    ST_UNCORRECTABLE = 8'h01,  // a sector failed decoding after all retries
    ST_ERASED        = 8'h02,  // every selected sector read as erased
    ST_CRC_ERROR     = 8'h03,  // a sector decoded but failed its CRC check
    ST_PROGRAM_FAIL  = 8'h04,  // status register FAIL after program
    ST_ERASE_FAIL    = 8'h05,  // status register FAIL after erase
    ST_TIMEOUT       = 8'h06,  // die did not become ready in time; die was reset
    ST_AXI_ERROR     = 8'h07,  // SLVERR or DECERR on a data transfer
    ST_ABORTED       = 8'h08,  // aborted by tag before the die executed it
    ST_RESET_FAIL    = 8'h09,  // a reset command: the die did not become ready
    ST_CHAN_RESET    = 8'h0A,  // ended by a channel reset (another die timed out)
    ST_BUF_ECC       = 8'h0B,  // uncorrectable error in the sector buffer
    ST_XOR_ERROR     = 8'h0C,  // the XOR part failed: cpl_t.xor_info holds the xor_cause_e
    ST_DIE_OFFLINE   = 8'h0D,  // the die is offline (its recovery reset failed): not sent
    ST_PAIR_ERROR    = 8'h0E,  // a sector's codec records did not pair: not delivered
    ST_CTRL_ECC      = 8'h0F,  // uncorrectable error in the command's own record (tag table,
                               // descriptor buffer, scheduler payload): ended by the block
    ST_BAD_OPCODE    = 8'h10,
    ST_BAD_ADDRESS   = 8'h11,  // die, block or page out of range
    ST_BAD_T         = 8'h12,  // t outside [t_min, t_max] on an ECC operation
    ST_BAD_MASK      = 8'h13,  // empty mask, bits past the page, or partial program
    ST_BAD_SGL       = 8'h14,  // segment count, length sum or 4 KiB crossing
    ST_TAG_BUSY      = 8'h15,  // the tag is already in flight
    // Execution statuses continue at 20h (10h to 1Fh are validation statuses).
    ST_AXI_TIMEOUT   = 8'h20   // a host transfer got no AXI response within TIMEOUT_AXI
  } cpl_status_e;

  typedef struct packed {
    logic [15:0] rsvd3;
    logic [15:0] desc_index;
    logic [7:0]  rsvd2;
    logic [15:0] total_corrected;
    logic [7:0]  max_corrected;
    logic [15:0] erased_mask;
    logic [15:0] failed_mask;
    logic        phase;
    logic [4:0]  xor_info;         // cause (ST_XOR_ERROR) or failed member die (rebuild)
    logic        xor_rebuild;      // the data was rebuilt from its stripe
    logic [1:0]  plane_fail;
    logic        abort_late;
    logic [3:0]  retries;
    logic [1:0]  ring;
    logic [7:0]  status;
    logic [7:0]  tag;
  } cpl_t;

  // ---------------------------------------------------------------------------------------
  // XOR parity across dies (doc/units/xor.rst). desc_t.rsvd2.arg by opcode:
  //   PROGRAM     bit XOR_ARG_ADD: a data page of stripe idx; other bits zero
  //   READ        bit XOR_ARG_AUTO: rebuild the sectors that stay failed after the retries
  //               from stripe-table entry idx; other bits zero
  //   XOR_PARITY  the number of data pages of stripe idx (1 .. dies - 1)
  //   REBUILD     zero; idx is the stripe-table entry
  // cpl_t.xor_info: the xor_cause_e with ST_XOR_ERROR; with xor_rebuild and a status other
  // than ST_SUCCESS, the die of the first member page that stopped a sector's rebuild.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned XOR_ARG_ADD = 0;  // bit of the arg field (PROGRAM)
  localparam int unsigned XOR_ARG_AUTO = 0;  // bit of the arg field (READ)

  typedef enum logic [3:0] {
    XE_NONE       = 4'd0,
    XE_BAD_INDEX  = 4'd1,  // stripe id at or above the open-stripe limit
    XE_BAD_FIELDS = 4'd2,  // reserved arg bits, raw with XOR, bad parity-program fields
    XE_DUP_DIE    = 4'd3,  // a data page's die already in the stripe, or the parity die
    XE_COUNT      = 4'd4,  // more data pages than the close's count, or a second close
    XE_BROKEN     = 4'd5,  // a data page was stopped after its data was accumulated
    XE_DROPPED    = 4'd6,  // the stripe was dropped while its close waited
    XE_TABLE      = 4'd7,  // the stripe-table entry does not list the die, or < 2 dies
    XE_BUF_ECC    = 4'd8   // a member word of a rebuild had a double-bit buffer error
  } xor_cause_e;

  // Commands from the front end to idn_xor and the unit's responses.
  typedef enum logic [3:0] {
    XCMD_ADD       = 4'd0,  // bind a data page's frame to a stripe
    XCMD_ADD_END   = 4'd1,  // the data page's data is in (keep) or it was stopped
    XCMD_CLOSE     = 4'd2,  // close a stripe: parity die, count of data pages
    XCMD_PARITY    = 4'd3,  // read the parity page out into a frame
    XCMD_DROP      = 4'd4,  // discard a stripe
    XCMD_RB_START  = 4'd5,  // start a rebuild context: output frame, mask, member count
    XCMD_RB_MEMBER = 4'd6,  // a corrected member sector is in a slot: absorb it
    XCMD_RB_FAIL   = 4'd7,  // a member will not deliver these sectors
    XCMD_RB_END    = 4'd8   // every member read ended: clear and free the context
  } xor_cmd_e;

  typedef enum logic [2:0] {
    XRSP_ADD    = 3'd0,  // XCMD_ADD answered (cause)
    XRSP_READY  = 3'd1,  // a close has all its data pages (cause)
    XRSP_PARITY = 3'd2,  // the parity page is in its frame; the stripe is free
    XRSP_DROP   = 3'd3,  // the stripe was discarded and is free
    XRSP_TAKEN  = 3'd4,  // a member slot was read (the slot may be released)
    XRSP_SECTOR = 3'd5,  // a rebuilt sector is in its slot
    XRSP_RB_END = 3'd6   // the rebuild context is free: sectors not rebuilt, failed die
  } xor_rsp_e;

  // ---------------------------------------------------------------------------------------
  // NAND operations inside the block (scheduler, sequencer).
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    NOP_READ    = 2'd0,
    NOP_PROGRAM = 2'd1,
    NOP_ERASE   = 2'd2,
    NOP_RESET   = 2'd3
  } nand_op_e;

  typedef enum logic [2:0] {
    NST_OK       = 3'd0,
    NST_FAIL     = 3'd1,  // status register FAIL bit set
    NST_TIMEOUT  = 3'd2,  // busy past the operation's time-out; die reset issued
    NST_ABORTED  = 3'd3,  // dropped from a queue by abort
    NST_FLUSHED  = 3'd4,  // ended by a channel reset before it completed
    NST_RST_FAIL = 3'd5,  // reset (FFh) issued, die not ready within t_rst and time-out
    NST_BUF_ECC  = 3'd6,  // program data-in met a double-bit buffer error: not confirmed,
                          // the die's page register cleared by FFh
    NST_OFFLINE  = 3'd7   // the die is offline: the operation was not sent to it
  } nand_status_e;

  // ONFI status register bits.
  localparam int unsigned SR_FAIL = 0;
  localparam int unsigned SR_FAILC = 1;
  localparam int unsigned SR_ARDY = 5;
  localparam int unsigned SR_RDY = 6;
  localparam int unsigned SR_WP_N = 7;

  // ---------------------------------------------------------------------------------------
  // Opcode table: index, reset value, and whether the entry has a default.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    OPC_RESET           = 5'd0,   // FFh
    OPC_READ_ID         = 5'd1,   // 90h
    OPC_READ_STATUS     = 5'd2,   // 70h
    OPC_READ_1          = 5'd3,   // 00h  page read, first cycle
    OPC_READ_2          = 5'd4,   // 30h  page read, confirm
    OPC_READ_CACHE_SEQ  = 5'd5,   // 31h  cache read, next page
    OPC_READ_CACHE_END  = 5'd6,   // 3Fh  cache read, last page
    OPC_READ_2PLANE     = 5'd7,   // 32h  two-plane read, first plane confirm
    OPC_CHG_RCOL_1      = 5'd8,   // 05h  change read column
    OPC_CHG_RCOL_ENH    = 5'd9,   // 06h  change read column enhanced (plane select)
    OPC_CHG_RCOL_2      = 5'd10,  // E0h  change read column, confirm
    OPC_PROG_1          = 5'd11,  // 80h  page program, first cycle
    OPC_PROG_2          = 5'd12,  // 10h  page program, confirm
    OPC_PROG_2PLANE     = 5'd13,  // 11h  two-plane program, first plane confirm
    OPC_PROG_CACHE      = 5'd14,  // 15h  cache program confirm
    OPC_CHG_WCOL        = 5'd15,  // 85h  change write column
    OPC_ERASE_1         = 5'd16,  // 60h  block erase, first cycle
    OPC_ERASE_2         = 5'd17,  // D0h  block erase, confirm
    OPC_ERASE_2PLANE    = 5'd18,  // D1h  two-plane erase, first plane confirm
    OPC_SET_FEAT        = 5'd19,  // EFh
    OPC_GET_FEAT        = 5'd20,  // EEh
    OPC_SUSPEND         = 5'd21,  // vendor specific, no default
    OPC_RESUME          = 5'd22,  // vendor specific, no default
    OPC_READ_STATUS_ENH = 5'd23,  // 78h  read status enhanced (per plane, row address)
    OPC_RESET_LUN       = 5'd24   // FAh  reset of one LUN (used with RECOV_CTRL.reset_lun)
  } opc_idx_e;

  localparam int unsigned NUM_OPC_USED = 25;

  function automatic logic [7:0] opcode_reset_value(input logic [4:0] idx);
    case (idx)
      OPC_RESET:           return 8'hFF;
      OPC_READ_ID:         return 8'h90;
      OPC_READ_STATUS:     return 8'h70;
      OPC_READ_1:          return 8'h00;
      OPC_READ_2:          return 8'h30;
      OPC_READ_CACHE_SEQ:  return 8'h31;
      OPC_READ_CACHE_END:  return 8'h3F;
      OPC_READ_2PLANE:     return 8'h32;
      OPC_CHG_RCOL_1:      return 8'h05;
      OPC_CHG_RCOL_ENH:    return 8'h06;
      OPC_CHG_RCOL_2:      return 8'hE0;
      OPC_PROG_1:          return 8'h80;
      OPC_PROG_2:          return 8'h10;
      OPC_PROG_2PLANE:     return 8'h11;
      OPC_PROG_CACHE:      return 8'h15;
      OPC_CHG_WCOL:        return 8'h85;
      OPC_ERASE_1:         return 8'h60;
      OPC_ERASE_2:         return 8'hD0;
      OPC_ERASE_2PLANE:    return 8'hD1;
      OPC_SET_FEAT:        return 8'hEF;
      OPC_GET_FEAT:        return 8'hEE;
      OPC_READ_STATUS_ENH: return 8'h78;
      OPC_RESET_LUN:       return 8'hFA;
      default:             return 8'h00;
    endcase
  endfunction

  function automatic logic opcode_reset_valid(input logic [4:0] idx);
    return (32'(idx) < NUM_OPC_USED) && (idx != OPC_SUSPEND) && (idx != OPC_RESUME);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register map (APB byte offsets, 32-bit registers). See doc/registers.rst.
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;  // RO "IDNF"
  localparam logic [11:0] REG_CFG_INFO = 12'h004;  // RO configuration summary
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;  // RO
  localparam logic [11:0] REG_ERR_CAUSE = 12'h010;  // W1C
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;  // W1C
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_IRQ_COAL = 12'h01C;
  localparam logic [11:0] REG_ABORT = 12'h020;  // WO, write starts an abort
  localparam logic [11:0] REG_ERASED_THRESH = 12'h024;
  localparam logic [11:0] REG_SCRAMBLE_KEY = 12'h028;
  localparam logic [11:0] REG_POLL_INTERVAL = 12'h02C;
  localparam logic [11:0] REG_TIMEOUT_READ = 12'h030;
  localparam logic [11:0] REG_TIMEOUT_PROG = 12'h034;
  localparam logic [11:0] REG_TIMEOUT_ERASE = 12'h038;
  localparam logic [11:0] REG_TIMEOUT_MISC = 12'h03C;
  localparam logic [11:0] REG_T_WC = 12'h040;
  localparam logic [11:0] REG_T_ADL = 12'h044;
  localparam logic [11:0] REG_T_WHR = 12'h048;
  localparam logic [11:0] REG_T_RHW = 12'h04C;
  localparam logic [11:0] REG_T_WB = 12'h050;
  localparam logic [11:0] REG_T_CCS = 12'h054;
  localparam logic [11:0] REG_T_RR = 12'h058;
  localparam logic [11:0] REG_T_FEAT = 12'h05C;
  localparam logic [11:0] REG_T_DBSY = 12'h060;
  localparam logic [11:0] REG_RING_BASE = 12'h080;  // + 16 r: BASE_LO, +4 BASE_HI
  localparam logic [11:0] REG_RING_SIZE = 12'h088;  // + 16 r: [3:0] log2 size [15:8] weight
  localparam logic [11:0] REG_RING_DOORBELL = 12'h08C;  // + 16 r: new tail index
  localparam logic [11:0] REG_CPL_BASE_LO = 12'h0C0;
  localparam logic [11:0] REG_CPL_BASE_HI = 12'h0C4;
  localparam logic [11:0] REG_CPL_SIZE = 12'h0C8;  // [3:0] log2 size
  localparam logic [11:0] REG_CPL_HEAD = 12'h0CC;  // firmware's consumed index
  localparam logic [11:0] REG_CPL_TAIL = 12'h0D0;  // RO
  localparam logic [11:0] REG_RING_HEAD = 12'h0E0;  // + 4 r, RO
  localparam logic [11:0] REG_OPCODE = 12'h100;  // + 4 i: [7:0] opcode [8] valid
  localparam logic [11:0] REG_RETRY_FEAT = 12'h180;  // [7:0] feature address [8] valid
  localparam logic [11:0] REG_RETRY_DEFAULT = 12'h184;  // P1..P4 written after a retry
  localparam logic [11:0] REG_RETRY_TABLE = 12'h1C0;  // + 4 i: P1..P4 of entry i
  localparam logic [11:0] REG_STAT_CPL = 12'h200;  // RO completions written
  localparam logic [11:0] REG_STAT_CORR = 12'h204;  // RO corrected bits, total
  // ONFI bus timings added to the PHY-interface timings above, in core cycles.
  localparam logic [11:0] REG_T_CS = 12'h240;  // CE setup before the first command cycle
  localparam logic [11:0] REG_T_CH = 12'h244;  // CE hold after the last cycle
  localparam logic [11:0] REG_T_CALS = 12'h248;  // CLE/ALE setup
  localparam logic [11:0] REG_T_CALH = 12'h24C;  // CLE/ALE hold
  localparam logic [11:0] REG_T_CLR = 12'h250;  // CLE low to RE low
  localparam logic [11:0] REG_T_AR = 12'h254;  // ALE low to RE low
  localparam logic [11:0] REG_T_RPRE = 12'h258;  // read preamble (DQS gate before data out)
  localparam logic [11:0] REG_T_RPST = 12'h25C;  // read postamble
  localparam logic [11:0] REG_T_WPRE = 12'h260;  // write preamble
  localparam logic [11:0] REG_T_WPST = 12'h264;  // write postamble
  localparam logic [11:0] REG_T_CEH = 12'h268;  // CE high hold between bus phases of a die
  localparam logic [11:0] REG_T_WW = 12'h26C;  // write-protect high to first WE
  localparam logic [11:0] REG_T_RST = 12'h270;  // reset (FFh) busy time before status
  localparam logic [11:0] REG_T_CBSY = 12'h274;  // cache program busy before the next data
  localparam logic [11:0] REG_T_RCBSY = 12'h278;  // cache read busy (31h/3Fh) before data
  // Scheduling and suspend limits.
  localparam logic [11:0] REG_RB_WIRED = 12'h280;  // [7:0] channel c completes busy by R/B
  localparam logic [11:0] REG_SUSPEND_CTRL = 12'h284;  // [3:0] max suspends [31:16] min resume
  localparam logic [11:0] REG_SCHED_CTRL = 12'h288;  // [7:0] reads that may pass a program
  // Fault reporting.
  localparam logic [11:0] REG_ERR_CHAN = 12'h28C;  // RO/W1C [7:0] channels reset
  localparam logic [11:0] REG_DESC_ERR = 12'h290;  // RO [1:0] ring [31:16] index, fetch error
  localparam logic [11:0] REG_CPL_ERR = 12'h294;  // RO [15:0] completion slot that failed
  localparam logic [11:0] REG_STAT_BUF_ECC = 12'h298;  // RO single-bit buffer errors corrected
  localparam logic [11:0] REG_DIE_OFFLINE = 12'h29C;  // RO bit d: die d is offline
  localparam logic [11:0] REG_DIE_ONLINE = 12'h2A0;  // WO bit d: reset die d, back in service
  localparam logic [11:0] REG_STAT_ABORT_MISS = 12'h2A4;  // RO aborts that matched no tag
  // Host time-out, recovery and command-memory checks.
  localparam logic [11:0] REG_TIMEOUT_AXI = 12'h2A8;  // core cycles an AXI response may take
  localparam logic [11:0] REG_RECOV_CTRL = 12'h2AC;  // [3:0] re-issues [8] FAh for one die
  localparam logic [11:0] REG_STAT_ABORT_LATE = 12'h2B0;  // RO aborts after the completion
  localparam logic [11:0] REG_STAT_CTRL_ECC = 12'h2B4;  // RO single-bit command-memory fixes
  localparam logic [11:0] REG_STAT_DESC_DROP = 12'h2B8;  // RO descriptors failed fetches dropped
  localparam logic [11:0] REG_READ_MERGE = 12'h2BC;  // [15:0] read plane-pair merge window
  localparam logic [11:0] REG_STAT_REISSUE = 12'h2C0;  // RO reads re-issued after a reset
  localparam logic [11:0] REG_STAT_AXI_TIMEOUT = 12'h2C4;  // RO AXI responses timed out
  // R/B cross-check, host-bus stalls and the cache-program confirm wait.
  localparam logic [11:0] REG_RB_FAULT = 12'h2C8;  // W1C bit d: die d's R/B disagreed with SR
  localparam logic [11:0] REG_AXI_STALL = 12'h2CC;  // W1C AXI ready waits and IDs held too long
  localparam logic [11:0] REG_CACHE_WAIT = 12'h2D0;  // [15:0] confirm wait for a continuation
  // Ring arbitration burst and per-ring bandwidth regulators.
  localparam logic [11:0] REG_ARB_BURST = 12'h2D4;  // [4r+3:4r] descriptors per turn of ring r
  localparam logic [11:0] REG_RING_RATE = 12'h2E0;  // + 4r: [15:0] bytes per 256 cycles, [16] WC
  localparam logic [11:0] REG_RING_BURST = 12'h2F0;  // + 4r: [23:0] bucket depth in bytes

  // Reset values of the registers added above (cycles at 400 MHz).
  localparam logic [15:0] RST_T_CS = 16'd8;
  localparam logic [15:0] RST_T_CH = 16'd2;
  localparam logic [15:0] RST_T_CALS = 16'd6;
  localparam logic [15:0] RST_T_CALH = 16'd2;
  localparam logic [15:0] RST_T_CLR = 16'd4;
  localparam logic [15:0] RST_T_AR = 16'd4;
  localparam logic [15:0] RST_T_RPRE = 16'd6;
  localparam logic [15:0] RST_T_RPST = 16'd4;
  localparam logic [15:0] RST_T_WPRE = 16'd6;
  localparam logic [15:0] RST_T_WPST = 16'd4;
  localparam logic [15:0] RST_T_CEH = 16'd8;
  localparam logic [15:0] RST_T_WW = 16'd40;
  localparam logic [15:0] RST_T_RST = 16'd400;
  localparam logic [15:0] RST_T_CBSY = 16'd400;
  localparam logic [15:0] RST_T_RCBSY = 16'd400;
  localparam logic [7:0] RST_RB_WIRED = 8'hFF;
  localparam logic [3:0] RST_SUSPEND_MAX = 4'd4;
  localparam logic [15:0] RST_RESUME_MIN = 16'd2000;
  localparam logic [7:0] RST_READ_PASS_MAX = 8'd16;
  localparam logic [15:0] RST_MERGE_WAIT = 16'd2048;
  localparam logic [31:0] RST_TIMEOUT_AXI = 32'd1_048_576;
  localparam logic [31:0] MIN_TIMEOUT_AXI = 32'd256;  // writes below are clamped to this
  localparam logic [3:0] RST_REISSUE_MAX = 4'd2;
  localparam logic [15:0] RST_READ_MERGE_WAIT = 16'd256;
  localparam logic [15:0] RST_CACHE_WAIT = 16'd4096;
  localparam logic [3:0] RST_ARB_BURST = 4'd1;
  localparam logic [23:0] RST_RING_BURST = 24'h01_0000;
  localparam int unsigned RING_RATE_PERIOD = 256;  // core cycles per token refill

  localparam logic [31:0] ID_VALUE = 32'h464E_4449;  // "IDNF" little-endian

  // CTRL bits.
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SCRAMBLE = 1;
  // STATUS bits.
  localparam int unsigned STATUS_IDLE = 0;
  localparam int unsigned STATUS_FATAL = 1;
  localparam int unsigned CTRL_SUSPEND = 2;
  localparam int unsigned CTRL_POLL_RB = 3;  // 1: wait on R/B, 0: poll status

  // ERR_CAUSE bits.
  localparam int unsigned ERR_DOORBELL = 0;  // doorbell index past the ring size
  localparam int unsigned ERR_DESC_AXI = 1;  // AXI error on a descriptor fetch
  localparam int unsigned ERR_CPL_AXI = 2;  // AXI error on a completion write
  localparam int unsigned ERR_CHAN_RESET = 3;  // a channel was reset after a die time-out
  localparam int unsigned ERR_BUF_ECC = 4;  // double-bit error in the sector buffer
  localparam int unsigned ERR_DIE_OFFLINE = 5;  // a die was taken offline
  localparam int unsigned ERR_CODEC_PAIR = 6;  // a sector's codec records did not pair
  localparam int unsigned ERR_FLUSH = 7;  // a channel flush ended by its time-out
  localparam int unsigned ERR_CTRL_ECC = 8;  // uncorrectable error in a command memory
  localparam int unsigned ERR_AXI_TIMEOUT = 9;  // an AXI response did not come in time
  localparam int unsigned ERR_RB_FAULT = 10;  // a die's R/B disagreed with its status register
  localparam int unsigned ERR_AXI_STALL = 11;  // an AXI ready wait or ID wait past TIMEOUT_AXI
  localparam int unsigned ERR_CTRL_FATAL = 12;  // a progress word lost in both copies: fail-stop
  localparam int unsigned ERR_BITS = 13;

  // AXI_STALL bits (sticky, write 1 to clear).
  localparam int unsigned AXI_STALL_AR = 0;  // ARVALID held past TIMEOUT_AXI without ARREADY
  localparam int unsigned AXI_STALL_AW = 1;  // AWVALID held past TIMEOUT_AXI without AWREADY
  localparam int unsigned AXI_STALL_W = 2;  // WVALID held past TIMEOUT_AXI without WREADY
  localparam int unsigned AXI_STALL_RID = 3;  // a read job waited past TIMEOUT_AXI for an ID
  localparam int unsigned AXI_STALL_WID = 4;  // a write job waited past TIMEOUT_AXI for an ID
  localparam int unsigned AXI_STALL_BITS = 5;

  // IRQ bits.
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ERR = 1;

  // ---------------------------------------------------------------------------------------
  // Register struct: what the register file drives into the core units. Static while the
  // block is enabled; firmware changes timings and tables only while idle.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic scramble_en;
    logic suspend_en;
    logic poll_rb;
    logic [15:0] erased_thresh;
    logic [15:0] scramble_key;
    logic [15:0] poll_interval;
    logic [31:0] timeout_read;
    logic [31:0] timeout_prog;
    logic [31:0] timeout_erase;
    logic [31:0] timeout_misc;
    logic [15:0] t_wc;
    logic [15:0] t_adl;
    logic [15:0] t_whr;
    logic [15:0] t_rhw;
    logic [15:0] t_wb;
    logic [15:0] t_ccs;
    logic [15:0] t_rr;
    logic [15:0] t_feat;
    logic [15:0] t_dbsy;
    logic [15:0] t_cs;
    logic [15:0] t_ch;
    logic [15:0] t_cals;
    logic [15:0] t_calh;
    logic [15:0] t_clr;
    logic [15:0] t_ar;
    logic [15:0] t_rpre;
    logic [15:0] t_rpst;
    logic [15:0] t_wpre;
    logic [15:0] t_wpst;
    logic [15:0] t_ceh;
    logic [15:0] t_ww;
    logic [15:0] t_rst;
    logic [15:0] t_cbsy;
    logic [15:0] t_rcbsy;
    logic [7:0] rb_wired;
    logic [3:0] suspend_max;
    logic [15:0] resume_min;
    logic [7:0] read_pass_max;
    logic [15:0] merge_wait;
    logic [15:0] read_merge_wait;
    logic [31:0] timeout_axi;
    logic [3:0] reissue_max;
    logic reset_lun;
    logic [15:0] cache_wait;
    logic [31:0] rb_fault;  // bit d: die d's R/B is not trusted (RB_FAULT)
    logic [3:0][3:0] arb_burst;  // descriptors per turn of ring r (0 counts as 1)
    logic [3:0][15:0] ring_rate;  // bytes per RING_RATE_PERIOD; 0: not regulated
    logic [3:0] ring_rate_wc;  // ring r may exceed its cap while the others are idle
    logic [3:0][23:0] ring_burst;  // bucket depth in bytes
    logic [3:0][HOST_ADDR_BITS-1:0] ring_base;
    logic [3:0][3:0] ring_size_log2;
    logic [3:0][7:0] ring_weight;
    logic [HOST_ADDR_BITS-1:0] cpl_base;
    logic [3:0] cpl_size_log2;
    logic [RING_IDX_BITS-1:0] cpl_head;
    logic [7:0] irq_coal_count;
    logic [23:0] irq_coal_timeout;
    logic [NUM_OPCODES-1:0][7:0] opcode;
    logic [NUM_OPCODES-1:0] opcode_valid;
    logic [7:0] retry_feat_addr;
    logic retry_feat_valid;
    logic [31:0] retry_default;
    logic [15:0][31:0] retry_table;
  } idn_regs_t;

  // Pulses from the register file into the front end.
  typedef struct packed {
    logic [3:0]                    doorbell;   // ring r tail written (valid)
    logic [3:0][RING_IDX_BITS-1:0] ring_tail;  // accepted tail per ring
    logic                          abort_req;  // abort requested (pulse)
    logic [7:0]                    abort_tag;
  } idn_reg_cmd_t;

  // Status from the front end into the register file.
  typedef struct packed {
    logic [3:0][RING_IDX_BITS-1:0] ring_head;       // next descriptor to fetch
    logic [RING_IDX_BITS-1:0]      cpl_tail;        // next completion slot
    logic                          cpl_written;     // one completion written (pulse)
    logic [15:0]                   corrected_bits;  // added this cycle
    logic [ERR_BITS-1:0]           err_set;         // error causes (pulses)
    logic                          idle;            // nothing in flight
    logic                          fatal;           // fail-stopped (STATUS.fatal), level
  } idn_fe_status_t;

  // ---------------------------------------------------------------------------------------
  // Codec job modes and sector results.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CODEC_ENC = 2'd0,  // compute CRC and parity, write metadata, CRC and parity to slot
    CODEC_DEC = 2'd1,  // syndromes, solve, search, correct in place, check CRC
    CODEC_RAW = 2'd2,  // no coding; result returned at once
    CODEC_DISCARD = 2'd3  // from a PHY adapter: drop the records of sector seq, no response
  } codec_mode_e;

  typedef enum logic [2:0] {
    SEC_CLEAN     = 3'd0,  // zero syndromes, CRC good
    SEC_CORRECTED = 3'd1,  // errors corrected in the buffer, CRC good
    SEC_UNCORR    = 3'd2,  // locator degree above t or root count mismatch
    SEC_ERASED    = 3'd3,  // failed to decode, zero bits at or below the erased threshold
    SEC_CRC_ERR   = 3'd4,  // decoded, CRC mismatch (miscorrection caught)
    SEC_DONE      = 3'd5,  // encode or raw job finished
    SEC_BUF_ECC   = 3'd6,  // double-bit error in the buffer while the sector was read
    SEC_PAIR_ERR  = 3'd7   // the job's sequence did not match its records: not corrected
  } sec_status_e;

  // codec_rsp_t.corrected of a SEC_PAIR_ERR response (no bit was corrected): PAIR_FLUSHED
  // when the codec answered the job without pairing because its channel's flush request was
  // high (a sector of a flushed attempt, read again by the re-issue), PAIR_MISMATCH for a
  // pairing mismatch outside a flush (ST_PAIR_ERROR, ERR_CODEC_PAIR).
  localparam logic [7:0] PAIR_MISMATCH = 8'd0;
  localparam logic [7:0] PAIR_FLUSHED = 8'd1;

  // ---------------------------------------------------------------------------------------
  // PHY adapter operations (sequencer to adapter) and events (adapter to sequencer).
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    POP_CMD    = 3'd0,  // one command cycle: CLE with byte
    POP_ADDR   = 3'd1,  // one address cycle: ALE with byte
    POP_DIN    = 3'd2,  // data into the die: len bytes from slot (program)
    POP_DOUT   = 3'd3,  // data out of the die: len bytes into slot (read)
    POP_STATUS = 3'd4,  // read one byte (status or feature data) back to the sequencer
    POP_FEAT   = 3'd5,  // four data bytes into the die (set features), from op.feat_data
    POP_WAIT   = 3'd6,  // hold the bus idle for wait_cycles
    POP_CE_OFF = 3'd7   // deassert CE of the die: end of a bus phase
  } phy_op_e;

  typedef enum logic [1:0] {
    PEV_STATUS   = 2'd0,  // status or feature byte returned
    PEV_DOUT_END = 2'd1,  // a POP_DOUT finished (sector in slot)
    PEV_DIN_END  = 2'd2,  // a POP_DIN finished (sector sent)
    PEV_TIMEOUT  = 2'd3   // a bounded wait of the adapter expired (status or data bytes,
                          // transmit credits); the adapter stops until it is flushed
  } phy_evt_e;

  // Bit of phy_evt_t.data set on PEV_DIN_END when a buffer word of the data sent had a
  // double-bit error (buf_rsp_t.ecc_err); the other data bits of PEV_DIN_END are zero.
  localparam int unsigned PEV_DATA_BUF_ECC = 0;
  // Bit of phy_evt_t.data set on PEV_TIMEOUT when read bytes strobed on the PHY interface
  // (a status byte, data-out bytes) did not arrive; clear when only a transmit credit did
  // not. With it set, every op of the channel before the strobing one had been taken by the
  // PHY, which plays every entry it takes.
  localparam int unsigned PEV_DATA_BYTES_OWED = 0;

  // ---------------------------------------------------------------------------------------
  // DMA job kinds.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DMA_DESC_RD = 2'd0,  // read descriptors: addr, count
    DMA_H2B     = 2'd1,  // host memory to buffer slot through the scatter list
    DMA_B2H     = 2'd2,  // buffer slot to host memory through the scatter list
    DMA_CPL_WR  = 2'd3   // write one 16-byte completion at addr
  } dma_kind_e;

  // AXI response codes.
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ---------------------------------------------------------------------------------------
  // Page-seeded scrambler: 16-bit Fibonacci LFSR x^16 + x^15 + x^13 + x^4 + 1, re-seeded at
  // the start of every sector transfer. One step: out = s[15];
  // s = {s[14:0], s[15] ^ s[14] ^ s[12] ^ s[3]}. A byte takes eight steps, the first output
  // bit is the byte's bit 7. Data byte XOR keystream byte, every byte of the transfer.
  // ---------------------------------------------------------------------------------------
  function automatic logic [15:0] scramble_seed(input logic [23:0] row, input logic [3:0] sector,
                                                input logic [15:0] key);
    logic [15:0] seed;
    seed = row[15:0] ^ {sector, row[23:16], 4'h0} ^ key;
    return (seed == 16'h0) ? 16'h0001 : seed;
  endfunction

endpackage
