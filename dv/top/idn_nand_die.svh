// idn_nand_die: behavioural model of one NAND die behind the PHY model. Sparse page array
// (a page is page_sectors * slot_bytes bytes, erased bytes read 0xFF), page and cache
// registers per plane, busy timers for tR, tPROG, tBERS, reset, cache transfer, dummy
// busy, feature busy and suspend, R/B, and the ONFI status register (RDY bit 6, ARDY bit 5,
// FAIL bit 0). Commands: page read 00h-30h, two-plane read 00h-32h / 00h-30h, cache read
// 31h / 3Fh, change read column 05h-E0h and 06h-E0h, program 80h-10h, two-plane 80h-11h /
// 80h-10h, cache program 15h, change write column 85h, erase 60h-D0h and 60h-D1h-60h-D0h,
// reset FFh, read ID 90h, status 70h, set and get features EFh/EEh (every feature write is
// logged), suspend and resume with opcodes the test chooses. Faults: bit flips per page
// applied to the stored bytes as the array reads them (optionally on the first read only),
// program and erase status failures, and a stuck-busy die that stays busy until reset.
// A command other than status, reset or suspend while the die is busy is an error.
class idn_nand_die;
  typedef struct {
    int unsigned col;
    int unsigned bitn;
    bit          first_only;
  } flip_t;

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
    OUT_ID,
    OUT_FEAT
  } out_mode_e;

  int unsigned gid;
  byte unsigned pages[int unsigned][];
  flip_t flips[int unsigned][$];
  bit prog_fail_rows[int unsigned];
  bit erase_fail_blocks[int unsigned];
  bit stuck_next;

  // Timings in core cycles.
  int unsigned t_r = 300;
  int unsigned t_prog = 800;
  int unsigned t_bers = 1500;
  int unsigned t_rst = 40;
  int unsigned t_cbsy = 20;
  int unsigned t_dbsy = 8;
  int unsigned t_feat = 12;
  int unsigned t_susp = 30;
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
  int unsigned arr_rows[$];
  int unsigned cache_pending_rows[$];
  bit cache_pending;
  bit cache_pending_last;
  byte unsigned prog_data[int unsigned][];

  // Suspend.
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

  // Statistics for coverage and checks.
  int unsigned n_read, n_read_2plane, n_cache_seq, n_cache_end, n_prog, n_prog_2plane, n_prog_cache;
  int unsigned n_erase, n_erase_2plane, n_reset, n_suspend, n_resume, n_chg_rcol, n_chg_wcol;
  int unsigned n_flips_applied, n_prog_fail, n_erase_fail, n_status_polls, n_get_feat;

  function new(int unsigned gid_i);
    gid   = gid_i;
    rdy_q = 1;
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
    sr[SR_ARDY] = rdy_q && (arr_op == ARR_NONE);
    sr[SR_FAIL] = fail_bit;
    sr[SR_FAILC] = failc_bit;
    sr[SR_WP_N] = 1'b1;
    return sr;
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

  function void add_flip(int unsigned row, int unsigned column, int unsigned bitn, bit first_only);
    flip_t f;
    f.col = column;
    f.bitn = bitn;
    f.first_only = first_only;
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
        if (!flips[row][i].first_only) keep.push_back(flips[row][i]);
      end
      flips[row] = keep;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Busy timers, advanced once per core cycle.
  // ---------------------------------------------------------------------------------------
  function void start_array(arr_op_e op, int unsigned duration, const ref int unsigned rows[$]);
    if (arr_op != ARR_NONE && op != ARR_RESET) begin
      idn_dv_log::error(
          $sformatf(
          "%s: array operation %s while the array is busy with %s", name(), op.name(), arr_op.name()
          ));
    end
    arr_op = op;
    arr_until = now + duration;
    arr_rows = rows;
    if (stuck_next && op != ARR_RESET) begin
      stuck = 1;
      stuck_next = 0;
    end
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
        any_fail = 0;
        foreach (arr_rows[i]) begin
          int unsigned r;
          r = arr_rows[i];
          if (prog_fail_rows.exists(r)) begin
            any_fail = 1;
            prog_fail_rows.delete(r);
            n_prog_fail++;
          end else begin
            pages[r] = prog_data[r];
          end
          prog_data.delete(r);
        end
        failc_bit = fail_bit;
        fail_bit  = any_fail;
      end
      ARR_ERASE: begin
        bit any_fail;
        any_fail = 0;
        foreach (arr_rows[i]) begin
          int unsigned blk;
          blk = row_block(arr_rows[i]);
          if (erase_fail_blocks.exists(blk)) begin
            any_fail = 1;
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
        failc_bit = fail_bit;
        fail_bit  = any_fail;
      end
      default: ;
    endcase
    arr_op = ARR_NONE;
    arr_rows.delete();
  endfunction

  // Cache transfer: page register to cache register for the rows last read.
  function void cache_transfer();
    foreach (preg_rows[i]) begin
      int unsigned p;
      p = row_plane(preg_rows[i]);
      creg[p] = preg[p];
      plane_sel = p;
    end
    col = 0;
    out_mode = OUT_DATA;
  endfunction

  function void start_cache(int unsigned next_rows[$], bit last);
    cache_transfer();
    preg_valid = 0;
    io_until   = now + t_cbsy;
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
        foreach (preg_rows[i]) creg[row_plane(preg_rows[i])] = preg[row_plane(preg_rows[i])];
      end
      if (cache_pending) begin
        cache_pending = 0;
        start_cache(cache_pending_rows, cache_pending_last);
      end
      io_wait_array = 0;
    end
    rdy_q = !io_wait_array && !cache_pending && now >= io_until;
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

  function int unsigned addr_col();
    return addr[0] | (int'(addr[1]) << 8);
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
    if (c == 8'h70 || c == 8'hFF) return 1;
    if (suspend_defined && c == suspend_opc) return 1;
    return 0;
  endfunction

  function void cmd(byte unsigned c);
    if (!rdy_q && !allowed_while_busy(c)) begin
      idn_dv_log::error($sformatf("%s: command %h while busy", name(), c));
      return;
    end
    if (c != 8'h70) feat_last_param = 0;
    case (c)
      8'hFF: begin
        int unsigned none[$];
        n_reset++;
        stuck = 0;
        suspended = 0;
        cache_pending = 0;
        queued_rows.delete();
        prog_data.delete();
        prog_open = '{0, 0};
        fail_bit = 0;
        failc_bit = 0;
        out_mode = OUT_NONE;
        arr_op = ARR_NONE;
        start_array(ARR_RESET, t_rst, none);
        io_wait_array = 1;
        rdy_q = 0;
      end
      8'h70: begin
        out_mode = OUT_STATUS;
        n_status_polls++;
        return;  // status does not disturb a command sequence in progress
      end
      8'h00, 8'h05, 8'h06, 8'h60, 8'h90, 8'hEF, 8'hEE: ;
      8'h30, 8'h32: begin
        int unsigned rows[$];
        if (!addr_count_ok(5, "page read")) return;
        if (!row_ok(addr_row(2))) return;
        col  = addr_col();
        rows = queued_rows;
        rows.push_back(addr_row(2));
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
            rows = queued_rows;
            rows.push_back(addr_row(2));
            queued_rows.delete();
          end else if (addr.size() == 0) begin
            foreach (preg_rows[i]) rows.push_back(preg_rows[i] + 1);
            if (arr_op == ARR_READ) begin
              rows.delete();
              foreach (arr_rows[i]) rows.push_back(arr_rows[i] + 1);
            end
          end else begin
            idn_dv_log::error($sformatf(
                              "%s: cache read with %0d address cycles", name(), addr.size()));
            return;
          end
          check_planes(rows);
          n_cache_seq++;
        end else begin
          n_cache_end++;
        end
        if (!preg_valid && arr_op != ARR_READ) begin
          idn_dv_log::error($sformatf("%s: cache read %h without a page read before", name(), c));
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
        end else if (cur_cmd == 8'h06) begin
          if (!addr_count_ok(5, "change read column enhanced")) return;
          col = addr_col();
          plane_sel = row_plane(addr_row(2));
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
      end
      8'h10, 8'h11, 8'h15: begin
        int unsigned rows[$];
        if (!addr_taken) take_prog_addr();
        if (!prog_open[prog_plane]) begin
          idn_dv_log::error($sformatf("%s: program confirm %h without 80h", name(), c));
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
          n_prog++;
          queued_rows.delete();
          start_array(ARR_PROG, t_prog, rows);
          io_wait_array = 1;
          rdy_q = 0;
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
          if ((arr_op == ARR_PROG || arr_op == ARR_ERASE) && !suspended) begin
            n_suspend++;
            suspended = 1;
            susp_op = arr_op;
            susp_rows = arr_rows;
            susp_remaining = (arr_until > now) ? arr_until - now : 0;
            arr_op = ARR_NONE;
            arr_rows.delete();
            io_wait_array = 0;
            io_until = now + t_susp;
            rdy_q = 0;
          end else begin
            idn_dv_log::error($sformatf("%s: suspend with no program or erase in progress", name()
                              ));
          end
        end else if (suspend_defined && c == resume_opc) begin
          if (!suspended) begin
            idn_dv_log::error($sformatf("%s: resume while not suspended", name()));
          end else begin
            n_resume++;
            suspended = 0;
            start_array(susp_op, susp_remaining, susp_rows);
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

  // Address of a program or change-write-column, taken at its first data byte or confirm.
  function void take_prog_addr();
    addr_taken = 1;
    if (cur_cmd == 8'h80) begin
      if (!addr_count_ok(5, "program")) return;
      if (!row_ok(addr_row(2))) return;
      prog_plane = row_plane(addr_row(2));
      prog_row[prog_plane] = addr_row(2);
      prog_open[prog_plane] = 1;
      foreach (preg[prog_plane][i]) preg[prog_plane][i] = 8'hFF;
      col = addr_col();
    end else if (cur_cmd == 8'h85) begin
      if (addr.size() == 5) begin
        prog_plane = row_plane(addr_row(2));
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
      end else if (feat_params.size() > 4) begin
        idn_dv_log::error($sformatf("%s: more than four feature parameters", name()));
      end
    end else begin
      idn_dv_log::error($sformatf("%s: data in after command %h", name(), cur_cmd));
    end
  endfunction

  function byte unsigned data_out();
    byte unsigned v;
    if (!rdy_q && out_mode != OUT_STATUS) begin
      idn_dv_log::error($sformatf("%s: read strobe while busy", name()));
      return 8'h00;
    end
    if (cur_cmd == 8'h00 && addr.size() == 0 && out_mode == OUT_STATUS) out_mode = OUT_DATA;
    case (out_mode)
      OUT_STATUS: v = status();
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

  function void hard_reset();
    arr_op = ARR_NONE;
    stuck = 0;
    suspended = 0;
    cache_pending = 0;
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
