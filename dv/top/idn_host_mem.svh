// idn_host_mem: sparse byte-addressed host memory shared by the AXI memory model, the
// firmware driver (which writes descriptors and program data and reads completions the
// way a host CPU would) and the scoreboard. Unwritten bytes read as zero.
class idn_host_mem;
  byte unsigned mem[longint unsigned];

  function byte unsigned read8(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function void write8(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function void write_bytes(longint unsigned addr, const ref byte unsigned data[]);
    foreach (data[i]) mem[addr+i] = data[i];
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref byte unsigned data[]);
    data = new[count];
    foreach (data[i]) data[i] = read8(addr + i);
  endfunction

  function logic [31:0] read32(longint unsigned addr);
    return {read8(addr + 3), read8(addr + 2), read8(addr + 1), read8(addr)};
  endfunction

  function void fill(longint unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) mem[addr+i] = value;
  endfunction
endclass
