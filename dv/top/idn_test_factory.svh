// idn_test_factory: maps a test name (+TEST=<name>) to its class.
`include "idn_test_mut_dout_split.svh"
`include "idn_test_mut_desc_beat_error.svh"
`include "idn_test_mut_ring_page_cross.svh"
`include "idn_test_cov_miscorrect.svh"
`include "idn_test_order_same_block.svh"
`include "idn_test_order_chain_collide.svh"
`include "idn_test_order_insert_event.svh"
`include "idn_test_abort_before_fetch.svh"
`include "idn_test_cpl_wr_deadlock.svh"
`include "idn_test_cpl_whole.svh"
`include "idn_test_xor_fields_refused.svh"
`include "idn_test_die_timeout_local.svh"
`include "idn_test_die_offline.svh"
`include "idn_test_flush_decode_phases.svh"
`include "idn_test_flush_results.svh"
`include "idn_test_read_merge.svh"
`include "idn_test_cache_late.svh"
`include "idn_test_slverr_after_retry.svh"
`include "idn_test_block_walk.svh"
`include "idn_test_random_full.svh"
`include "idn_test_faults_load.svh"
`include "idn_test_faults_bus.svh"
`include "idn_test_recov_base.svh"
`include "idn_test_late_abort.svh"
`include "idn_test_ctrl_ecc.svh"
`include "idn_test_axi_timeout.svh"
`include "idn_test_axi_stall.svh"
`include "idn_test_rb_fault.svh"
`include "idn_test_cache_wait.svh"
`include "idn_test_cache_read_plane_switch.svh"
`include "idn_test_ctrl_ecc_copies.svh"
`include "idn_test_reissue.svh"
`include "idn_test_reset_lun.svh"
`include "idn_test_retry_default_after_reset.svh"
`include "idn_test_suspend_latency.svh"
`include "idn_test_fig_axi_writes.svh"
`include "idn_test_driver.svh"
`include "idn_test_suspend_near_timeout.svh"
`include "idn_test_ctrl_fatal.svh"
`include "idn_test_ring_regulators.svh"
`include "idn_test_programmed_ff.svh"
`include "idn_test_stat_corr.svh"
`include "idn_test_credit_late_flush.svh"
`include "idn_test_credit_lost_flush.svh"
`include "idn_test_credit_at_timeout.svh"
`include "idn_test_t_clr_ar.svh"
`include "idn_test_abort_retry_count.svh"
`include "idn_test_retry_cut_reset.svh"
`include "idn_test_opc_base.svh"
`include "idn_test_opc_rcol_enh_off.svh"
`include "idn_test_opc_two_plane_off.svh"
`include "idn_test_retry_hang_base.svh"
`include "idn_test_retry_feat_hang.svh"
`include "idn_test_retry_read_hang.svh"
class idn_test_factory;
  static function idn_test_base create(string name, idn_env env);
    idn_test_ref_selftest       t_ref;
    idn_test_smoke              t_smoke;
    idn_test_prog_read_errors   t_pre;
    idn_test_mixed_t            t_mixed;
    idn_test_erase              t_erase;
    idn_test_raw                t_raw;
    idn_test_bad_desc           t_bad;
    idn_test_doorbell_err       t_db;
    idn_test_axi_error          t_axi;
    idn_test_retry              t_retry;
    idn_test_retry_slverr       t_rsl;
    idn_test_status_fail        t_sf;
    idn_test_suspend            t_susp;
    idn_test_abort              t_abort;
    idn_test_reset_traffic      t_rst;
    idn_test_random             t_rand;
    idn_test_fig_read_2plane    t_f1;
    idn_test_fig_random_4k      t_f2;
    idn_test_fig_program_2plane t_f3;
    idn_test_fig_decode_latency t_f4;
    idn_test_irq_coal           t_irq;
    idn_test_axi_meta_error     t_meta;
    idn_test_cache_read         t_cache_read;
    idn_test_cache_program      t_cache_program;
    idn_test_plane_status       t_plane_status;
    idn_test_suspend_race       t_suspend_race;
    idn_test_suspend_aging      t_suspend_aging;
    idn_test_suspend_timeout    t_suspend_timeout;
    idn_test_faults_bus         t_faults_all;  // every kind (idn_test_faults and its subclasses)
    idn_test_rx_timing          t_rx_timing;
    idn_test_fig_wrr            t_fig_wrr;
    idn_test_regs               t_regs;
    idn_test_die_selftest       t_die_selftest;
    idn_test_hol                t_hol;
    idn_test_meta               t_meta_host;
    idn_test_prog_buf_ecc       t_prog_buf_ecc;
    case (name)
      "ref_selftest": begin
        t_ref = new(env);
        return t_ref;
      end
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "prog_read_errors": begin
        t_pre = new(env);
        return t_pre;
      end
      "mixed_t": begin
        t_mixed = new(env);
        return t_mixed;
      end
      "erase": begin
        t_erase = new(env);
        return t_erase;
      end
      "raw": begin
        t_raw = new(env);
        return t_raw;
      end
      "bad_desc": begin
        t_bad = new(env);
        return t_bad;
      end
      "doorbell_err": begin
        t_db = new(env);
        return t_db;
      end
      "axi_error": begin
        t_axi = new(env);
        return t_axi;
      end
      "retry": begin
        t_retry = new(env);
        return t_retry;
      end
      "retry_slverr": begin
        t_rsl = new(env);
        return t_rsl;
      end
      "status_fail": begin
        t_sf = new(env);
        return t_sf;
      end
      "suspend": begin
        t_susp = new(env);
        return t_susp;
      end
      "abort": begin
        t_abort = new(env);
        return t_abort;
      end
      "reset_traffic": begin
        t_rst = new(env);
        return t_rst;
      end
      "random": begin
        t_rand = new(env);
        return t_rand;
      end
      "fig_read_2plane": begin
        t_f1 = new(env);
        return t_f1;
      end
      "fig_random_4k": begin
        t_f2 = new(env);
        return t_f2;
      end
      "fig_program_2plane": begin
        t_f3 = new(env);
        return t_f3;
      end
      "fig_decode_latency": begin
        t_f4 = new(env);
        return t_f4;
      end
      "irq_coal": begin
        t_irq = new(env);
        return t_irq;
      end
      "axi_meta_error": begin
        t_meta = new(env);
        return t_meta;
      end
      "cache_read": begin
        t_cache_read = new(env);
        return t_cache_read;
      end
      "cache_program": begin
        t_cache_program = new(env);
        return t_cache_program;
      end
      "plane_status": begin
        t_plane_status = new(env);
        return t_plane_status;
      end
      "suspend_race": begin
        t_suspend_race = new(env);
        return t_suspend_race;
      end
      "suspend_aging": begin
        t_suspend_aging = new(env);
        return t_suspend_aging;
      end
      "suspend_timeout": begin
        t_suspend_timeout = new(env);
        return t_suspend_timeout;
      end
      "hol": begin
        t_hol = new(env);
        return t_hol;
      end
      "faults": begin
        t_faults_all = new(env);
        return t_faults_all;
      end
      "rx_timing": begin
        t_rx_timing = new(env);
        return t_rx_timing;
      end
      "fig_wrr": begin
        t_fig_wrr = new(env);
        return t_fig_wrr;
      end
      "regs": begin
        t_regs = new(env);
        return t_regs;
      end
      "die_selftest": begin
        t_die_selftest = new(env);
        return t_die_selftest;
      end
      "meta": begin
        t_meta_host = new(env);
        return t_meta_host;
      end
      "prog_buf_ecc": begin
        t_prog_buf_ecc = new(env);
        return t_prog_buf_ecc;
      end
      "mut_dout_split": return idn_test_mut_dout_split::make(env);
      "mut_desc_beat_error": return idn_test_mut_desc_beat_error::make(env);
      "mut_ring_page_cross": return idn_test_mut_ring_page_cross::make(env);
      "cov_miscorrect": return idn_test_cov_miscorrect::make(env);
      "order_same_block": return idn_test_order_same_block::make(env);
      "order_chain_collide": return idn_test_order_chain_collide::make(env);
      "order_insert_event": return idn_test_order_insert_event::make(env);
      "axi_stall": return idn_test_axi_stall::make(env);
      "rb_fault": return idn_test_rb_fault::make(env);
      "flush_results": return idn_test_flush_results::make(env);
      "cache_wait": return idn_test_cache_wait::make(env);
      "ctrl_ecc_copies": return idn_test_ctrl_ecc_copies::make(env);
      "abort_before_fetch": return idn_test_abort_before_fetch::make(env);
      "cpl_wr_deadlock": return idn_test_cpl_wr_deadlock::make(env);
      "cpl_whole": return idn_test_cpl_whole::make(env);
      "xor_fields_refused": return idn_test_xor_fields_refused::make(env);
      "die_timeout_local": return idn_test_die_timeout_local::make(env);
      "die_offline": return idn_test_die_offline::make(env);
      "flush_decode_phases": return idn_test_flush_decode_phases::make(env);
      "read_merge": return idn_test_read_merge::make(env);
      "cache_late": return idn_test_cache_late::make(env);
      "cache_read_plane_switch": return idn_test_cache_read_plane_switch::make(env);
      "slverr_after_retry": return idn_test_slverr_after_retry::make(env);
      "block_walk": return idn_test_block_walk::make(env);
      "random_full": return idn_test_random_full::make(env);
      "late_abort": return idn_test_late_abort::make(env);
      "ctrl_ecc": return idn_test_ctrl_ecc::make(env);
      "axi_timeout": return idn_test_axi_timeout::make(env);
      "reissue": return idn_test_reissue::make(env);
      "reset_lun": return idn_test_reset_lun::make(env);
      "retry_default_after_reset": return idn_test_retry_default_after_reset::make(env);
      "suspend_latency": return idn_test_suspend_latency::make(env);
      "fig_axi_writes": return idn_test_fig_axi_writes::make(env);
      "driver": return idn_test_driver::make(env);
      "suspend_near_timeout": return idn_test_suspend_near_timeout::make(env);
      "ctrl_fatal": return idn_test_ctrl_fatal::make(env);
      "ring_regulators": return idn_test_ring_regulators::make(env);
      "programmed_ff": return idn_test_programmed_ff::make(env);
      "stat_corr": return idn_test_stat_corr::make(env);
      "credit_late_flush": return idn_test_credit_late_flush::make(env);
      "credit_lost_flush": return idn_test_credit_lost_flush::make(env);
      "credit_at_timeout": return idn_test_credit_at_timeout::make(env);
      "t_clr_ar": return idn_test_t_clr_ar::make(env);
      "abort_retry_count": return idn_test_abort_retry_count::make(env);
      "retry_cut_reset": return idn_test_retry_cut_reset::make(env);
      "opc_rcol_enh_off": return idn_test_opc_rcol_enh_off::make(env);
      "opc_two_plane_off": return idn_test_opc_two_plane_off::make(env);
      "retry_feat_hang": return idn_test_retry_feat_hang::make(env);
      "retry_read_hang": return idn_test_retry_read_hang::make(env);
      default: begin
        // faults_<kind>: the fault campaign on one kind, in a simulation of its own.
        if (name.len() > 7 && name.substr(0, 6) == "faults_") begin
          t_faults_all = new(env);
          t_faults_all.only_kind = name.substr(7, name.len() - 1);
          return t_faults_all;
        end
        return null;
      end
    endcase
  endfunction
endclass
