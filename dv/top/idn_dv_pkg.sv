// idn_dv_pkg: the class-based top-level environment of Idaho-NFC: reference pieces (CRC,
// scrambler, BCH), models (host memory, AXI slave, NAND die, PHY), drivers (APB,
// firmware), reference model, scoreboard, coverage, environment and the tests. One class
// per file; this package only includes them in dependency order.
package idn_dv_pkg;
  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;
  import idn_dv_cfg_pkg::*;

  `include "idn_dv_log.svh"
  `include "idn_crc32_ref.svh"
  `include "idn_scrambler_ref.svh"
  `include "idn_bch_ref.svh"
  `include "idn_host_mem.svh"
  `include "idn_nand_timing.svh"
  `include "idn_cmd.svh"
  `include "idn_coverage.svh"
  `include "idn_axi_slave.svh"
  `include "idn_apb_driver.svh"
  `include "idn_nand_die.svh"
  `include "idn_phy_model.svh"
  `include "idn_ref_model.svh"
  `include "idn_scoreboard.svh"
  `include "idn_fw_driver.svh"
  `include "idn_env.svh"
  `include "idn_test_base.svh"
  `include "idn_test_ref_selftest.svh"
  `include "idn_test_smoke.svh"
  `include "idn_test_prog_read_errors.svh"
  `include "idn_test_mixed_t.svh"
  `include "idn_test_erase.svh"
  `include "idn_test_raw.svh"
  `include "idn_test_bad_desc.svh"
  `include "idn_test_doorbell_err.svh"
  `include "idn_test_axi_error.svh"
  `include "idn_test_retry.svh"
  `include "idn_test_retry_slverr.svh"
  `include "idn_test_status_fail.svh"
  `include "idn_test_suspend.svh"
  `include "idn_test_abort.svh"
  `include "idn_test_reset_traffic.svh"
  `include "idn_test_random.svh"
  `include "idn_test_irq_coal.svh"
  `include "idn_test_axi_meta_error.svh"
  `include "idn_test_fig_read_2plane.svh"
  `include "idn_test_fig_random_4k.svh"
  `include "idn_test_fig_program_2plane.svh"
  `include "idn_test_fig_decode_latency.svh"
  `include "idn_test_factory.svh"
endpackage
