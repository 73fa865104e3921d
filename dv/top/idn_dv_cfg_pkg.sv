// idn_dv_cfg_pkg: the configuration under test of the top-level environment and every
// struct type built from it. The build selects the configuration with the define
// IDN_DV_BOOT (boot) or none (datacenter); classes, interfaces and checkers of dv/top all
// use the types of this package, so one environment serves both configurations.
`include "idn_typedef.svh"

package idn_dv_cfg_pkg;

`ifdef IDN_DV_BOOT
  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_BOOT;
  localparam string CFG_NAME = "boot";
`else
  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER;
  localparam string CFG_NAME = "datacenter";
`endif

  `IDN_TYPEDEF_ALL(CFG)

  // Sizes of the configuration, as plain integers for the classes.
  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned DIES_PER_CH = CFG.dies_per_channel;
  localparam int unsigned NUM_DIES = CFG.num_channels * CFG.dies_per_channel;
  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned BEATS = CFG.dq_beats;
  localparam int unsigned BUS_BYTES = CFG.axi_data_bits / 8;
  localparam int unsigned BUS_SIZE = $clog2(CFG.axi_data_bits / 8);
  localparam int unsigned SECTOR_BYTES = CFG.sector_bytes;
  localparam int unsigned META_BYTES = CFG.meta_bytes;
  localparam int unsigned PAGE_SECTORS = CFG.page_sectors;
  // Host slot of a raw sector and buffer slot of any sector (not the layout on flash).
  localparam int unsigned SLOT_BYTES = idn_cfg_pkg::slot_bytes(CFG);
  // Flash page of one plane, data and spare area: the configuration's field, so that the
  // bench does not depend on how the design derives its page size.
  localparam int unsigned PAGE_BYTES = CFG.page_bytes;
  localparam int unsigned PACK_BYTES = idn_cfg_pkg::pack_bytes(CFG);
  localparam int unsigned MSG_BITS = idn_cfg_pkg::msg_bits(CFG);
  localparam int unsigned PAGE_BITS = idn_cfg_pkg::page_bits(CFG);
  localparam int unsigned BLOCK_BITS = idn_cfg_pkg::block_bits(CFG);
  localparam int unsigned T_MIN = CFG.t_min;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned GF_M = CFG.gf_m;
  localparam int unsigned GF_POLY = CFG.gf_poly;
  localparam int unsigned MAX_PAR_BITS = 1024;  // parity register width of the model

  localparam int unsigned NUM_FRAMES = idn_cfg_pkg::num_frames(CFG);

  // Resource state of the design, copied each cycle by idn_dv_res_probe (bound into the
  // buffer manager and the tag table); the probe_*_seen flags say the copy is live.
  int unsigned probe_free_frames;
  bit probe_free_seen;
  logic [255:0] probe_tags_busy;
  // Block-order probe (idn_dv_order_probe, bound into idn_fe_order): core cycles counted
  // since reset, the cycles of the inserts behind a pending command and of the chain
  // events (tests clear the queues), and the inserts that fell in a chain exit's cycle.
  longint unsigned order_cycle;
  longint unsigned order_ins_at[$];
  longint unsigned order_evt_at[$];
  int unsigned order_ins_on_exit;
  // Hand-over probe (idn_dv_hand_probe, bound into idn_frontend): core cycles counted since
  // reset, and while hand_record is set every descriptor handed over to validation.
  typedef struct {
    longint unsigned at;
    int unsigned     ring;
    int unsigned     opcode;
    int unsigned     mask;
  } hand_rec_t;
  longint unsigned hand_cycle;
  bit hand_record;
  hand_rec_t hand_log[$];
  bit probe_tags_seen;
  // Events of the test plan's cover points counted by idn_dv_cov_probe where the RTL shows
  // them (index: COV_* below).
  localparam int unsigned COV_T_CHANGE_BUSY = 0;  // t changes while another solver is busy
  localparam int unsigned COV_SUSP_TIMEOUT = 1;  // suspend and time-out close on one die
  localparam int unsigned COV_AXI_ERR_RETRY = 2;  // AXI error of a command that retried
  localparam int unsigned COV_ABORT_DOUT = 3;  // sector of an aborted read still coming
  localparam int unsigned COV_EVENTS = 4;
  int unsigned cov_hits[COV_EVENTS];

  // Codec response handshakes in idn_top (sectors released to the front end), logged by
  // idn_dv_rel_probe while rel_record is set: the time of the completing rising edge, tag,
  // sector, and whether the response answers a decode job.
  typedef struct {
    realtime     at;
    int unsigned tag;
    int unsigned sector;
    bit          dec;
  } rel_rec_t;
  bit rel_record;
  rel_rec_t rel_log[$];

  // Bit flips in the sector buffer. A test arms a flip for the release of one decoded
  // sector (tag, sector); idn_dv_rel_probe turns it, at that release, into a request for
  // one buffer word of the sector's slot (bank and row by the buffer's address mapping,
  // doc/units/bufmgr.rst), and idn_dv_buf_flip, bound into every idn_ram_1p, flips
  // flip_bits distinct bits of that row in the bank RAM whose instance path names the bank.
  // With flip_on_enc the flip is armed for the encode response of a program's sector
  // instead: the sector is then encoded in the buffer and not yet sent to the die.
  typedef struct {
    int unsigned bank;
    int unsigned row;
    int unsigned nbits;
  } flip_req_t;
  bit flip_armed;
  bit flip_on_enc;
  int unsigned flip_tag;
  int unsigned flip_sector;
  int unsigned flip_bits;
  int unsigned flip_word;  // word of the slot, below the sector's data words
  flip_req_t flip_q[$];
  int unsigned flips_done;  // requests applied to a bank RAM

  // Bit flips in the command memories (tag table, scheduler-command payload, descriptor
  // buffers). A test queues a request naming a two-port RAM wrapper instance by the end of
  // its instance path (for example "u_frontend.u_tagtab.u_static_ram.u_ram"); the
  // idn_dv_cmem_flip bound into every idn_ram_2clk whose path ends so serves the request at
  // the head of cmem_flip_q: it flips nbits (1 or 2) distinct bits of one stored word, at
  // bit positions bit0 and bit1 (-1: random, distinct), of row (the stored word now) or,
  // with at_write, of that row (any row when row is -1) right after its next write. Each
  // applied flip is logged in cmem_flip_log with the row, the bits and the time.
  typedef struct {
    string       path;
    int          row;
    bit          at_write;
    int unsigned nbits;
    int          bit0;
    int          bit1;
  } cmem_flip_req_t;
  typedef struct {
    string       path;
    int unsigned row;
    int unsigned bit0;
    int unsigned bit1;
    int unsigned nbits;
    int unsigned width;
    realtime     at;
  } cmem_flip_rec_t;
  cmem_flip_req_t cmem_flip_q[$];
  // Requests served out of order: each idn_dv_cmem_flip takes the first request of
  // cmem_flip_any_q whose path names it, whatever stands before it, so requests for
  // different RAMs armed together flip their words at the same write (both copies of a
  // word written in one cycle).
  cmem_flip_req_t cmem_flip_any_q[$];
  cmem_flip_rec_t cmem_flip_log[$];

  // Flush probe (idn_dv_flush_probe, bound into every idn_phy_adapter, its channel from the
  // instance path): per channel the PEV_TIMEOUT events, the flushes started (flush_i rises)
  // and ended (flush_done_o rises), and the flushes with an expired wait (flush_timeout_o);
  // the PHY cycles of the last PEV_TIMEOUT and of the last flush start; the entries sent to
  // the PHY between a PEV_TIMEOUT and its flush's end (none expected); at each flush end a
  // record with the transmit FIFO slots the channel's PHY model held then (phy_tx_held,
  // written by the PHY model every cycle) and the PHY cycle.
  typedef struct {
    int unsigned     ch;
    int unsigned     held;
    longint unsigned at;
  } flush_end_rec_t;
  int unsigned flush_pev_timeouts[NUM_CH];
  int unsigned flush_starts[NUM_CH];
  int unsigned flush_ends[NUM_CH];
  int unsigned flush_expired[NUM_CH];
  longint unsigned flush_pev_at[NUM_CH];
  longint unsigned flush_start_at[NUM_CH];
  int unsigned flush_stopped_entries[NUM_CH];
  bit flush_probe_seen[NUM_CH];
  flush_end_rec_t flush_end_log[$];
  int unsigned phy_tx_held[NUM_CH];
  longint unsigned phy_cycle[NUM_CH];


  function automatic bit path_ends_with(input string path, input string suffix);
    if (suffix.len() == 0 || suffix.len() > path.len()) return 0;
    return path.substr(path.len() - suffix.len(), path.len() - 1) == suffix;
  endfunction

  // The bank index of a buffer bank RAM from its instance path (".gen_bank[<b>].u_bank.u_ram."),
  // -1 for any other RAM.
  function automatic int bank_of_path(input string path);
    return index_in_path(path, "gen_bank[", "].u_bank.u_ram.");
  endfunction

  // The number n of the first "<pre><n><post>" in an instance path, -1 if none.
  function automatic int index_in_path(input string path, input string pre, input string post);
    for (int i = 0; i + pre.len() < path.len(); i++) begin
      if (path.substr(i, i + pre.len() - 1) == pre) begin
        int n;
        int j;
        n = 0;
        j = i + pre.len();
        while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
          n = n * 10 + (int'(path[j]) - int'(byte'("0")));
          j++;
        end
        if (j > i + pre.len() && j + post.len() <= path.len() && path.substr(
                j, j + post.len() - 1
            ) == post)
          return n;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned cw_bytes(input int unsigned t);
    return idn_cfg_pkg::codeword_bytes(CFG, t);
  endfunction

  // Packed page layout: sector s of a page at capability t starts at column s * pitch(t);
  // the pitch is the codeword rounded up to the packing unit, its pad bytes are FFh.
  function automatic int unsigned pitch(input int unsigned t);
    return idn_cfg_pkg::sector_pitch(CFG, t);
  endfunction

  function automatic int unsigned sector_col(input int unsigned s, input int unsigned t);
    return s * pitch(t);
  endfunction

  // Phases of a decode sector in a data-out that tests stop the die in: the byte count of a
  // full-page data-out from column 0 after which the die stops, for phase ph of sector s
  // at capability t. Header (2 bytes in), body (half the codeword), the codeword's end (its
  // last byte, the pad not yet), after the lane word that closes it (the whole pitch), and
  // two bytes into the next sector.
  localparam int DOUT_PHASES = 5;
  localparam string DOUT_PHASE_NAME[DOUT_PHASES] = '{
      "header",
      "body",
      "codeword_end",
      "after_close",
      "next_header"
  };
  function automatic int unsigned dout_stop_at(input int unsigned ph, input int unsigned s,
                                               input int unsigned t);
    int unsigned base;
    base = s * idn_cfg_pkg::sector_pitch(CFG, t);
    case (ph)
      0: return base + 2;
      1: return base + idn_cfg_pkg::codeword_bytes(CFG, t) / 2;
      2: return base + idn_cfg_pkg::codeword_bytes(CFG, t);
      3: return base + idn_cfg_pkg::sector_pitch(CFG, t);
      default: return base + idn_cfg_pkg::sector_pitch(CFG, t) + 2;
    endcase
  endfunction

  function automatic int unsigned par_bits(input int unsigned t);
    return idn_cfg_pkg::parity_bits(t, CFG.gf_m);
  endfunction

endpackage
