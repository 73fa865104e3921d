// idn_opc_table: the bench's copy of the block's opcode table (register map, OPC_RESET at
// 100h to OPC_SPARE[6] at 17Ch: opcode byte in bits 7:0, valid in bit 8, "Valid: the
// operation may be issued"). Reset values are the register map's, typed in here; the
// environment's APB monitor applies every write the block completes on its register port
// (under the byte strobes, as the register file merges them) and returns the table to its
// reset values while the block's reset is asserted, so the copy holds whoever writes the
// table (the firmware driver, a test, the C driver over DPI-C). The die models ask it
// whether a command byte may be issued: a byte that is the opcode of a not-valid entry and
// of no valid entry is refused. A byte that is the opcode of no entry is left to the die
// model's own command decoding.
class idn_opc_table;
  localparam int unsigned ENTRIES = 32;
  localparam logic [11:0] BASE = 12'h100;
  localparam int unsigned WORD_BITS = 9;  // valid and opcode; the bits above read zero

  // Register map, opcode table: reset value of each entry (valid in bit 8).
  localparam logic [WORD_BITS-1:0] RESET_VALUE[ENTRIES] = '{
      9'h1FF,  // OPC_RESET
      9'h190,  // OPC_READ_ID
      9'h170,  // OPC_READ_STATUS
      9'h100,  // OPC_READ_1
      9'h130,  // OPC_READ_2
      9'h131,  // OPC_READ_CACHE_SEQ
      9'h13F,  // OPC_READ_CACHE_END
      9'h132,  // OPC_READ_2PLANE
      9'h105,  // OPC_CHG_RCOL_1
      9'h106,  // OPC_CHG_RCOL_ENH
      9'h1E0,  // OPC_CHG_RCOL_2
      9'h180,  // OPC_PROG_1
      9'h110,  // OPC_PROG_2
      9'h111,  // OPC_PROG_2PLANE
      9'h115,  // OPC_PROG_CACHE
      9'h185,  // OPC_CHG_WCOL
      9'h160,  // OPC_ERASE_1
      9'h1D0,  // OPC_ERASE_2
      9'h1D1,  // OPC_ERASE_2PLANE
      9'h1EF,  // OPC_SET_FEAT
      9'h1EE,  // OPC_GET_FEAT
      9'h000,  // OPC_SUSPEND: no default
      9'h000,  // OPC_RESUME: no default
      9'h178,  // OPC_READ_STATUS_ENH
      9'h1FA,  // OPC_RESET_LUN
      9'h000,  // OPC_SPARE[0]
      9'h000,  // OPC_SPARE[1]
      9'h000,  // OPC_SPARE[2]
      9'h000,  // OPC_SPARE[3]
      9'h000,  // OPC_SPARE[4]
      9'h000,  // OPC_SPARE[5]
      9'h000  // OPC_SPARE[6]
  };
  static function string entry_name(int unsigned i);
    case (i)
      0: return "OPC_RESET";
      1: return "OPC_READ_ID";
      2: return "OPC_READ_STATUS";
      3: return "OPC_READ_1";
      4: return "OPC_READ_2";
      5: return "OPC_READ_CACHE_SEQ";
      6: return "OPC_READ_CACHE_END";
      7: return "OPC_READ_2PLANE";
      8: return "OPC_CHG_RCOL_1";
      9: return "OPC_CHG_RCOL_ENH";
      10: return "OPC_CHG_RCOL_2";
      11: return "OPC_PROG_1";
      12: return "OPC_PROG_2";
      13: return "OPC_PROG_2PLANE";
      14: return "OPC_PROG_CACHE";
      15: return "OPC_CHG_WCOL";
      16: return "OPC_ERASE_1";
      17: return "OPC_ERASE_2";
      18: return "OPC_ERASE_2PLANE";
      19: return "OPC_SET_FEAT";
      20: return "OPC_GET_FEAT";
      21: return "OPC_SUSPEND";
      22: return "OPC_RESUME";
      23: return "OPC_READ_STATUS_ENH";
      24: return "OPC_RESET_LUN";
      default: return $sformatf("OPC_SPARE[%0d]", i - 25);
    endcase
  endfunction

  logic [WORD_BITS-1:0] word[ENTRIES];
  int unsigned n_writes;  // table writes applied since the start of the run

  function new();
    reset();
  endfunction

  function void reset();
    foreach (word[i]) word[i] = RESET_VALUE[i];
  endfunction

  function byte unsigned opcode(int unsigned i);
    return word[i][7:0];
  endfunction

  function bit valid(int unsigned i);
    return word[i][8];
  endfunction

  // A write the block completed on its register port (word address, data, byte strobes).
  function void write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int unsigned i;
    logic [31:0] mask;
    logic [31:0] merged;
    if (addr < BASE || addr >= BASE + 12'(4 * ENTRIES)) return;
    i = (addr - BASE) >> 2;
    for (int unsigned b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    merged  = (32'(word[i]) & ~mask) | (data & mask);
    word[i] = merged[WORD_BITS-1:0];
    n_writes++;
  endfunction

  // Whether command byte c may not be issued: it is the opcode of an entry that is not
  // valid and of no valid entry. names gets the not-valid entries it is the opcode of.
  function bit refused(byte unsigned c, output string names);
    bit in_valid;
    bit in_invalid;
    in_valid = 0;
    in_invalid = 0;
    names = "";
    foreach (word[i]) begin
      if (opcode(i) != c) continue;
      if (valid(i)) begin
        in_valid = 1;
      end else begin
        in_invalid = 1;
        names = (names.len() == 0) ? entry_name(i) : {names, ", ", entry_name(i)};
      end
    end
    return in_invalid && !in_valid;
  endfunction
endclass
