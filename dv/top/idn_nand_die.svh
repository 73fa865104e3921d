// idn_nand_die: behavioural model of one NAND die behind the PHY model. Sparse page array
// (a page is CFG.page_bytes bytes, erased bytes read 0xFF), page and cache
// registers per plane, busy timers for tR, tPROG, tBERS, reset, cache read and cache program
// busy, dummy busy, feature busy and suspend, R/B, and the ONFI status register (RDY bit 6,
// ARDY bit 5, FAILC bit 1, FAIL bit 0), kept per plane for read status enhanced.
// Commands: page read 00h-30h, two-plane read 00h-32h / 00h-30h, sequential cache read 31h,
// random cache read 00h-address-31h, last cache read 3Fh, change read column 05h-E0h and
// 06h-E0h (see "Plane of a data out" below), program 80h-10h, two-plane 80h-11h / 80h-10h, cache program 80h-15h (the last page
// 10h), change write column 85h, erase 60h-D0h and 60h-D1h-60h-D0h, reset FFh, read ID 90h,
// status 70h, read status enhanced 78h with a three-cycle row address, set and get features
// EFh/EEh (every feature write is logged), suspend and resume with opcodes the test chooses,
// RESET LUN FAh with three row-address cycles (counted in n_reset_lun, rows in
// lun_reset_rows): the same reset as FFh of this die's one LUN, busy t_rst from the third
// address cycle; features are kept, as this model's FFh keeps them. FAh is taken while
// busy; a command other than a status read between FAh and its third address cycle, and
// any command but status, FFh or FAh while the reset runs, is an error.
// Reset (FFh) after a program's data-in without its confirm clears the page register: the
// page stays as it was (counted in n_din_reset). Suspend: taken only while a program or
// erase runs in the array (busy for t_susp, then RDY high with ARDY low while suspended); a
// suspend that finds no program or erase running (its tPROG or tBERS already ended) is
// ignored, as a real die does, and the status then reads ready with ARDY high and the
// operation's own FAIL bits (counted in n_suspend_idle). Resume with nothing suspended is
// an error. Suspend latency (t_susp_lat, 0 by default: the operation stops at the suspend
// command and the die is busy t_susp): with t_susp_lat set, the program or erase goes on in
// the array for t_susp_lat cycles after the suspend command; if it ends within them, the
// die is not suspended and reads ready with ARDY high and the operation's own result
// (FAIL included) as soon as it ends (counted in n_suspend_late); otherwise the die is
// suspended at the end of the latency (RDY high, ARDY low) with the rest of the operation
// kept for the resume. +DIE_SUSP_LAT=<cycles> sets it for every die of a run.
// ONFI rules checked: a command other than status, reset or suspend while the die is busy;
// while a cache read runs in the array only status, column changes, the next cache read,
// 3Fh, a random cache read and reset; while a cache program runs only status, the next 80h
// and reset; a sequential cache read past the block's last page; 31h or 3Fh with no page
// read open; 78h read without its three address cycles; a program confirm or a two-cycle
// change write column with no data-in open (after a reset cleared it, or without 80h).
// Columns: every column address of a read, program or column change is a sector start of
// a packed page, so a multiple of the packing unit (pack_bytes); data past the page
// (CFG.page_bytes) is an error.
// Faults: bit flips per page applied to the stored bytes as the array reads them
// (optionally on the first read only), program and erase status failures per row (so per
// plane), a stuck-busy die that stays busy until reset, a die that goes silent at its next
// status read, and a die that stops after a given number of bytes of its next data-out;
// a silent die drives no byte on any read strobe until reset. A set features of a chosen
// value that stays busy until reset, or whose next array read does (feat_hang_armed,
// read_hang_armed: a read retry's feature write or its array read hanging).
// Every array read, program and erase is logged when it starts (arr_log: kind, rows,
// cycle), so tests can check the order of operations per block; a resumed operation is
// not logged again. A program of a page that is not erased (programmed since its block's
// last erase, or preloaded) is an error (n_prog_not_erased).
// a silent die drives no byte on any read strobe until reset; a die whose reset fails
// (reset_fails: after FFh it stays busy until the knob is cleared and another FFh comes).
// Log: every command with its cycle (cmd_log) and the bus cycles addressed to the die
// (n_bus: command, address, data-in cycles and read strobes).
// Plane of a data out: the die keeps the plane it last had addressed by a row (addr_plane:
// the row of 00h-address-30h/31h/32h, 06h-address-E0h, 60h-D0h/D1h, 80h and 85h with a
// row) and the row each plane's cache register holds (creg_row). Change Read Column
// 05h-E0h names no plane; its data comes from the last addressed plane, so a 05h-E0h whose
// data out would come from the other plane (the cache register just loaded by a cache read
// step whose 00h-address-31h named the other plane) is an ONFI rule error, and the die
// outputs the last addressed plane's cache register (the wrong data, which the scoreboard
// sees too; counted in n_chg_rcol_wrong_plane). Change Read Column Enhanced 06h-E0h selects
// the plane of its row; a row that is not the page in that plane's cache register is an
// ONFI rule error. A random cache read step whose one row lies in the other plane than the
// prior op's one page is counted in n_cache_plane_switch.
// Opcode table: the die knows the block's opcode table (opc, the environment's copy of
// it, idn_opc_table; a die made alone has one at the register map's reset values). A
// command byte that is the opcode of a not-valid entry and of no valid entry is an ONFI
// rule error and is not executed (counted in n_opc_refused): the address and data-in
// cycles after it are ignored, and so is a second cycle that would confirm it (E0h, 30h,
// 32h, 10h, 11h, 15h, D0h, D1h); status commands leave that state as they leave any
// command sequence. Change Read Column 05h-E0h taken while the table's
// OPC_CHG_RCOL_ENH entry is not valid is counted in n_chg_rcol_enh_off.
class idn_nand_die;
  typedef struct {
    int unsigned col;
    int unsigned bitn;
    int unsigned reads;  // array reads that still see the flip, 0: every read
  } flip_t;

  // The last program or erase that ended on a row (program) or block (erase): how many
  // planes it had and which of them failed.
  typedef struct {
    int unsigned planes;
    bit [1:0]    fail_mask;
  } op_rec_t;

  typedef struct {
    int              op;       // arr_op_e
    int unsigned     rows[2];
    int unsigned     nrows;
    longint unsigned at;
  } arr_rec_t;

  typedef struct {
    byte unsigned    addr;
    logic [31:0]     value;
    longint unsigned at;
  } feat_rec_t;

  typedef enum {
    ARR_NONE,
    ARR_READ,
    ARR_PROG,
    ARR_ERASE,
    ARR_RESET
  } arr_op_e;
  typedef enum {
    OUT_NONE,
    OUT_DATA,
    OUT_STATUS,
    OUT_STATUS_ENH,
    OUT_ID,
    OUT_FEAT
  } out_mode_e;

  int unsigned gid;
  byte unsigned pages[int unsigned][];
  flip_t flips[int unsigned][$];
  bit prog_fail_rows[int unsigned];
  bit erase_fail_blocks[int unsigned];
  bit stuck_next;
  op_rec_t prog_log[int unsigned];
  op_rec_t erase_log[int unsigned];
  arr_rec_t arr_log[$];
  int unsigned n_prog_not_erased;
  bit silent_status_next;  // go silent at the next status read
  int stop_dout_after = -1;  // go silent after this many bytes of the next data-out
  bit silent;  // drives no byte on a read strobe until reset
  bit reset_fails;  // FFh leaves the die busy (its reset never ends) while set
  typedef struct {
    byte unsigned    opc;
    longint unsigned at;
  } cmd_rec_t;
  cmd_rec_t cmd_log[$];
  int unsigned n_bus;
  int unsigned dout_phase_bytes;

  // Timings in core cycles.
  int unsigned t_r = 300;
  int unsigned t_prog = 800;
  int unsigned t_bers = 1500;
  int unsigned t_rst = 40;
  int unsigned t_cbsy = 20;  // cache program busy (15h)
  int unsigned t_rcbsy = 20;  // cache read busy (31h, 3Fh)
  int unsigned t_dbsy = 8;
  int unsigned t_feat = 12;
  int unsigned t_susp = 30;
  int unsigned t_susp_lat = 0;  // suspend latency during which the operation may still end
  byte unsigned suspend_opc;
  byte unsigned resume_opc;
  bit suspend_defined;

  // Busy state.
  longint unsigned now;
  arr_op_e arr_op;
  longint unsigned arr_until;
  bit stuck;
  bit io_wait_array;
  longint unsigned io_until;
  bit rdy_q;
  longint unsigned ready_at;
  bit became_ready;
  bit fail_bit;
  bit failc_bit;
  bit plane_fail[2];
  bit plane_failc[2];
  bit arr_cache_prog;  // the running program was confirmed with 15h
  bit cprog_pending;  // a cache program confirm waits for the running program
  bit cprog_last;  // the waiting confirm was 10h
  int unsigned cprog_rows[$];
  int unsigned arr_rows[$];
  int unsigned cache_pending_rows[$];
  bit cache_pending;
  bit cache_pending_last;
  byte unsigned prog_data[int unsigned][];

  // Suspend, and its statistics per program or erase: suspends accepted, the shortest
  // resumed interval before a further suspend, suspend commands that found no operation
  // (ignored).
  int unsigned op_suspends;
  int unsigned max_op_suspends;
  bit op_resumed;
  longint unsigned last_resume_at;
  longint unsigned min_resume_gap = 64'hFFFF_FFFF_FFFF_FFFF;
  int unsigned n_suspend_idle;
  int unsigned n_suspend_late;  // suspends whose operation ended during the suspend latency
  bit suspended;
  arr_op_e susp_op;
  longint unsigned susp_remaining;
  int unsigned susp_rows[$];

  // Registers.
  byte unsigned preg[2][];
  byte unsigned creg[2][];
  int unsigned preg_rows[$];  // rows of the last array read into preg
  bit preg_valid;
  int unsigned queued_rows[$];  // planes queued by 32h, 11h, D1h
  byte unsigned cur_cmd;
  byte unsigned addr[$];
  bit addr_taken;
  int unsigned col;
  int unsigned plane_sel;
  out_mode_e out_mode;
  int unsigned prog_plane;
  int unsigned prog_row[2];
  bit prog_open[2];
  int unsigned out_count;
  byte unsigned feat_addr;
  byte unsigned feat_params[$];
  logic [31:0] features[byte unsigned];
  feat_rec_t feat_log[$];
  bit feat_last_param;
  bit enh_addr_open;  // 78h taken, collecting its row address
  byte unsigned enh_addr[$];
  int unsigned enh_plane;

  // Statistics for coverage and checks.
  int unsigned n_read, n_read_2plane, n_cache_seq, n_cache_end, n_prog, n_prog_2plane, n_prog_cache;
  int unsigned n_erase, n_erase_2plane, n_reset, n_suspend, n_resume, n_chg_rcol, n_chg_wcol;
  int unsigned n_flips_applied, n_prog_fail, n_erase_fail, n_status_polls, n_get_feat;
  int unsigned
      n_cache_random, n_cache_2plane, n_status_enh, n_prog_cache_overlap, n_silenced, n_rule_errors;
  // Plane of a data out (see the header): the plane last addressed by a row, the row in
  // each plane's cache register, plane-switching random cache read steps, 05h-E0h data outs
  // from the other plane than the one their data was expected from.
  int unsigned addr_plane;
  int unsigned creg_row[2];
  bit creg_valid[2];
  int unsigned n_cache_plane_switch;
  int unsigned n_chg_rcol_wrong_plane;
  // Cache program chains: a chain is open from a 15h confirm until the 10h that ends it
  // (n_prog_cache_end counts those) or a reset.
  bit prog_chain_open;
  int unsigned n_prog_cache_end;
  // Opcode table of the block, refused command bytes, whether the cycles on the bus still
  // belong to a refused command, and the 05h-E0h taken with OPC_CHG_RCOL_ENH not valid.
  idn_opc_table opc;
  int unsigned n_opc_refused;
  bit cmd_refused;
  byte unsigned refused_opc;
  int unsigned n_chg_rcol_enh_off;
  // Resets that found a program's data-in open without its confirm (the page register is
  // cleared, the page is not programmed; rows in din_reset_rows), and resets that ended a
  // program or erase running in the array (n_reset_abort).
  int unsigned n_din_reset;
  bit din_reset_rows[int unsigned];
  int unsigned n_reset_abort;
  // RESET LUN (FAh): taken, waiting for its three row-address cycles; resets started.
  bit lun_reset_open;
  int unsigned n_reset_lun;
  int unsigned lun_reset_rows[$];
  // Hangs of a read retry's steps, for the tests of the retries count. feat_hang_armed:
  // the set features that writes feat_hang_value stays busy (R/B low, status not ready)
  // until a reset (FFh or FAh end a feature busy time). read_hang_armed: the set features
  // that writes read_hang_value arms stuck_next, so the array read after it never ends
  // until a reset. Each knob disarms itself when it fires and keeps the cycle of that
  // feature write (feat_hang_at, read_hang_at) and its count (n_feat_hang, n_read_hang).
  bit feat_hang_armed;
  logic [31:0] feat_hang_value;
  longint unsigned feat_hang_at;
  int unsigned n_feat_hang;
  bit read_hang_armed;
  logic [31:0] read_hang_value;
  longint unsigned read_hang_at;
  int unsigned n_read_hang;

  // Called at the last parameter of a set features (its busy time already started).
  function void retry_hang_at_feature(logic [31:0] value);
    if (feat_hang_armed && value == feat_hang_value) begin
      feat_hang_armed = 0;
      feat_hang_at = now;
      n_feat_hang++;
      io_until = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    if (read_hang_armed && value == read_hang_value) begin
      read_hang_armed = 0;
      read_hang_at = now;
      n_read_hang++;
      stuck_next = 1;
    end
  endfunction

  function new(int unsigned gid_i);
    gid   = gid_i;
    rdy_q = 1;
    opc   = new();
    void'($value$plusargs("DIE_SUSP_LAT=%d", t_susp_lat));
    for (int p = 0; p < 2; p++) begin
      preg[p] = new[PAGE_BYTES];
      creg[p] = new[PAGE_BYTES];
      foreach (preg[p][i]) preg[p][i] = 8'hFF;
      foreach (creg[p][i]) creg[p][i] = 8'hFF;
    end
  endfunction

  function string name();
    return $sformatf("die %0d", gid);
  endfunction

  static function int unsigned row_page(int unsigned row);
    return row & ((1 << PAGE_BITS) - 1);
  endfunction

  static function int unsigned row_block(int unsigned row);
    return row >> PAGE_BITS;
  endfunction

  static function int unsigned row_plane(int unsigned row);
    return row_block(row) & 1;
  endfunction

  function bit rdy();
    return rdy_q;
  endfunction

  function byte unsigned status();
    byte unsigned sr;
    sr = 0;
    sr[SR_RDY] = rdy_q;
    // A suspended program or erase has not finished in the array: ARDY stays low.
    sr[SR_ARDY] = rdy_q && (arr_op == ARR_NONE) && !suspended;
    sr[SR_FAIL] = fail_bit;
    sr[SR_FAILC] = failc_bit;
    sr[SR_WP_N] = 1'b1;
    return sr;
  endfunction

  // Read status enhanced: ready bits of the die, FAIL and FAILC of the addressed plane.
  function byte unsigned status_enh(int unsigned p);
    byte unsigned sr;
    sr = status();
    sr[SR_FAIL] = plane_fail[p];
    sr[SR_FAILC] = plane_failc[p];
    return sr;
  endfunction

  function void rule_error(string msg);
    n_rule_errors++;
    idn_dv_log::error($sformatf("%s: ONFI rule: %s", name(), msg));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Backdoor access for tests, the reference model and the scoreboard.
  // ---------------------------------------------------------------------------------------
  function void load_page(int unsigned row, const ref byte unsigned data[]);
    pages[row] = new[PAGE_BYTES];
    foreach (pages[row][i]) pages[row][i] = (i < data.size()) ? data[i] : 8'hFF;
  endfunction

  function void peek_page(int unsigned row, ref byte unsigned data[]);
    data = new[PAGE_BYTES];
    if (pages.exists(row)) data = pages[row];
    else foreach (data[i]) data[i] = 8'hFF;
  endfunction

  function void add_flip(int unsigned row, int unsigned column, int unsigned bitn, bit first_only,
                         int unsigned reads = 0);
    flip_t f;
    f.col   = column;
    f.bitn  = bitn;
    f.reads = first_only ? 1 : reads;
    flips[row].push_back(f);
  endfunction

  // The array read: stored bytes with the injected flips applied.
  function void array_read(int unsigned row, ref byte unsigned data[]);
    peek_page(row, data);
    if (flips.exists(row)) begin
      flip_t keep[$];
      foreach (flips[row][i]) begin
        data[flips[row][i].col][flips[row][i].bitn] ^= 1'b1;
        n_flips_applied++;
        if (flips[row][i].reads == 0) begin
          keep.push_back(flips[row][i]);
        end else if (flips[row][i].reads > 1) begin
          flip_t f;
          f = flips[row][i];
          f.reads--;
          keep.push_back(f);
        end
      end
      flips[row] = keep;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Busy timers, advanced once per core cycle.
  // ---------------------------------------------------------------------------------------
  function void start_array(arr_op_e op, int unsigned duration, const ref int unsigned rows[$],
                            input bit resumed = 0);
    if (!resumed && op != ARR_RESET) log_array(op, rows);
    if (arr_op != ARR_NONE && op != ARR_RESET) begin
      idn_dv_log::error(
          $sformatf(
          "%s: array operation %s while the array is busy with %s", name(), op.name(), arr_op.name()
          ));
    end
    arr_op = op;
    arr_until = now + duration;
    arr_rows = rows;
    if (idn_dv_log::verbose())
      idn_dv_log::note(
          $sformatf("nand %s %s rows %p cycle %0d busy %0d", name(), op.name(), rows, now, duration
          ));
    if (stuck_next && op != ARR_RESET) begin
      stuck = 1;
      stuck_next = 0;
    end
  endfunction

  function void log_array(arr_op_e op, const ref int unsigned rows[$]);
    arr_rec_t r;
    r.op = int'(op);
    r.nrows = rows.size();
    r.rows = '{0, 0};
    foreach (rows[i]) if (i < 2) r.rows[i] = rows[i];
    r.at = now;
    arr_log.push_back(r);
  endfunction

  // Array operations that touched block blk (a two-plane operation counts for both blocks),
  // from log index from on, as a string of kinds and pages ("P3 R3 E"), for order checks.
  function string block_ops(int unsigned blk, int unsigned from = 0);
    string s;
    s = "";
    for (int unsigned i = from; i < arr_log.size(); i++) begin
      for (int unsigned k = 0; k < arr_log[i].nrows && k < 2; k++) begin
        int unsigned r;
        r = arr_log[i].rows[k];
        if (row_block(r) != blk) continue;
        if (s.len() != 0) s = {s, " "};
        case (arr_log[i].op)
          int'(ARR_READ): s = {s, $sformatf("R%0d", row_page(r))};
          int'(ARR_PROG): s = {s, $sformatf("P%0d", row_page(r))};
          default: s = {s, "E"};
        endcase
      end
    end
    return s;
  endfunction

  // Array operations of kind op (a read or program of row, an erase of its block) from
  // log index from on.
  function int unsigned count_ops(arr_op_e op, int unsigned row, int unsigned from = 0);
    int unsigned n;
    n = 0;
    for (int unsigned i = from; i < arr_log.size(); i++) begin
      if (arr_log[i].op != int'(op)) continue;
      for (int unsigned k = 0; k < arr_log[i].nrows && k < 2; k++) begin
        if (op == ARR_ERASE ? row_block(
                arr_log[i].rows[k]
            ) == row_block(
                row
            ) : arr_log[i].rows[k] == row)
          n++;
      end
    end
    return n;
  endfunction

  // Whether an array operation from log index from on touched row (or its block for an
  // erase).
  function bit touched(int unsigned row, int unsigned from = 0);
    for (int unsigned i = from; i < arr_log.size(); i++) begin
      for (int unsigned k = 0; k < arr_log[i].nrows && k < 2; k++) begin
        if (arr_log[i].rows[k] == row) return 1;
        if (arr_log[i].op == int'(ARR_ERASE) && row_block(arr_log[i].rows[k]) == row_block(row))
          return 1;
      end
    end
    return 0;
  endfunction

  function void finish_array();
    case (arr_op)
      ARR_READ: begin
        foreach (arr_rows[i]) begin
          int unsigned p;
          p = row_plane(arr_rows[i]);
          array_read(arr_rows[i], preg[p]);
        end
        preg_rows  = arr_rows;
        preg_valid = 1;
      end
      ARR_PROG: begin
        bit any_fail;
        bit pf[2];
        any_fail = 0;
        pf = '{0, 0};
        foreach (arr_rows[i]) begin
          int unsigned r;
          r = arr_rows[i];
          if (prog_fail_rows.exists(r)) begin
            any_fail = 1;
            pf[row_plane(r)] = 1;
            prog_fail_rows.delete(r);
            n_prog_fail++;
          end else begin
            pages[r] = prog_data[r];
          end
          prog_data.delete(r);
        end
        set_fail(any_fail, pf);
        log_op(prog_log, 0, pf);
      end
      ARR_ERASE: begin
        bit any_fail;
        bit pf[2];
        any_fail = 0;
        pf = '{0, 0};
        foreach (arr_rows[i]) begin
          int unsigned blk;
          blk = row_block(arr_rows[i]);
          if (erase_fail_blocks.exists(blk)) begin
            any_fail  = 1;
            pf[blk&1] = 1;
            erase_fail_blocks.delete(blk);
            n_erase_fail++;
          end else begin
            for (int unsigned pg = 0; pg < CFG.pages_per_block; pg++) begin
              int unsigned r;
              r = (blk << PAGE_BITS) | pg;
              if (pages.exists(r)) pages.delete(r);
            end
          end
        end
        set_fail(any_fail, pf);
        log_op(erase_log, 1, pf);
      end
      default: ;
    endcase
    if (arr_op == ARR_PROG || arr_op == ARR_ERASE) begin
      if (op_suspends > max_op_suspends) max_op_suspends = op_suspends;
      op_suspends = 0;
      op_resumed  = 0;
    end
    arr_op = ARR_NONE;
    arr_cache_prog = 0;
    arr_rows.delete();
  endfunction

  function void log_op(ref op_rec_t log[int unsigned], input bit by_block, input bit pf[2]);
    op_rec_t r;
    r.planes = arr_rows.size();
    r.fail_mask = {pf[1], pf[0]};
    foreach (arr_rows[i]) log[by_block?row_block(arr_rows[i]) : arr_rows[i]] = r;
  endfunction

  // FAIL of the operation that just ended, FAILC of the one before, per plane as well.
  function void set_fail(bit any_fail, bit pf[2]);
    failc_bit = fail_bit;
    fail_bit  = any_fail;
    for (int p = 0; p < 2; p++) begin
      plane_failc[p] = plane_fail[p];
      plane_fail[p]  = pf[p];
    end
  endfunction

  // Cache transfer: page register to cache register for the rows last read.
  function void cache_transfer();
    foreach (preg_rows[i]) begin
      int unsigned p;
      p = row_plane(preg_rows[i]);
      creg[p] = preg[p];
      creg_row[p] = preg_rows[i];
      creg_valid[p] = 1;
      plane_sel = p;
    end
    col = 0;
    out_mode = OUT_DATA;
  endfunction

  function void start_cache(int unsigned next_rows[$], bit last);
    cache_transfer();
    preg_valid = 0;
    io_until   = now + t_rcbsy;
    if (!last) begin
      start_array(ARR_READ, t_r, next_rows);
    end
  endfunction

  function void tick(longint unsigned cycle);
    bit was_rdy;
    now = cycle;
    was_rdy = rdy_q;
    if (arr_op != ARR_NONE && !stuck && now >= arr_until) begin
      arr_op_e op;
      op = arr_op;
      finish_array();
      if (op == ARR_READ && io_wait_array && !cache_pending) begin
        // Plain page read: page register and cache register both hold the page.
        foreach (preg_rows[i]) begin
          creg[row_plane(preg_rows[i])] = preg[row_plane(preg_rows[i])];
          creg_row[row_plane(preg_rows[i])] = preg_rows[i];
          creg_valid[row_plane(preg_rows[i])] = 1;
        end
      end
      if (cache_pending) begin
        cache_pending = 0;
        start_cache(cache_pending_rows, cache_pending_last);
      end
      io_wait_array = 0;
      if (cprog_pending) begin
        cprog_pending = 0;
        start_program(cprog_rows, cprog_last);
      end
    end
    rdy_q = !io_wait_array && !cache_pending && !cprog_pending && now >= io_until;
    if (rdy_q && !was_rdy) begin
      ready_at = now;
      became_ready = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Bus events from the PHY model (this die selected).
  // ---------------------------------------------------------------------------------------
  function bit addr_count_ok(int unsigned want, string what);
    if (addr.size() != want) begin
      idn_dv_log::error(
          $sformatf("%s: %s with %0d address cycles, expected %0d", name(), what, addr.size(), want
          ));
      return 0;
    end
    return 1;
  endfunction

  // The column address of the command; a column that is not a sector start of a packed
  // page (a multiple of the packing unit) or lies past the page is an error.
  function int unsigned addr_col();
    int unsigned col_a;
    col_a = addr[0] | (int'(addr[1]) << 8);
    if (col_a % PACK_BYTES != 0 || col_a >= PAGE_BYTES)
      idn_dv_log::error($sformatf(
                        {
                          "%s: column %0d is not a sector start of a packed page ",
                          "(unit %0d, page %0d)"
                        },
                        name(),
                        col_a,
                        PACK_BYTES,
                        PAGE_BYTES
                        ));
    return col_a;
  endfunction

  function int unsigned addr_row(int unsigned first);
    return addr[first] | (int'(addr[first+1]) << 8) | (int'(addr[first+2]) << 16);
  endfunction

  function bit row_ok(int unsigned row);
    if (row_block(row) >= CFG.blocks_per_die || (row >> (PAGE_BITS + BLOCK_BITS)) != 0) begin
      idn_dv_log::error($sformatf("%s: row %h out of range", name(), row));
      return 0;
    end
    return 1;
  endfunction

  function void check_planes(const ref int unsigned rows[$]);
    if (rows.size() == 2 && row_plane(rows[0]) == row_plane(rows[1])) begin
      idn_dv_log::error(
          $sformatf("%s: two-plane operation on one plane (rows %h %h)", name(), rows[0], rows[1]));
    end
    if (rows.size() == 2 && row_page(rows[0]) != row_page(rows[1])) begin
      idn_dv_log::error(
          $sformatf(
          "%s: two-plane operation on different pages (rows %h %h)", name(), rows[0], rows[1]));
    end
    if (rows.size() > 2) idn_dv_log::error($sformatf("%s: %0d planes queued", name(), rows.size()));
  endfunction

  function bit allowed_while_busy(byte unsigned c);
    if (c == 8'h70 || c == 8'h78 || c == 8'hFF || c == 8'hFA) return 1;
    if (suspend_defined && c == suspend_opc) return 1;
    return 0;
  endfunction

  // Program of rows confirmed by 10h (last: busy until the array is done) or 15h (cache:
  // ready again after tCBSY while the array programs).
  function void start_program(const ref int unsigned rows[$], input bit last);
    foreach (rows[i]) begin
      if (pages.exists(rows[i])) begin
        n_prog_not_erased++;
        idn_dv_log::error($sformatf(
                          "%s: program of block %0d page %0d, which is not erased",
                          name(),
                          row_block(
                              rows[i]
                          ),
                          row_page(
                              rows[i]
                          )
                          ));
      end
    end
    start_array(ARR_PROG, t_prog, rows);
    arr_cache_prog = !last;
    if (last) begin
      io_wait_array = 1;
    end else begin
      io_wait_array = 0;
      io_until = now + t_cbsy;
    end
    rdy_q = 0;
  endfunction

  // Commands a ready die accepts while its array still runs a cache operation.
  function bit array_cmd_ok(byte unsigned c);
    if (arr_op == ARR_READ) begin
      if (c inside {8'h70, 8'h78, 8'h00, 8'h05, 8'h06, 8'hE0, 8'h31, 8'h3F, 8'h32, 8'hFF, 8'hFA})
        return 1;
      rule_error($sformatf("command %h while a cache read runs in the array", c));
      return 0;
    end
    if (arr_op == ARR_PROG) begin
      if (!arr_cache_prog && !(c inside {8'h70, 8'h78, 8'hFF, 8'hFA})) begin
        rule_error($sformatf("command %h while a program runs in the array", c));
        return 0;
      end
      if (c inside {8'h70, 8'h78, 8'h80, 8'h85, 8'h10, 8'h11, 8'h15, 8'hFF, 8'hFA}) return 1;
      if (suspend_defined && c == suspend_opc) return 1;
      rule_error($sformatf("command %h while a cache program runs in the array", c));
      return 0;
    end
    return 1;
  endfunction

  // Reset of the die's LUN (FFh, or FAh after its row address): ends whatever runs, busy
  // t_rst.
  function void reset_lun_state();
    int unsigned none[$];
    note_reset();
    prog_chain_open = 0;
    n_reset++;
    stuck = reset_fails;
    suspended = 0;
    cache_pending = 0;
    cprog_pending = 0;
    arr_cache_prog = 0;
    silent = 0;
    queued_rows.delete();
    prog_data.delete();
    prog_open = '{0, 0};
    fail_bit = 0;
    failc_bit = 0;
    plane_fail = '{0, 0};
    plane_failc = '{0, 0};
    out_mode = OUT_NONE;
    arr_op = ARR_NONE;
    io_until = now;  // a reset also ends a feature, cache or suspend busy time
    start_array(ARR_RESET, t_rst, none);
    io_wait_array = 1;
    rdy_q = 0;
  endfunction

  // Command cycles with byte c in the command log from index from on.
  function int unsigned count_cmd(byte unsigned c, int unsigned from = 0);
    int unsigned n;
    n = 0;
    for (int unsigned i = from; i < cmd_log.size(); i++) if (cmd_log[i].opc == c) n++;
    return n;
  endfunction

  // The opcode table check of a command byte: refused (a rule error, not executed) when c
  // is the opcode of a not-valid entry and of no valid entry; the confirm of a refused
  // command is not executed either. Returns 1 when the command is not to be executed.
  function bit opc_refuse(byte unsigned c);
    string entries;
    if (opc.refused(c, entries)) begin
      n_opc_refused++;
      rule_error(
          $sformatf(
          "command %h is the opcode of %s, not valid in the opcode table: not executed", c, entries
          ));
      cmd_refused = 1;
      refused_opc = c;
      addr.delete();
      return 1;
    end
    if (!cmd_refused || c == 8'h70 || c == 8'h78) return 0;
    cmd_refused = 0;
    if (c inside {8'hE0, 8'h30, 8'h32, 8'h10, 8'h11, 8'h15, 8'hD0, 8'hD1}) begin
      if (idn_dv_log::verbose())
        idn_dv_log::note($sformatf(
                         "nand %s: %h after the refused %h not executed", name(), c, refused_opc));
      cur_cmd = c;
      addr.delete();
      return 1;
    end
    return 0;
  endfunction

  function void cmd(byte unsigned c);
    cmd_rec_t rec;
    rec.opc = c;
    rec.at  = now;
    cmd_log.push_back(rec);
    n_bus++;
    if (opc_refuse(c)) return;
    if (!rdy_q && !allowed_while_busy(c)) begin
      idn_dv_log::error($sformatf("%s: command %h while busy", name(), c));
      return;
    end
    if (c != 8'h70 && c != 8'h78) feat_last_param = 0;
    if (lun_reset_open && c != 8'h70 && c != 8'h78) begin
      rule_error($sformatf("command %h after FAh with %0d of its 3 address cycles", c, addr.size()
                 ));
      lun_reset_open = 0;
    end
    if (!rdy_q && arr_op == ARR_RESET && !(c inside {8'h70, 8'h78, 8'hFF, 8'hFA}))
      rule_error($sformatf("command %h while the LUN resets", c));
    if (c != 8'h78) enh_addr_open = 0;
    if (rdy_q && !array_cmd_ok(c)) return;
    case (c)
      8'hFF: reset_lun_state();
      8'hFA: begin
        // RESET LUN: the reset starts with the third row-address cycle (address()).
        lun_reset_open = 1;
      end
      8'h70: begin
        out_mode = OUT_STATUS;
        n_status_polls++;
        return;  // status does not disturb a command sequence in progress
      end
      8'h78: begin
        out_mode = OUT_NONE;
        enh_addr_open = 1;
        enh_addr.delete();
        n_status_polls++;
        n_status_enh++;
        return;  // nor does read status enhanced; its address cycles are its own
      end
      8'h00, 8'h05, 8'h06, 8'h60, 8'h90, 8'hEF, 8'hEE: ;
      8'h30, 8'h32: begin
        int unsigned rows[$];
        if (!addr_count_ok(5, "page read")) return;
        if (!row_ok(addr_row(2))) return;
        col  = addr_col();
        rows = queued_rows;
        rows.push_back(addr_row(2));
        addr_plane = row_plane(addr_row(2));
        if (c == 8'h32) begin
          queued_rows = rows;
          io_until = now + t_dbsy;
          rdy_q = 0;
        end else begin
          check_planes(rows);
          if (rows.size() > 1) n_read_2plane++;
          n_read++;
          queued_rows.delete();
          plane_sel = row_plane(addr_row(2));
          out_mode  = OUT_DATA;
          start_array(ARR_READ, t_r, rows);
          io_wait_array = 1;
          rdy_q = 0;
        end
      end
      8'h31, 8'h3F: begin
        int unsigned rows[$];
        bit last;
        last = (c == 8'h3F);
        if (c == 8'h31) begin
          if (addr.size() == 5 && cur_cmd == 8'h00) begin
            int unsigned prior[$];
            if (!row_ok(addr_row(2))) return;
            rows = queued_rows;
            rows.push_back(addr_row(2));
            queued_rows.delete();
            n_cache_random++;
            addr_plane = row_plane(addr_row(2));
            // The prior op: the read running in the array, else the page register's rows.
            prior = (arr_op == ARR_READ) ? arr_rows : preg_rows;
            if (rows.size() == 1 && prior.size() == 1 && row_plane(prior[0]) != addr_plane)
              n_cache_plane_switch++;
          end else if (addr.size() == 0) begin
            foreach (preg_rows[i]) rows.push_back(preg_rows[i] + 1);
            if (arr_op == ARR_READ) begin
              rows.delete();
              foreach (arr_rows[i]) rows.push_back(arr_rows[i] + 1);
            end
            foreach (rows[i]) begin
              if (row_page(rows[i]) == 0 || row_page(rows[i]) >= CFG.pages_per_block) begin
                rule_error($sformatf(
                           "sequential cache read 31h past the last page of block %0d",
                           row_block(
                               rows[i] - 1
                           )
                           ));
                return;
              end
            end
          end else begin
            idn_dv_log::error($sformatf(
                              "%s: cache read with %0d address cycles", name(), addr.size()));
            return;
          end
          check_planes(rows);
          n_cache_seq++;
          if (rows.size() > 1) n_cache_2plane++;
        end else begin
          n_cache_end++;
        end
        if (!preg_valid && arr_op != ARR_READ) begin
          rule_error($sformatf("cache read %h without a page read before", c));
          return;
        end
        if (arr_op == ARR_READ) begin
          cache_pending = 1;
          cache_pending_rows = rows;
          cache_pending_last = last;
          rdy_q = 0;
        end else begin
          start_cache(rows, last);
          rdy_q = 0;
        end
      end
      8'hE0: begin
        if (cur_cmd == 8'h05) begin
          if (!addr_count_ok(2, "change read column")) return;
          col = addr_col();
          if (!opc.valid(OPC_CHG_RCOL_ENH)) n_chg_rcol_enh_off++;
          if (plane_sel != addr_plane) begin
            // 05h-E0h names no plane: the data comes from the last addressed plane.
            n_chg_rcol_wrong_plane++;
            rule_error($sformatf(
                       {
                         "change read column 05h-E0h reads plane %0d's cache register (row %h) ",
                         "but plane %0d was addressed last (00h-address-31h/30h/32h, 06h, 60h, ",
                         "80h or 85h): the die outputs plane %0d's cache register (row %h)"
                       },
                       plane_sel,
                       creg_row[plane_sel],
                       addr_plane,
                       addr_plane,
                       creg_row[addr_plane]
                       ));
            plane_sel = addr_plane;
          end
        end else if (cur_cmd == 8'h06) begin
          int unsigned row;
          if (!addr_count_ok(5, "change read column enhanced")) return;
          col = addr_col();
          row = addr_row(2);
          plane_sel = row_plane(row);
          addr_plane = plane_sel;
          if (!creg_valid[plane_sel] || creg_row[plane_sel] != row)
            rule_error($sformatf(
                       {
                         "change read column enhanced 06h-E0h names row %h (block %0d page %0d), ",
                         "but plane %0d's cache register holds %s"
                       },
                       row,
                       row_block(
                           row
                       ),
                       row_page(
                           row
                       ),
                       plane_sel,
                       creg_valid[plane_sel] ? $sformatf(
                           "row %h", creg_row[plane_sel]
                       ) : "no page"
                       ));
        end else begin
          idn_dv_log::error($sformatf("%s: E0h after %h", name(), cur_cmd));
          return;
        end
        n_chg_rcol++;
        out_mode = OUT_DATA;
      end
      8'h80, 8'h85: begin
        if (suspended) idn_dv_log::error($sformatf("%s: program while suspended", name()));
        if (c == 8'h85) n_chg_wcol++;
        if (c == 8'h85 && !prog_open[0] && !prog_open[1])
          rule_error("change write column 85h with no data-in open");
      end
      8'h10, 8'h11, 8'h15: begin
        int unsigned rows[$];
        if (!addr_taken) take_prog_addr();
        if (!prog_open[prog_plane]) begin
          rule_error($sformatf(
                     "program confirm %h with no data-in open (no 80h since the %s)",
                     c,
                     (cur_cmd == 8'hFF) ? "reset" : "last confirm"
                     ));
          return;
        end
        prog_data[prog_row[prog_plane]] = preg[prog_plane];
        prog_open[prog_plane] = 0;
        rows = queued_rows;
        rows.push_back(prog_row[prog_plane]);
        if (c == 8'h11) begin
          queued_rows = rows;
          io_until = now + t_dbsy;
          rdy_q = 0;
        end else begin
          check_planes(rows);
          if (rows.size() > 1) n_prog_2plane++;
          if (c == 8'h15) n_prog_cache++;
          if (c == 8'h10 && prog_chain_open) n_prog_cache_end++;
          prog_chain_open = (c == 8'h15);
          n_prog++;
          queued_rows.delete();
          rdy_q = 0;
          if (arr_op == ARR_PROG) begin
            // The page waits in the cache register until the running program ends.
            n_prog_cache_overlap++;
            cprog_pending = 1;
            cprog_rows = rows;
            cprog_last = (c == 8'h10);
          end else begin
            start_program(rows, c == 8'h10);
          end
        end
      end
      8'hD0, 8'hD1: begin
        int unsigned rows[$];
        if (cur_cmd != 8'h60) begin
          idn_dv_log::error($sformatf("%s: erase confirm %h after %h", name(), c, cur_cmd));
          return;
        end
        if (!addr_count_ok(3, "erase")) return;
        if (!row_ok(addr_row(0))) return;
        if (suspended) idn_dv_log::error($sformatf("%s: erase while suspended", name()));
        rows = queued_rows;
        rows.push_back(addr_row(0));
        addr_plane = row_plane(addr_row(0));
        if (c == 8'hD1) begin
          queued_rows = rows;
          io_until = now + t_dbsy;
          rdy_q = 0;
        end else begin
          if (rows.size() == 2 && row_plane(rows[0]) == row_plane(rows[1]))
            idn_dv_log::error($sformatf("%s: two-plane erase on one plane", name()));
          if (rows.size() > 1) n_erase_2plane++;
          n_erase++;
          queued_rows.delete();
          start_array(ARR_ERASE, t_bers, rows);
          io_wait_array = 1;
          rdy_q = 0;
        end
      end
      default: begin
        if (suspend_defined && c == suspend_opc) begin
          if ((arr_op == ARR_PROG || arr_op == ARR_ERASE) && !suspended && t_susp_lat != 0 &&
              arr_until <= now + t_susp_lat) begin
            // The operation ends within the suspend latency: not suspended; the die reads
            // ready with the operation's result when it ends.
            n_suspend_late++;
            io_until = (arr_until > now + t_susp) ? arr_until : now + t_susp;
            rdy_q = 0;
          end else if ((arr_op == ARR_PROG || arr_op == ARR_ERASE) && !suspended) begin
            n_suspend++;
            op_suspends++;
            if (op_resumed && now - last_resume_at < min_resume_gap)
              min_resume_gap = now - last_resume_at;
            suspended = 1;
            susp_op = arr_op;
            susp_rows = arr_rows;
            susp_remaining = (arr_until > now) ? arr_until - now : 0;
            // With a suspend latency the operation goes on until the latency ends.
            if (t_susp_lat != 0) susp_remaining -= t_susp_lat;
            arr_op = ARR_NONE;
            arr_rows.delete();
            io_wait_array = 0;
            io_until = now + ((t_susp_lat != 0) ? t_susp_lat : t_susp);
            rdy_q = 0;
          end else begin
            // Nothing to suspend (the program or erase ended, or is suspended already): a
            // real die ignores the command and stays ready, its status unchanged.
            n_suspend_idle++;
          end
        end else if (suspend_defined && c == resume_opc) begin
          if (!suspended) begin
            rule_error("resume with no program or erase suspended");
          end else begin
            n_resume++;
            suspended = 0;
            op_resumed = 1;
            last_resume_at = now;
            start_array(susp_op, susp_remaining, susp_rows, 1);
            io_wait_array = 1;
            rdy_q = 0;
          end
        end else begin
          idn_dv_log::error($sformatf("%s: unknown command %h", name(), c));
        end
      end
    endcase
    cur_cmd = c;
    addr.delete();
    addr_taken = 0;
    feat_params.delete();
    out_count = 0;
  endfunction

  function void address(byte unsigned a);
    n_bus++;
    if (cmd_refused) return;  // an address cycle of a refused command
    if (enh_addr_open) begin
      enh_addr.push_back(a);
      if (enh_addr.size() == 3) begin
        int unsigned row;
        row = enh_addr[0] | (int'(enh_addr[1]) << 8) | (int'(enh_addr[2]) << 16);
        enh_addr_open = 0;
        void'(row_ok(row));
        enh_plane = row_plane(row);
        out_mode  = OUT_STATUS_ENH;
      end
      return;
    end
    if (lun_reset_open) begin
      addr.push_back(a);
      if (addr.size() == 3) begin
        int unsigned row;
        row = addr_row(0);
        lun_reset_open = 0;
        if ((row >> (PAGE_BITS + BLOCK_BITS)) != 0)
          rule_error($sformatf("RESET LUN row address %h names another LUN", row));
        n_reset_lun++;
        lun_reset_rows.push_back(row);
        reset_lun_state();
        addr.delete();
      end
      return;
    end
    if (!rdy_q) begin
      idn_dv_log::error($sformatf("%s: address cycle while busy", name()));
      return;
    end
    addr.push_back(a);
    if (cur_cmd == 8'hEE && addr.size() == 1) begin
      feat_addr = a;
      n_get_feat++;
      io_until = now + t_feat;
      rdy_q = 0;
      out_mode = OUT_FEAT;
      out_count = 0;
    end else if (cur_cmd == 8'h90 && addr.size() == 1) begin
      out_mode  = OUT_ID;
      out_count = 0;
    end else if (cur_cmd == 8'hEF && addr.size() == 1) begin
      feat_addr = a;
    end
  endfunction

  // Statistics of a reset (FFh): a program's data-in it clears before its confirm, and a
  // program or erase it ends in the array (also while suspended).
  function void note_reset();
    bit any;
    any = 0;
    for (int p = 0; p < 2; p++) begin
      if (prog_open[p]) begin
        din_reset_rows[prog_row[p]] = 1;
        any = 1;
      end
    end
    // Planes queued by 11h whose data waits for the last plane's confirm.
    foreach (queued_rows[i]) begin
      if (prog_data.exists(queued_rows[i])) begin
        din_reset_rows[queued_rows[i]] = 1;
        any = 1;
      end
    end
    if (any) n_din_reset++;
    if (arr_op == ARR_PROG || arr_op == ARR_ERASE || suspended || cprog_pending) n_reset_abort++;
  endfunction

  // Address of a program or change-write-column, taken at its first data byte or confirm.
  function void take_prog_addr();
    addr_taken = 1;
    if (cur_cmd == 8'h80) begin
      if (!addr_count_ok(5, "program")) return;
      if (!row_ok(addr_row(2))) return;
      prog_plane = row_plane(addr_row(2));
      addr_plane = prog_plane;
      prog_row[prog_plane] = addr_row(2);
      prog_open[prog_plane] = 1;
      foreach (preg[prog_plane][i]) preg[prog_plane][i] = 8'hFF;
      col = addr_col();
    end else if (cur_cmd == 8'h85) begin
      if (addr.size() == 5) begin
        prog_plane = row_plane(addr_row(2));
        addr_plane = prog_plane;
        if (!prog_open[prog_plane] || prog_row[prog_plane] != addr_row(2))
          idn_dv_log::error($sformatf("%s: change write column to a row not opened", name()));
      end else if (addr.size() != 2) begin
        idn_dv_log::error($sformatf(
                          "%s: change write column with %0d address cycles", name(), addr.size()));
      end
      col = addr_col();
    end
  endfunction

  function void data_in(byte unsigned d);
    n_bus++;
    if (cmd_refused) return;  // data in of a refused command
    if (!rdy_q) begin
      idn_dv_log::error($sformatf("%s: data in while busy", name()));
      return;
    end
    if (cur_cmd == 8'h80 || cur_cmd == 8'h85) begin
      if (!addr_taken) take_prog_addr();
      if (col >= PAGE_BYTES) begin
        idn_dv_log::error($sformatf("%s: program data past the page (column %0d)", name(), col));
        return;
      end
      preg[prog_plane][col] = d;
      col++;
    end else if (cur_cmd == 8'hEF && addr.size() == 1) begin
      feat_params.push_back(d);
      if (feat_params.size() == 4) begin
        feat_rec_t r;
        r.addr = feat_addr;
        r.value = {feat_params[3], feat_params[2], feat_params[1], feat_params[0]};
        r.at = now;
        feat_log.push_back(r);
        features[feat_addr] = r.value;
        io_until = now + t_feat;
        rdy_q = 0;
        feat_last_param = 1;
        retry_hang_at_feature(r.value);
      end else if (feat_params.size() > 4) begin
        idn_dv_log::error($sformatf("%s: more than four feature parameters", name()));
      end
    end else begin
      idn_dv_log::error($sformatf("%s: data in after command %h", name(), cur_cmd));
    end
  endfunction

  function bit is_status_mode();
    return out_mode == OUT_STATUS || out_mode == OUT_STATUS_ENH;
  endfunction

  // One read strobe. Returns 0 when the die drives no byte (a silent die, or one that
  // stopped in its data-out); v is then undefined.
  function bit drive_out(output byte unsigned v);
    bit status_read;
    n_bus++;
    v = 8'h00;
    if (enh_addr_open) begin
      rule_error($sformatf("78h read with %0d of its 3 address cycles", enh_addr.size()));
      enh_addr_open = 0;
      return 0;
    end
    if (cur_cmd == 8'h00 && addr.size() == 0 && is_status_mode()) out_mode = OUT_DATA;
    status_read = is_status_mode();
    if (status_read && silent_status_next) begin
      silent_status_next = 0;
      silent = 1;
      n_silenced++;
    end
    if (out_mode == OUT_DATA && !status_read && stop_dout_after >= 0) begin
      if (dout_phase_bytes >= stop_dout_after) begin
        stop_dout_after = -1;
        silent = 1;
        n_silenced++;
      end
    end
    if (silent) return 0;
    if (out_mode == OUT_DATA) dout_phase_bytes++;
    v = data_out();
    return 1;
  endfunction

  function byte unsigned data_out();
    byte unsigned v;
    if (!rdy_q && !is_status_mode()) begin
      idn_dv_log::error($sformatf("%s: read strobe while busy", name()));
      return 8'h00;
    end
    case (out_mode)
      OUT_STATUS: v = status();
      OUT_STATUS_ENH: v = status_enh(enh_plane);
      OUT_DATA: begin
        if (col >= PAGE_BYTES) begin
          idn_dv_log::error($sformatf("%s: data read past the page (column %0d)", name(), col));
          v = 8'hFF;
        end else begin
          v = creg[plane_sel][col];
        end
        col++;
      end
      OUT_ID: begin
        byte unsigned id[4] = '{8'h49, 8'h44, 8'h4E, 8'h46};
        v = id[out_count%4];
        out_count++;
      end
      OUT_FEAT: begin
        logic [31:0] f;
        f = features.exists(feat_addr) ? features[feat_addr] : 32'h0;
        v = f[8*(out_count%4)+:8];
        out_count++;
      end
      default: begin
        idn_dv_log::error($sformatf("%s: read strobe with no output selected", name()));
        v = 8'h00;
      end
    endcase
    return v;
  endfunction

  function bit is_data_mode();
    return out_mode == OUT_DATA || (cur_cmd == 8'h00 && addr.size() == 0);
  endfunction

  // Arm the fault so that it hits the next data-out phase from its first byte count.
  function void arm_stop_dout(int unsigned after_bytes);
    stop_dout_after  = after_bytes;
    dout_phase_bytes = 0;
  endfunction

  function void hard_reset();
    arr_op = ARR_NONE;
    cmd_refused = 0;
    prog_chain_open = 0;
    stuck = 0;
    silent = 0;
    suspended = 0;
    cache_pending = 0;
    cprog_pending = 0;
    arr_cache_prog = 0;
    enh_addr_open = 0;
    lun_reset_open = 0;
    io_wait_array = 0;
    io_until = 0;
    rdy_q = 1;
    queued_rows.delete();
    prog_data.delete();
    prog_open = '{0, 0};
    out_mode  = OUT_NONE;
    cur_cmd   = 8'h00;
    addr.delete();
  endfunction
endclass
