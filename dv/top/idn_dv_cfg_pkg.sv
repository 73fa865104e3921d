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
  localparam int unsigned SLOT_BYTES = idn_cfg_pkg::slot_bytes(CFG);
  localparam int unsigned PAGE_BYTES = idn_cfg_pkg::flash_page_bytes(CFG);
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
  bit probe_tags_seen;

  function automatic int unsigned cw_bytes(input int unsigned t);
    return idn_cfg_pkg::codeword_bytes(CFG, t);
  endfunction

  function automatic int unsigned par_bits(input int unsigned t);
    return idn_cfg_pkg::parity_bits(t, CFG.gf_m);
  endfunction

endpackage
