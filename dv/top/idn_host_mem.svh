// idn_host_mem: sparse byte-addressed host memory shared by the AXI memory model, the
// firmware driver (which writes descriptors and program data and reads completions the
// way a host CPU would) and the scoreboard. Unwritten bytes read as zero.
// The AXI memory model makes a write burst's bytes visible here at its B response
// (commit_burst), and the memory keeps what the checks of write ordering need:
// - per 64-byte granule, the host cycles of the last write address handshake and the last
//   B response that covered it, and the bursts still open on it;
// - per 16-byte completion slot below the data region (the completion ring), the cycle of
//   the first address handshake of the entry now being written, recorded under the
//   entry's ring, index and tag when its phase bit becomes visible (cpl_issue_cycle);
// - with cpl_whole_check, that a completion's phase bit never becomes visible before the
//   rest of its entry: bytes 4 to 15 must be visible already (from an earlier burst, written
//   since the slot's previous phase change) or arrive in the same beat as the phase.
// With ext_on, the bytes of [ext_lo, ext_hi) live in the C driver's memory (the DPI-C
// platform of the driver test, idn_drv_dpi.cpp), so that the block's DMA and the C driver
// see one memory; every other address stays here.
class idn_host_mem;
  localparam int unsigned SLOT = 16;  // completion entry bytes
  localparam int unsigned PHASE_BYTE = 3;  // dword 0 bit 31
  localparam int unsigned GRAN_SHIFT = 6;

  byte unsigned mem[longint unsigned];

  // Write ordering records (host cycles of the AXI model).
  longint unsigned gran_aw[longint unsigned];
  longint unsigned gran_b[longint unsigned];
  int unsigned gran_open[longint unsigned];
  longint unsigned slot_aw[longint unsigned];  // first AW of the entry being written
  longint unsigned cpl_aw[longint unsigned];  // by entry key, once its phase is visible
  // Completion-slot bookkeeping for the whole-entry check.
  longint unsigned byte_seq[longint unsigned];  // commit number of each slot byte
  int unsigned byte_beat[longint unsigned];
  longint unsigned slot_flip_seq[longint unsigned];
  longint unsigned commit_seq;
  bit cpl_whole_check;
  int unsigned n_phase_flips;
  int unsigned n_cpl_whole_errors;
  longint unsigned cpl_lo = 0;  // completion writes: below cpl_hi (the data region)
  longint unsigned cpl_hi = 0;

  bit ext_on;
  longint unsigned ext_lo;
  longint unsigned ext_hi;

  function bit in_ext(longint unsigned addr);
    return ext_on && addr >= ext_lo && addr < ext_hi;
  endfunction

  function byte unsigned read8(longint unsigned addr);
    if (in_ext(addr)) return idn_drv_mem_rd8(addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function void write8(longint unsigned addr, byte unsigned value);
    if (in_ext(addr)) idn_drv_mem_wr8(addr, value);
    else mem[addr] = value;
  endfunction

  function void write_bytes(longint unsigned addr, const ref byte unsigned data[]);
    foreach (data[i]) write8(addr + i, data[i]);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref byte unsigned data[]);
    data = new[count];
    foreach (data[i]) data[i] = read8(addr + i);
  endfunction

  function logic [31:0] read32(longint unsigned addr);
    return {read8(addr + 3), read8(addr + 2), read8(addr + 1), read8(addr)};
  endfunction

  function void fill(longint unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) write8(addr + i, value);
  endfunction

  static function longint unsigned entry_key(int unsigned ring, int unsigned index,
                                             int unsigned tag);
    return (longint'(ring) << 32) | (longint'(index) << 8) | tag;
  endfunction

  function bit in_cpl(longint unsigned a);
    return a >= cpl_lo && a < cpl_hi;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Write ordering, called by the AXI memory model.
  // ---------------------------------------------------------------------------------------
  // Address handshake of a write burst covering [lo, hi).
  function void note_aw(longint unsigned lo, longint unsigned hi, longint unsigned cycle);
    // A completion burst's slots are known from its strobes: recorded at its commit.
    if (hi <= lo || in_cpl(lo)) return;
    for (longint unsigned g = lo >> GRAN_SHIFT; g <= (hi - 1) >> GRAN_SHIFT; g++) begin
      gran_aw[g] = cycle;
      if (gran_open.exists(g)) gran_open[g]++;
      else gran_open[g] = 1;
    end
  endfunction

  // A reset of the block drops every write burst in flight: none will get its response.
  function void drop_open_writes();
    gran_open.delete();
    slot_aw.delete();
  endfunction

  // B response of a burst covering [lo, hi) whose address handshake came at aw_cycle: its
  // OKAY bytes become visible (addr, data and beat number per byte; an error response
  // writes nothing). A completion slot any of whose bytes the burst writes takes aw_cycle
  // as the first address handshake of its entry, unless an earlier burst of the entry set
  // it (a slot's record is cleared when its phase changes).
  function void commit_burst(longint unsigned lo, longint unsigned hi, longint unsigned aw_cycle,
                             longint unsigned cycle, const ref longint unsigned addr[$],
                             const ref byte unsigned data[$], const ref int unsigned beat[$]);
    int unsigned phase_beat[longint unsigned];
    commit_seq++;
    if (hi > lo && !in_cpl(lo)) begin
      for (longint unsigned g = lo >> GRAN_SHIFT; g <= (hi - 1) >> GRAN_SHIFT; g++) begin
        gran_b[g] = cycle;
        if (gran_open.exists(g) && gran_open[g] != 0) gran_open[g]--;
      end
    end
    foreach (addr[i]) begin
      longint unsigned a;
      a = addr[i];
      if (in_cpl(a)) begin
        longint unsigned s;
        s = a / SLOT;
        if (!slot_aw.exists(s)) slot_aw[s] = aw_cycle;
        if (a % SLOT == PHASE_BYTE && (read8(a) ^ data[i]) >> 7 != 0) phase_beat[s] = beat[i];
        byte_seq[a]  = commit_seq;
        byte_beat[a] = beat[i];
      end
      write8(a, data[i]);
    end
    foreach (phase_beat[s]) phase_visible(s, phase_beat[s], cycle);
  endfunction

  // The phase bit of slot s became visible in beat pb of the burst just committed.
  local function void phase_visible(longint unsigned s, int unsigned pb, longint unsigned cycle);
    cpl_t e;
    longint unsigned base;
    base = s * SLOT;
    n_phase_flips++;
    if (cpl_whole_check) begin
      for (int unsigned j = 4; j < SLOT; j++) begin
        longint unsigned a;
        bit ok;
        a  = base + j;
        ok = 0;
        if (byte_seq.exists(a)) begin
          if (byte_seq[a] == commit_seq) ok = (byte_beat[a] == pb);
          else ok = !slot_flip_seq.exists(s) || byte_seq[a] > slot_flip_seq[s];
        end
        if (!ok) begin
          n_cpl_whole_errors++;
          if (n_cpl_whole_errors <= 10)
            idn_dv_log::error($sformatf(
                              "host mem: completion slot %h: phase visible at cycle %0d %s %0d %s",
                              base,
                              cycle,
                              "before byte",
                              j,
                              byte_seq.exists(
                                  a
                              ) && byte_seq[a] == commit_seq ?
                                  "(written by another beat of the same burst)" :
                                  "(not yet written for this entry)"
                              ));
          break;
        end
      end
    end
    slot_flip_seq[s] = commit_seq;
    for (int unsigned k = 0; k < SLOT; k++) e[8*k+:8] = read8(base + k);
    cpl_aw[entry_key(e.ring, e.desc_index, e.tag)] = slot_aw.exists(s) ? slot_aw[s] : cycle;
    if (slot_aw.exists(s)) slot_aw.delete(s);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Queries of the scoreboard.
  // ---------------------------------------------------------------------------------------
  // Host cycle of the first address handshake of the completion entry (ring, index, tag)
  // whose phase became visible; 0 when none was seen.
  function longint unsigned cpl_issue_cycle(int unsigned ring, int unsigned index, int unsigned tag,
                                            output bit found);
    longint unsigned k;
    k = entry_key(ring, index, tag);
    found = cpl_aw.exists(k);
    if (!found) return 0;
    cpl_issue_cycle = cpl_aw[k];
    cpl_aw.delete(k);
  endfunction

  // Data writes to [lo, lo + bytes) not finished before cycle at: a burst still open, or
  // one whose address or B handshake came at or after at. Returns the first granule
  // address found, or 0 (and ok = 1).
  function bit writes_done_before(longint unsigned lo, int unsigned bytes, longint unsigned at,
                                  output longint unsigned bad_addr, output string why);
    bad_addr = 0;
    why = "";
    if (bytes == 0) return 1;
    for (longint unsigned g = lo >> GRAN_SHIFT; g <= (lo + bytes - 1) >> GRAN_SHIFT; g++) begin
      if (!gran_aw.exists(g)) continue;
      bad_addr = g << GRAN_SHIFT;
      if (gran_open.exists(g) && gran_open[g] != 0) begin
        why = "a write burst still without its B response";
        return 0;
      end
      if (gran_aw[g] >= at) begin
        why = $sformatf("a write address at cycle %0d", gran_aw[g]);
        return 0;
      end
      if (!gran_b.exists(g) || gran_b[g] >= at) begin
        why = $sformatf("a B response at cycle %0d", gran_b.exists(g) ? gran_b[g] : 0);
        return 0;
      end
    end
    return 1;
  endfunction
endclass
