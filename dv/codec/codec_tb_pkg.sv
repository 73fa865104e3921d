// codec_tb_pkg: the class-based testbench of idn_codec. One configuration per build:
// CODEC_TB_BOOT selects CFG_BOOT, otherwise CFG_DATACENTER. The package builds the
// inter-unit structs of that configuration, the sizes the bench needs, and includes one
// class per file (vectors, buffer-port model, job drivers, response monitor, scoreboard,
// environment and the tests).
`include "idn_typedef.svh"

package codec_tb_pkg;

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

`ifdef CODEC_TB_BOOT
  localparam idn_cfg_t CFG = CFG_BOOT;
  localparam string CFG_NAME = "boot";
`else
  localparam idn_cfg_t CFG = CFG_DATACENTER;
  localparam string CFG_NAME = "datacenter";
`endif

  `IDN_TYPEDEF_ALL(CFG)

  // Sizes of the configuration under test.
  localparam int unsigned NUM_DEC_PORTS = CFG.num_channels;
  localparam int unsigned NUM_LANES = CFG.codec_lanes;
  localparam int unsigned NUM_BUF_PORTS = NUM_LANES + 1;  // lanes, then the correction port
  localparam int unsigned CORR_PORT = NUM_LANES;
  localparam int unsigned WORD_BYTES = buf_word_bytes(CFG);
  localparam int unsigned WORD_BITS = CFG.axi_data_bits;
  localparam int unsigned SLOT_BYTES = slot_bytes(CFG);
  localparam int unsigned SLOT_WORDS = slot_words(CFG);
  localparam int unsigned NUM_SLOTS = CFG.buf_sectors;
  localparam int unsigned NUM_TAGS = CFG.num_tags;
  localparam int unsigned SECTOR_BYTES = CFG.sector_bytes;
  localparam int unsigned META_BYTES = CFG.meta_bytes;
  localparam int unsigned MSG_BYTES = SECTOR_BYTES + META_BYTES + CRC_BYTES;
  localparam int unsigned SECTOR_IDS = CFG.page_sectors;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef byte unsigned bytes_t[];
  typedef logic [RX_SEQ_BITS-1:0] seq_t;  // a port's sector sequence number

  // A response seen by the monitor, with the clock edge it was taken on.
  typedef struct {
    codec_rsp_t rsp;
    longint     edge_no;
  } rsp_obs_t;

  `include "codec_vec.sv"
  `include "codec_vec_reader.sv"
  `include "codec_slot_mem.sv"
  `include "codec_buf_port.sv"
  `include "codec_job_driver.sv"
  `include "codec_rsp_monitor.sv"
  `include "codec_scoreboard.sv"
  `include "codec_env.sv"
  `include "codec_test.sv"
  `include "codec_test_galois.sv"
  `include "codec_test_t_switch.sv"
  `include "codec_test_beyond_t.sv"
  `include "codec_test_erased.sv"
  `include "codec_test_stress.sv"
  `include "codec_test_reset.sv"
  `include "codec_test_latency.sv"
  `include "codec_test_throughput.sv"
  `include "codec_test_overlap.sv"
  `include "codec_test_failed_slot.sv"
  `include "codec_test_cluster.sv"
  `include "codec_test_galois_other_t.sv"
  `include "codec_rx_driver.sv"
  `include "codec_test_rx.sv"
  `include "codec_test_flush_phases.sv"
  `include "codec_test_discard.sv"
  `include "codec_test_pair_mismatch.sv"
  `include "codec_test_stream_overlap.sv"
  `include "codec_test_clean_loaded.sv"
  `include "codec_test_t_switch_busy.sv"

endpackage
