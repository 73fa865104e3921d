// Register map of Idaho-NFC: APB4 slave, 32-bit registers, 4 KiB window, byte strobes
// honoured, PSLVERR on an unmapped address. This description is the one source of the
// register map: rtl/regs/gen_regs.py generates the C header (sw/idn_regs.h), the register
// chapter's map (doc/registers_map.rst), the IP-XACT description (doc/ipxact/idn_regs.xml) and
// the register table package (rtl/regs/idn_regs_map_pkg.sv) from it. The register file
// rtl/regs/idn_regfile.sv is hand-written and checked against the table package.
// Timings and tables may be changed only while the block is idle (STATUS.IDLE).

// A register whose write has an effect beyond storing its value (a doorbell, an abort, the
// block enable): a blind write-and-read-back test must not write it.
property idn_wr_effect {
  type = boolean;
  component = reg;
};

// The value a field takes after reset depends on the configuration or on another unit's
// state: a reset test does not compare it.
property idn_hw_value {
  type = boolean;
  component = field;
};

// Fields whose written value is clamped into [idn_min, idn_max] before it is stored.
property idn_min {
  type = longint unsigned;
  component = field;
};
property idn_max {
  type = longint unsigned;
  component = field;
};

addrmap idn_regs {
  name = "Idaho-NFC registers";
  desc = "Control, timing, ring, opcode and retry registers, error causes and interrupts.";
  default regwidth = 32;
  default accesswidth = 32;
  default sw = rw;
  default hw = r;

  // A 16-bit timing in core cycles.
  reg timing_r {
    field {
      desc = "Core cycles.";
    } cycles[15:0];
  };

  // A 32-bit time-out in core cycles.
  reg timeout_r {
    field {
      desc = "Core cycles.";
    } cycles[31:0];
  };

  // A read-only statistics counter kept by the register file.
  reg counter_r {
    field {
      sw = r;
      hw = w;
    } count[31:0] = 0;
  };

  reg {
    name = "Identification";
    field {
      sw = r;
      hw = na;
      desc = "Reads 0x464E4449, \"IDNF\" in little-endian bytes.";
    } value[31:0] = 0x464E4449;
  } ID @ 0x000;

  reg {
    name = "Configuration summary";
    desc = "The configuration the block was built in.";
    field { sw = r; hw = w; idn_hw_value = true; desc = "Channels."; } channels[3:0];
    field { sw = r; hw = w; idn_hw_value = true; desc = "Dies per channel."; } dies[7:4];
    field { sw = r; hw = w; idn_hw_value = true; desc = "Galois field degree m minus 10."; }
      gf_m_minus_10[11:8];
    field { sw = r; hw = w; idn_hw_value = true; desc = "log2 of the number of tags."; }
      log2_tags[15:12];
    field { sw = r; hw = w; idn_hw_value = true; desc = "Largest t."; } t_max[22:16];
    field { sw = r; hw = w; idn_hw_value = true; desc = "Codec lanes."; } codec_lanes[31:24];
  } CFG_INFO @ 0x004;

  reg {
    name = "Control";
    idn_wr_effect = true;
    field { desc = "Enable: fetch descriptors and run commands."; } enable[0:0] = 0;
    field { desc = "Scramble data to and from the flash."; } scramble[1:1] = 0;
    field { desc = "Let reads suspend programs and erases (opcodes must be valid)."; }
      suspend[2:2] = 0;
    field { desc = "Wait on R/B instead of polling status (all channels)."; } poll_rb[3:3] = 0;
  } CTRL @ 0x008;

  reg {
    name = "Status";
    field { sw = r; hw = w; idn_hw_value = true; desc = "Nothing in flight."; } idle[0:0];
    field {
      sw = r;
      hw = w;
      desc = "Fail-stop: a tag's progress word was uncorrectable in both copies
              (ERR_CAUSE.ctrl_fatal). No descriptor is fetched until the block is reset;
              the commands in flight run to their ends as far as their resources allow.";
    } fatal[1:1] = 0;
  } STATUS @ 0x00C;

  reg {
    name = "Error causes";
    desc = "Each bit is set by its event and cleared by writing 1. Any set bit holds
            IRQ_STATUS.ERR.";
    default onwrite = woclr;
    default hwset;
    field { desc = "A doorbell index past its ring size was written and ignored."; }
      doorbell[0:0] = 0;
    field { desc = "AXI error on a descriptor fetch (DESC_ERR holds the descriptor)."; }
      desc_axi[1:1] = 0;
    field { desc = "AXI error on a completion write (CPL_ERR holds the slot)."; }
      cpl_axi[2:2] = 0;
    field {
      desc = "A channel was reset after a fault of its bus (a status byte, data byte or
              transmit credit that did not come; ERR_CHAN holds the channel). A die time-out
              resets that die alone and does not set it.";
    } chan_reset[3:3] = 0;
    field { desc = "Double-bit error in the sector buffer."; } buf_ecc[4:4] = 0;
    field { desc = "A die was taken offline (DIE_OFFLINE holds the dies)."; }
      die_offline[5:5] = 0;
    field { desc = "A sector's codec records did not pair with its job: not delivered."; }
      codec_pair[6:6] = 0;
    field { desc = "A channel flush ended by its time-out (codec acknowledge or credits)."; }
      flush[7:7] = 0;
    field {
      desc = "An uncorrectable error in a command memory (tag table, descriptor buffer,
              scheduler payload): the command it belongs to completed CTRL_ECC.";
    } ctrl_ecc[8:8] = 0;
    field {
      desc = "An AXI response did not come within TIMEOUT_AXI: the transfer's command
              completed AXI_TIMEOUT, or the fetch or completion write was reported as an
              AXI error.";
    } axi_timeout[9:9] = 0;
    field {
      desc = "A die's R/B disagreed with its status register (RB_FAULT holds the dies): its
              operations are waited on by status polling until the bit is cleared.";
    } rb_fault[10:10] = 0;
    field {
      desc = "An AXI address or write-data ready wait, or a job's wait for a free AXI ID,
              lasted past TIMEOUT_AXI (AXI_STALL holds which).";
    } axi_stall[11:11] = 0;
    field {
      desc = "A tag's progress word was uncorrectable in both of its copies: its command
              completed CTRL_ECC, the tag is held out of use and the block is fail-stopped
              (STATUS.fatal) until it is reset.";
    } ctrl_fatal[12:12] = 0;
  } ERR_CAUSE @ 0x010;

  reg {
    name = "Interrupt status";
    field {
      onwrite = woclr;
      hwset;
      desc = "Completion interrupt (coalesced); cleared by writing 1.";
    } cpl[0:0] = 0;
    field {
      sw = r;
      hw = w;
      desc = "Error interrupt: any ERR_CAUSE bit set; clears with ERR_CAUSE.";
    } err[1:1] = 0;
  } IRQ_STATUS @ 0x014;

  reg {
    name = "Interrupt enable";
    field { desc = "Completion interrupt."; } cpl[0:0] = 0;
    field { desc = "Error interrupt."; } err[1:1] = 0;
  } IRQ_ENABLE @ 0x018;

  reg {
    name = "Completion interrupt coalescing";
    field { desc = "Completions per interrupt (0 counts as 1)."; } count[7:0] = 1;
    field {
      desc = "Core cycles from the first completion not yet signalled to the interrupt,
              whatever else is pending (0: off).";
    } timeout[31:8] = 0;
  } IRQ_COAL @ 0x01C;

  reg {
    name = "Abort";
    idn_wr_effect = true;
    field { sw = w; desc = "Tag: abort that command. Reads 0."; } tag[7:0] = 0;
  } ABORT @ 0x020;

  reg {
    name = "Erased threshold";
    field {
      desc = "A sector that fails to decode with at most this many zero bits is erased.";
    } bits[15:0] = 64;
  } ERASED_THRESH @ 0x024;

  reg {
    name = "Scrambler key";
    field { desc = "Key mixed into every sector's scrambler seed."; } key[15:0] = 0x5A5A;
  } SCRAMBLE_KEY @ 0x028;

  reg {
    name = "Status poll interval";
    field { desc = "Core cycles between status polls."; } cycles[15:0] = 64;
  } POLL_INTERVAL @ 0x02C;

  timeout_r TIMEOUT_READ @ 0x030;
  TIMEOUT_READ.cycles -> reset = 200000;
  TIMEOUT_READ -> name = "Read time-out";
  timeout_r TIMEOUT_PROG @ 0x034;
  TIMEOUT_PROG.cycles -> reset = 1000000;
  TIMEOUT_PROG -> name = "Program time-out";
  timeout_r TIMEOUT_ERASE @ 0x038;
  TIMEOUT_ERASE.cycles -> reset = 4000000;
  TIMEOUT_ERASE -> name = "Erase time-out";
  timeout_r TIMEOUT_MISC @ 0x03C;
  TIMEOUT_MISC.cycles -> reset = 200000;
  TIMEOUT_MISC -> name = "Reset and feature time-out";

  timing_r T_WC @ 0x040;
  T_WC.cycles -> reset = 2;
  T_WC -> name = "tWC: command and address cycle spacing";
  timing_r T_ADL @ 0x044;
  T_ADL.cycles -> reset = 8;
  T_ADL -> name = "tADL: last address cycle to first data in";
  timing_r T_WHR @ 0x048;
  T_WHR.cycles -> reset = 8;
  T_WHR -> name = "tWHR: command to first read data";
  timing_r T_RHW @ 0x04C;
  T_RHW.cycles -> reset = 8;
  T_RHW -> name = "tRHW: read data to next command";
  timing_r T_WB @ 0x050;
  T_WB.cycles -> reset = 8;
  T_WB -> name = "tWB: confirm command to first status poll";
  timing_r T_CCS @ 0x054;
  T_CCS.cycles -> reset = 8;
  T_CCS -> name = "tCCS: change column to data";
  timing_r T_RR @ 0x058;
  T_RR.cycles -> reset = 4;
  T_RR -> name = "tRR: ready to first read strobe";
  timing_r T_FEAT @ 0x05C;
  T_FEAT.cycles -> reset = 400;
  T_FEAT -> name = "tFEAT: feature parameters to next command";
  timing_r T_DBSY @ 0x060;
  T_DBSY.cycles -> reset = 200;
  T_DBSY -> name = "tDBSY: two-plane dummy busy";

  regfile {
    name = "Submission ring";
    reg {
      name = "Ring base, low word";
      field { sw = r; hw = na; desc = "Reads 0: rings are 64-byte aligned."; } zero[5:0] = 0;
      field { desc = "Base address bits 31:6."; } addr[31:6] = 0;
    } BASE_LO @ 0x0;
    reg {
      name = "Ring base, high word";
      field { desc = "Base address bits 47:32."; } addr[15:0] = 0;
    } BASE_HI @ 0x4;
    reg {
      name = "Ring size and weight";
      field {
        idn_min = 1;
        idn_max = 12;
        desc = "log2 of the ring entries, clamped to 1..12.";
      } log2_entries[3:0] = 4;
      field {
        desc = "Weighted round-robin weight: descriptors this ring may fetch in its turn
                (0 counts as 1).";
      } weight[15:8] = 1;
    } SIZE @ 0x8;
    reg {
      name = "Doorbell";
      idn_wr_effect = true;
      field {
        desc = "New tail index. A value past the ring size is ignored and sets
                ERR_CAUSE.DOORBELL; reads the last accepted tail.";
      } tail[15:0] = 0;
    } DOORBELL @ 0xC;
  } RING[4] @ 0x080 += 0x10;

  reg {
    name = "Completion ring base, low word";
    field { sw = r; hw = na; desc = "Reads 0: the ring is 64-byte aligned."; } zero[5:0] = 0;
    field { desc = "Base address bits 31:6."; } addr[31:6] = 0;
  } CPL_BASE_LO @ 0x0C0;

  reg {
    name = "Completion ring base, high word";
    field { desc = "Base address bits 47:32."; } addr[15:0] = 0;
  } CPL_BASE_HI @ 0x0C4;

  reg {
    name = "Completion ring size";
    field {
      idn_min = 1;
      idn_max = 12;
      desc = "log2 of the completion ring entries, clamped to 1..12.";
    } log2_entries[3:0] = 4;
  } CPL_SIZE @ 0x0C8;

  reg {
    name = "Completion head";
    field { desc = "Index of the next completion firmware reads."; } head[15:0] = 0;
  } CPL_HEAD @ 0x0CC;

  reg {
    name = "Completion tail";
    field {
      sw = r;
      hw = w;
      idn_hw_value = true;
      desc = "Index of the next completion the block writes.";
    } tail[15:0];
  } CPL_TAIL @ 0x0D0;

  reg {
    name = "Ring head";
    field {
      sw = r;
      hw = w;
      idn_hw_value = true;
      desc = "Next descriptor the block fetches from this ring.";
    } head[15:0];
  } RING_HEAD[4] @ 0x0E0 += 0x4;

  // One opcode table entry: the opcode byte and its valid bit.
  reg opcode_r {
    field { desc = "Opcode byte."; } opcode[7:0] = 0;
    field { desc = "Valid: the operation may be issued."; } valid[8:8] = 0;
  };

  opcode_r OPC_RESET @ 0x100;
  OPC_RESET -> name = "Opcode: reset";
  OPC_RESET.opcode -> reset = 0xFF;
  OPC_RESET.valid -> reset = 1;
  opcode_r OPC_READ_ID @ 0x104;
  OPC_READ_ID -> name = "Opcode: read ID";
  OPC_READ_ID.opcode -> reset = 0x90;
  OPC_READ_ID.valid -> reset = 1;
  opcode_r OPC_READ_STATUS @ 0x108;
  OPC_READ_STATUS -> name = "Opcode: read status";
  OPC_READ_STATUS.opcode -> reset = 0x70;
  OPC_READ_STATUS.valid -> reset = 1;
  opcode_r OPC_READ_1 @ 0x10C;
  OPC_READ_1 -> name = "Opcode: page read, first cycle";
  OPC_READ_1.opcode -> reset = 0x00;
  OPC_READ_1.valid -> reset = 1;
  opcode_r OPC_READ_2 @ 0x110;
  OPC_READ_2 -> name = "Opcode: page read, confirm";
  OPC_READ_2.opcode -> reset = 0x30;
  OPC_READ_2.valid -> reset = 1;
  opcode_r OPC_READ_CACHE_SEQ @ 0x114;
  OPC_READ_CACHE_SEQ -> name = "Opcode: cache read, next page";
  OPC_READ_CACHE_SEQ.opcode -> reset = 0x31;
  OPC_READ_CACHE_SEQ.valid -> reset = 1;
  opcode_r OPC_READ_CACHE_END @ 0x118;
  OPC_READ_CACHE_END -> name = "Opcode: cache read, last page";
  OPC_READ_CACHE_END.opcode -> reset = 0x3F;
  OPC_READ_CACHE_END.valid -> reset = 1;
  opcode_r OPC_READ_2PLANE @ 0x11C;
  OPC_READ_2PLANE -> name = "Opcode: two-plane read, first plane confirm";
  OPC_READ_2PLANE.opcode -> reset = 0x32;
  OPC_READ_2PLANE.valid -> reset = 1;
  opcode_r OPC_CHG_RCOL_1 @ 0x120;
  OPC_CHG_RCOL_1 -> name = "Opcode: change read column";
  OPC_CHG_RCOL_1.opcode -> reset = 0x05;
  OPC_CHG_RCOL_1.valid -> reset = 1;
  opcode_r OPC_CHG_RCOL_ENH @ 0x124;
  OPC_CHG_RCOL_ENH -> name = "Opcode: change read column enhanced";
  OPC_CHG_RCOL_ENH.opcode -> reset = 0x06;
  OPC_CHG_RCOL_ENH.valid -> reset = 1;
  opcode_r OPC_CHG_RCOL_2 @ 0x128;
  OPC_CHG_RCOL_2 -> name = "Opcode: change read column, confirm";
  OPC_CHG_RCOL_2.opcode -> reset = 0xE0;
  OPC_CHG_RCOL_2.valid -> reset = 1;
  opcode_r OPC_PROG_1 @ 0x12C;
  OPC_PROG_1 -> name = "Opcode: page program, first cycle";
  OPC_PROG_1.opcode -> reset = 0x80;
  OPC_PROG_1.valid -> reset = 1;
  opcode_r OPC_PROG_2 @ 0x130;
  OPC_PROG_2 -> name = "Opcode: page program, confirm";
  OPC_PROG_2.opcode -> reset = 0x10;
  OPC_PROG_2.valid -> reset = 1;
  opcode_r OPC_PROG_2PLANE @ 0x134;
  OPC_PROG_2PLANE -> name = "Opcode: two-plane program, first plane confirm";
  OPC_PROG_2PLANE.opcode -> reset = 0x11;
  OPC_PROG_2PLANE.valid -> reset = 1;
  opcode_r OPC_PROG_CACHE @ 0x138;
  OPC_PROG_CACHE -> name = "Opcode: cache program confirm";
  OPC_PROG_CACHE.opcode -> reset = 0x15;
  OPC_PROG_CACHE.valid -> reset = 1;
  opcode_r OPC_CHG_WCOL @ 0x13C;
  OPC_CHG_WCOL -> name = "Opcode: change write column";
  OPC_CHG_WCOL.opcode -> reset = 0x85;
  OPC_CHG_WCOL.valid -> reset = 1;
  opcode_r OPC_ERASE_1 @ 0x140;
  OPC_ERASE_1 -> name = "Opcode: block erase, first cycle";
  OPC_ERASE_1.opcode -> reset = 0x60;
  OPC_ERASE_1.valid -> reset = 1;
  opcode_r OPC_ERASE_2 @ 0x144;
  OPC_ERASE_2 -> name = "Opcode: block erase, confirm";
  OPC_ERASE_2.opcode -> reset = 0xD0;
  OPC_ERASE_2.valid -> reset = 1;
  opcode_r OPC_ERASE_2PLANE @ 0x148;
  OPC_ERASE_2PLANE -> name = "Opcode: two-plane erase, first plane confirm";
  OPC_ERASE_2PLANE.opcode -> reset = 0xD1;
  OPC_ERASE_2PLANE.valid -> reset = 1;
  opcode_r OPC_SET_FEAT @ 0x14C;
  OPC_SET_FEAT -> name = "Opcode: set features";
  OPC_SET_FEAT.opcode -> reset = 0xEF;
  OPC_SET_FEAT.valid -> reset = 1;
  opcode_r OPC_GET_FEAT @ 0x150;
  OPC_GET_FEAT -> name = "Opcode: get features";
  OPC_GET_FEAT.opcode -> reset = 0xEE;
  OPC_GET_FEAT.valid -> reset = 1;
  opcode_r OPC_SUSPEND @ 0x154;
  OPC_SUSPEND -> name = "Opcode: program and erase suspend";
  OPC_SUSPEND -> desc = "Program and erase suspend: vendor specific, no default.";
  opcode_r OPC_RESUME @ 0x158;
  OPC_RESUME -> name = "Opcode: program and erase resume";
  OPC_RESUME -> desc = "Program and erase resume: vendor specific, no default.";
  opcode_r OPC_READ_STATUS_ENH @ 0x15C;
  OPC_READ_STATUS_ENH -> name = "Opcode: read status enhanced";
  OPC_READ_STATUS_ENH.opcode -> reset = 0x78;
  OPC_READ_STATUS_ENH.valid -> reset = 1;
  opcode_r OPC_RESET_LUN @ 0x160;
  OPC_RESET_LUN -> name = "Opcode: reset LUN";
  OPC_RESET_LUN -> desc = "Reset of one LUN, used for a die's recovery reset when
                           RECOV_CTRL.reset_lun is set.";
  OPC_RESET_LUN.opcode -> reset = 0xFA;
  OPC_RESET_LUN.valid -> reset = 1;
  opcode_r OPC_SPARE[7] @ 0x164 += 0x4;
  OPC_SPARE -> name = "Opcode: spare entry";
  OPC_SPARE -> desc = "Spare opcode table entries, not used by the sequencer.";

  reg {
    name = "Read-retry feature address";
    field { desc = "Feature address of the read-retry parameters."; } addr[7:0] = 0;
    field { desc = "Valid (no default)."; } valid[8:8] = 0;
  } RETRY_FEAT @ 0x180;

  reg {
    name = "Read-retry default parameters";
    field { desc = "P1..P4 written after a retried read, P1 in bits 7:0."; } params[31:0] = 0;
  } RETRY_DEFAULT @ 0x184;

  reg {
    name = "Read-retry table entry";
    field { desc = "P1..P4 of this retry step, P1 in bits 7:0."; } params[31:0] = 0;
  } RETRY_TABLE[16] @ 0x1C0 += 0x4;

  counter_r STAT_CPL @ 0x200;
  STAT_CPL -> name = "Completions written";
  counter_r STAT_CORR @ 0x204;
  STAT_CORR -> name = "Corrected bits, total";

  timing_r T_CS @ 0x240;
  T_CS.cycles -> reset = 8;
  T_CS -> name = "tCS: CE setup before the first command cycle";
  timing_r T_CH @ 0x244;
  T_CH.cycles -> reset = 2;
  T_CH -> name = "tCH: CE hold after the last cycle";
  timing_r T_CALS @ 0x248;
  T_CALS.cycles -> reset = 6;
  T_CALS -> name = "tCALS: CLE and ALE setup";
  timing_r T_CALH @ 0x24C;
  T_CALH.cycles -> reset = 2;
  T_CALH -> name = "tCALH: CLE and ALE hold";
  timing_r T_CLR @ 0x250;
  T_CLR.cycles -> reset = 4;
  T_CLR -> name = "tCLR: CLE low to RE low";
  timing_r T_AR @ 0x254;
  T_AR.cycles -> reset = 4;
  T_AR -> name = "tAR: ALE low to RE low";
  timing_r T_RPRE @ 0x258;
  T_RPRE.cycles -> reset = 6;
  T_RPRE -> name = "tRPRE: read preamble, DQS gate before data out";
  timing_r T_RPST @ 0x25C;
  T_RPST.cycles -> reset = 4;
  T_RPST -> name = "tRPST: read postamble";
  timing_r T_WPRE @ 0x260;
  T_WPRE.cycles -> reset = 6;
  T_WPRE -> name = "tWPRE: write preamble";
  timing_r T_WPST @ 0x264;
  T_WPST.cycles -> reset = 4;
  T_WPST -> name = "tWPST: write postamble";
  timing_r T_CEH @ 0x268;
  T_CEH.cycles -> reset = 8;
  T_CEH -> name = "tCEH: CE high between bus phases of a die";
  timing_r T_WW @ 0x26C;
  T_WW.cycles -> reset = 40;
  T_WW -> name = "tWW: write protect high to first WE";
  timing_r T_RST @ 0x270;
  T_RST.cycles -> reset = 400;
  T_RST -> name = "tRST: reset (FFh) busy time before status";
  timing_r T_CBSY @ 0x274;
  T_CBSY.cycles -> reset = 400;
  T_CBSY -> name = "tCBSY: cache program busy before the next data";
  timing_r T_RCBSY @ 0x278;
  T_RCBSY.cycles -> reset = 400;
  T_RCBSY -> name = "tRCBSY: cache read busy (31h, 3Fh) before data";

  reg {
    name = "R/B wiring";
    field {
      desc = "Bit c: channel c completes busy waits on R/B, otherwise it polls status
              every POLL_INTERVAL.";
    } channels[7:0] = 0xFF;
  } RB_WIRED @ 0x280;

  reg {
    name = "Suspend control";
    field { desc = "Suspends one program or erase accepts."; } max_suspends[3:0] = 4;
    field { desc = "Core cycles a resumed operation runs before the next suspend."; }
      resume_min[31:16] = 2000;
  } SUSPEND_CTRL @ 0x284;

  reg {
    name = "Scheduling control";
    field { desc = "Younger reads that may pass a queued program or erase of their die."; }
      read_pass_max[7:0] = 16;
    field {
      desc = "Core cycles a lone program or erase at an idle die waits for a command to the
              other plane of its page before it is issued alone.";
    } merge_wait[31:16] = 2048;
  } SCHED_CTRL @ 0x288;

  reg {
    name = "Channels reset";
    field {
      onwrite = woclr;
      hwset;
      desc = "Bit c: channel c was reset after a fault of its bus; cleared by writing 1.";
    } channels[7:0] = 0;
  } ERR_CHAN @ 0x28C;

  reg {
    name = "Descriptor fetch error";
    desc = "The last report: the first failed descriptor of the last failed descriptor
            fetch, or the last descriptor dropped for an uncorrectable header word.";
    field { sw = r; hw = w; desc = "Ring."; } ring[1:0] = 0;
    field { sw = r; hw = w; desc = "Descriptor index in its ring."; } index[31:16] = 0;
  } DESC_ERR @ 0x290;

  reg {
    name = "Completion write error";
    desc = "The last completion slot whose write ended with an AXI error.";
    field { sw = r; hw = w; desc = "Completion ring slot."; } slot[15:0] = 0;
  } CPL_ERR @ 0x294;

  counter_r STAT_BUF_ECC @ 0x298;
  STAT_BUF_ECC -> name = "Single-bit sector buffer errors corrected";

  reg {
    name = "Dies offline";
    desc = "A die whose recovery reset (FFh after a time-out or a channel reset) did not
            become ready is offline: its commands complete at once with DIE_OFFLINE status
            and nothing is sent to it. Bits of dies the configuration does not have read 0.";
    field {
      sw = r;
      hw = w;
      desc = "Bit d: global die d (channel times dies per channel plus the die) is offline.";
    } dies[31:0] = 0;
  } DIE_OFFLINE @ 0x29C;

  reg {
    name = "Die back online";
    idn_wr_effect = true;
    desc = "Writing 1 to bit d resets offline die d (FFh, tRST, a ready poll bounded by
            TIMEOUT_MISC): ready returns it to service, otherwise it stays offline. A bit
            written for a die in service is ignored. Reads 0.";
    field { sw = w; desc = "Bit d: reset global die d and return it to service."; }
      dies[31:0] = 0;
  } DIE_ONLINE @ 0x2A0;

  counter_r STAT_ABORT_MISS @ 0x2A4;
  STAT_ABORT_MISS -> name = "Aborts that matched no command and could not be held";

  reg {
    name = "AXI response time-out";
    desc = "Core cycles from an AXI request to its response (the last read beat, or B).
            A transfer past it ends with an error; its late response is dropped and its ID
            is not reused until that response comes. Writes below 256 are stored as 256.";
    field {
      idn_min = 256;
      idn_max = 4294967295;
      desc = "Core cycles, clamped to 256 or more.";
    } cycles[31:0] = 1048576;
  } TIMEOUT_AXI @ 0x2A8;

  reg {
    name = "Recovery control";
    field {
      desc = "Times a read cut by a channel reset is issued again before it completes
              CHAN_RESET.";
    } reissue_max[3:0] = 2;
    field {
      desc = "A die's recovery reset after its time-out is RESET LUN (OPC_RESET_LUN), not
              RESET.";
    } reset_lun[8:8] = 0;
  } RECOV_CTRL @ 0x2AC;

  counter_r STAT_ABORT_LATE @ 0x2B0;
  STAT_ABORT_LATE -> name = "Aborts of a tag whose completion was written, not yet consumed";
  counter_r STAT_CTRL_ECC @ 0x2B4;
  STAT_CTRL_ECC -> name = "Single-bit errors corrected in the command memories";
  counter_r STAT_DESC_DROP @ 0x2B8;
  STAT_DESC_DROP -> name = "Descriptors dropped by descriptor fetches that failed";

  reg {
    name = "Read merge window";
    field {
      desc = "Core cycles a lone read at an idle die waits for a read of the other plane
              of its page before it is issued alone.";
    } cycles[15:0] = 256;
  } READ_MERGE @ 0x2BC;

  counter_r STAT_REISSUE @ 0x2C0;
  STAT_REISSUE -> name = "Reads issued again after a channel reset cut them";
  counter_r STAT_AXI_TIMEOUT @ 0x2C4;
  STAT_AXI_TIMEOUT -> name = "AXI responses that did not come within TIMEOUT_AXI";

  reg {
    name = "R/B faults";
    field {
      onwrite = woclr;
      hwset;
      desc = "Bit d: die d's R/B disagreed with its status register (R/B ready while the
              status showed the die busy, or R/B busy at a time-out while the status showed
              it ready). While the bit is set the die's operations are waited on by status
              polling; cleared by writing 1.";
    } dies[31:0] = 0;
  } RB_FAULT @ 0x2C8;

  reg {
    name = "AXI stalls";
    desc = "Each bit is set by its event and cleared by writing 1. A ready wait is never
            abandoned (AXI keeps VALID until the handshake); jobs that waited past
            TIMEOUT_AXI for an ID end with a time-out.";
    default onwrite = woclr;
    default hwset;
    field { desc = "ARVALID held past TIMEOUT_AXI without ARREADY."; } ar_wait[0:0] = 0;
    field { desc = "AWVALID held past TIMEOUT_AXI without AWREADY."; } aw_wait[1:1] = 0;
    field { desc = "WVALID held past TIMEOUT_AXI without WREADY."; } w_wait[2:2] = 0;
    field { desc = "A read job waited past TIMEOUT_AXI for a free read ID."; } rid_wait[3:3] = 0;
    field { desc = "A write job waited past TIMEOUT_AXI for a free write ID."; } wid_wait[4:4] = 0;
  } AXI_STALL @ 0x2CC;

  reg {
    name = "Cache program wait";
    field {
      desc = "Core cycles the last plane's confirm of a program may wait for its cache
              continuation while the die has a younger program accepted and not yet handed
              to the die scheduler (0: no wait).";
    } cycles[15:0] = 4096;
  } CACHE_WAIT @ 0x2D0;

  reg {
    name = "Ring arbitration burst";
    desc = "Per ring r, bits [4r+3:4r]: descriptors the ring may hand over to validation in
            one turn of the weighted round-robin, at most (0 counts as 1). A ring's
            weight sets its turns; the burst sets how many consecutive descriptors one
            turn may take.";
    field { desc = "Ring 0."; } ring0[3:0] = 1;
    field { desc = "Ring 1."; } ring1[7:4] = 1;
    field { desc = "Ring 2."; } ring2[11:8] = 1;
    field { desc = "Ring 3."; } ring3[15:12] = 1;
  } ARB_BURST @ 0x2D4;

  reg {
    name = "Ring bandwidth regulator rate";
    desc = "Token bucket of ring r: the bucket gains bytes every 256 core cycles up to
            RING_BURST[r]; each command the ring hands over to validation is charged its
            data bytes (sectors in its mask times the sector size; erase and reset: 0). A
            ring whose bucket is empty or below zero is passed over, unless work_conserving
            is set and no other ring has a descriptor to hand over.";
    field { desc = "Bytes added every 256 core cycles; 0: the ring is not regulated."; }
      bytes[15:0] = 0;
    field { desc = "1: the cap may be exceeded while every other ring is idle."; }
      work_conserving[16:16] = 0;
  } RING_RATE[4] @ 0x2E0 += 0x4;

  reg {
    name = "Ring bandwidth regulator burst";
    field { desc = "Bucket depth in bytes (tokens kept at most)."; } bytes[23:0] = 0x10000;
  } RING_BURST[4] @ 0x2F0 += 0x4;
};
