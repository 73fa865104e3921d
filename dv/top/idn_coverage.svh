// idn_coverage: the test plan's functional cover points (doc/test_plan.rst). Sampled by
// the scoreboard per completion and per read sector, by the environment in the cycle a
// PHY model decodes a command cycle on its bus and in the cycle a bound RTL probe counts
// an event (idn_dv_cov_probe), and by the tests at the events they cause (abort, reset,
// AXI error). Reported with get_inst_coverage().
class idn_coverage;
  byte unsigned cv_status;
  int unsigned  cv_op;
  bit           cv_raw;
  int unsigned  cv_retries;
  int unsigned  cv_err_rel;
  int unsigned  cv_t;
  int unsigned  cv_cmd;
  int unsigned  cv_event;

  // Events that are not a completion field.
  localparam int unsigned EV_SUSPEND = 0;
  localparam int unsigned EV_TIMEOUT = 1;
  localparam int unsigned EV_ABORT = 2;
  localparam int unsigned EV_AXI_ERROR = 3;
  localparam int unsigned EV_DOORBELL_ERR = 4;
  localparam int unsigned EV_RETRY_FEAT = 5;
  localparam int unsigned EV_RESET_TRAFFIC = 6;
  localparam int unsigned EV_CPL_WRAP = 7;
  localparam int unsigned EV_IRQ_CPL = 8;
  localparam int unsigned EV_IRQ_ERR = 9;
  localparam int unsigned EV_BUF_FLIP_1 = 10;  // one bit of a buffer word flipped
  localparam int unsigned EV_BUF_FLIP_2 = 11;  // two bits of a buffer word flipped
  localparam int unsigned EV_ABORT_BURST = 12;  // more aborts at once than the abort queue
  // Events the RTL shows, counted by the bound probes (idn_dv_cov_probe) and sampled in
  // the cycle they happen: EV_PROBE + idn_dv_cfg_pkg::COV_*.
  localparam int unsigned EV_PROBE = 13;
  localparam int unsigned EV_T_CHANGE_BUSY = EV_PROBE + idn_dv_cfg_pkg::COV_T_CHANGE_BUSY;
  localparam int unsigned EV_SUSP_TIMEOUT = EV_PROBE + idn_dv_cfg_pkg::COV_SUSP_TIMEOUT;
  localparam int unsigned EV_AXI_ERR_RETRY = EV_PROBE + idn_dv_cfg_pkg::COV_AXI_ERR_RETRY;
  localparam int unsigned EV_ABORT_DOUT = EV_PROBE + idn_dv_cfg_pkg::COV_ABORT_DOUT;
  // A random cache read step (00h-address-31h) of one plane whose row lies in the other
  // plane than the prior op's page, counted by a die model (n_cache_plane_switch).
  localparam int unsigned EV_CACHE_PLANE_SWITCH = EV_PROBE + idn_dv_cfg_pkg::COV_EVENTS;
  // A channel reset after a transmit-credit time-out whose flush got every owed credit back
  // within its wait, and one whose flush resynchronized the credits (ERR_FLUSH), sampled by
  // the credit tests.
  localparam int unsigned EV_CREDIT_BACK_FLUSH = EV_CACHE_PLANE_SWITCH + 1;
  localparam int unsigned EV_CREDIT_RESYNC_FLUSH = EV_CREDIT_BACK_FLUSH + 1;
  // Bench events past those: a read strobe checked against t_clr where t_clr
  // exceeds t_whr - t_calh, a read status enhanced byte checked against t_ar (both seen by
  // the PHY models), and an abort of a read after its first attempt's array read that the
  // die then read no retry for, or read one retry for (seen by the tests).
  localparam int unsigned EV_BENCH = EV_CREDIT_RESYNC_FLUSH + 1;
  localparam int unsigned EV_CLR_BEYOND_WHR = EV_BENCH + 0;
  localparam int unsigned EV_AR_STATUS_ENH = EV_BENCH + 1;
  localparam int unsigned EV_ABORT_RETRY_DROPPED = EV_BENCH + 2;
  localparam int unsigned EV_ABORT_RETRY_READ = EV_BENCH + 3;
  // A Change Read Column (05h-E0h) a die model took while the opcode table's
  // OPC_CHG_RCOL_ENH entry is not valid (n_chg_rcol_enh_off).
  localparam int unsigned EV_RCOL_ENH_OFF = EV_BENCH + 4;

  covergroup cg_cpl;
    cp_status: coverpoint cv_status {
      bins success = {ST_SUCCESS};
      bins uncorrectable = {ST_UNCORRECTABLE};
      bins erased = {ST_ERASED};
      bins crc_error = {ST_CRC_ERROR};
      bins program_fail = {ST_PROGRAM_FAIL};
      bins erase_fail = {ST_ERASE_FAIL};
      bins timeout = {ST_TIMEOUT};
      bins axi_error = {ST_AXI_ERROR};
      bins aborted = {ST_ABORTED};
      bins bad_opcode = {ST_BAD_OPCODE};
      bins bad_address = {ST_BAD_ADDRESS};
      bins bad_t = {ST_BAD_T};
      bins bad_mask = {ST_BAD_MASK};
      bins bad_sgl = {ST_BAD_SGL};
      bins tag_busy = {ST_TAG_BUSY};
      bins buf_ecc = {ST_BUF_ECC};
    }
    cp_op: coverpoint cv_op {
      bins read = {DESC_OP_READ};
      bins prog = {DESC_OP_PROGRAM};
      bins erase = {DESC_OP_ERASE};
      bins reset = {DESC_OP_RESET};
    }
    cp_raw: coverpoint cv_raw;
    cp_retries: coverpoint cv_retries {bins none = {0}; bins one = {1}; bins several = {[2 : 15]};}
  endgroup

  covergroup cg_sector;
    cp_err: coverpoint cv_err_rel {
      bins clean = {0};
      bins below_t = {1};
      bins at_t = {2};
      bins t_plus_1 = {3};
      bins above_t_plus_1 = {4};
    }
    cp_t: coverpoint cv_t {
      bins t_min = {T_MIN}; bins t_mid = {[T_MIN + 1 : T_MAX - 1]}; bins t_max = {T_MAX};
    }
    x_err_t: cross cp_err, cp_t;
  endgroup

  covergroup cg_nand;
    cp_cmd: coverpoint cv_cmd {
      bins page_read = {8'h30};
      bins two_plane_read = {8'h32};
      bins cache_read = {8'h31};
      bins cache_read_end = {8'h3F};
      bins change_read_column = {8'h05};
      bins change_read_column_enh = {8'h06};
      bins page_program = {8'h10};
      bins two_plane_program = {8'h11};
      bins change_write_column = {8'h85};
      bins cache_program = {8'h15};
      bins erase = {8'hD0};
      bins two_plane_erase = {8'hD1};
      bins reset = {8'hFF};
      bins status = {8'h70};
      bins status_enhanced = {8'h78};
      bins set_features = {8'hEF};
    }
  endgroup

  covergroup cg_event;
    cp_event: coverpoint cv_event {
      bins suspend = {EV_SUSPEND};
      bins timeout = {EV_TIMEOUT};
      bins abort = {EV_ABORT};
      bins axi_error = {EV_AXI_ERROR};
      bins doorbell_error = {EV_DOORBELL_ERR};
      bins retry_feature = {EV_RETRY_FEAT};
      bins reset_under_traffic = {EV_RESET_TRAFFIC};
      bins cpl_ring_wrap = {EV_CPL_WRAP};
      bins irq_cpl = {EV_IRQ_CPL};
      bins irq_err = {EV_IRQ_ERR};
      bins buf_flip_single = {EV_BUF_FLIP_1};
      bins buf_flip_double = {EV_BUF_FLIP_2};
      bins abort_burst = {EV_ABORT_BURST};
      bins t_change_solver_busy = {EV_T_CHANGE_BUSY};
      bins suspend_near_timeout = {EV_SUSP_TIMEOUT};
      bins axi_error_in_retry = {EV_AXI_ERR_RETRY};
      bins abort_in_data_out = {EV_ABORT_DOUT};
      bins cache_plane_switch = {EV_CACHE_PLANE_SWITCH};
      bins credits_back_in_flush = {EV_CREDIT_BACK_FLUSH};
      bins credits_resync_in_flush = {EV_CREDIT_RESYNC_FLUSH};
      bins clr_beyond_whr = {EV_CLR_BEYOND_WHR};
      bins ar_status_enhanced = {EV_AR_STATUS_ENH};
      bins abort_retry_dropped = {EV_ABORT_RETRY_DROPPED};
      bins abort_retry_read = {EV_ABORT_RETRY_READ};
      bins chg_rcol_enh_off = {EV_RCOL_ENH_OFF};
    }
  endgroup

  function new();
    cg_cpl = new();
    cg_sector = new();
    cg_nand = new();
    cg_event = new();
  endfunction

  function void sample_cpl(idn_cmd c);
    cv_status = c.cpl.status;
    cv_op = c.opcode;
    cv_raw = c.raw;
    cv_retries = c.cpl.retries;
    cg_cpl.sample();
    if (c.opcode == DESC_OP_READ && !c.raw && c.cpl.status != ST_BAD_T) begin
      for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
        int unsigned e;
        if (!c.mask[s]) continue;
        e = c.err_count[s];
        cv_err_rel = (e == 0) ? 0 : (e < c.t) ? 1 : (e == c.t) ? 2 : (e == c.t + 1) ? 3 : 4;
        cv_t = c.t;
        cg_sector.sample();
      end
    end
  endfunction

  function void sample_cmd(byte unsigned c);
    cv_cmd = c;
    cg_nand.sample();
  endfunction

  function void sample_event(int unsigned ev);
    cv_event = ev;
    cg_event.sample();
  endfunction

  function void report();
    $display("coverage: cg_cpl %0.1f%%", cg_cpl.get_inst_coverage());
    $display("coverage: cg_sector %0.1f%%", cg_sector.get_inst_coverage());
    $display("coverage: cg_nand %0.1f%%", cg_nand.get_inst_coverage());
    $display("coverage: cg_event %0.1f%%", cg_event.get_inst_coverage());
  endfunction
endclass
