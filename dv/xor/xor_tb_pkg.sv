// xor_tb_pkg: the configuration under test of the XOR unit bench and its struct types (from
// idn_dv_cfg_pkg: boot with the define IDN_DV_BOOT, datacenter without), the sizes of the
// unit as its specification derives them (the XOR parity chapter, "Limits per
// configuration": open stripes, rebuild contexts, XOR words per sector), and the bench's
// classes (reference model, environment, tests), one per file.
package xor_tb_pkg;
  import idn_enc_pkg::*;
  // The configuration and every struct type of the block (the XOR unit's commands and
  // responses among them), as the top-level environment builds them (IDN_DV_BOOT selects
  // boot).
  import idn_dv_cfg_pkg::CFG;
  import idn_dv_cfg_pkg::CFG_NAME;
  import idn_dv_cfg_pkg::NUM_DIES;
  import idn_dv_cfg_pkg::PAGE_SECTORS;
  import idn_dv_cfg_pkg::NUM_FRAMES;
  import idn_dv_cfg_pkg::SECTOR_BYTES;
  import idn_dv_cfg_pkg::META_BYTES;
  import idn_dv_cfg_pkg::xor_cmd_t;
  import idn_dv_cfg_pkg::xor_rsp_t;
  import idn_dv_cfg_pkg::buf_req_t;
  import idn_dv_cfg_pkg::buf_rsp_t;
  import idn_dv_cfg_pkg::codec_job_t;

  localparam int unsigned WORD_BYTES = idn_cfg_pkg::buf_word_bytes(CFG);
  localparam int unsigned WORD_BITS = CFG.axi_data_bits;
  localparam int unsigned SLOT_WORDS = idn_cfg_pkg::slot_words(CFG);
  // Open stripes: one per four dies, at most four; one rebuild context.
  localparam int unsigned NUM_STRIPES = (NUM_DIES / 4 > 4) ? 4 : ((NUM_DIES / 4 < 1) ? 1 :
                                                                   NUM_DIES / 4);
  localparam int unsigned NUM_REBUILDS = 1;
  // XOR words per sector (data and metadata) and data words per sector.
  localparam int unsigned XW = (SECTOR_BYTES + META_BYTES + WORD_BYTES - 1) / WORD_BYTES;
  localparam int unsigned DW = SECTOR_BYTES / WORD_BYTES;
  // Bytes of word XW - 1 that carry metadata (the rest is never accumulated).
  localparam int unsigned LAST_USED_BYTES = SECTOR_BYTES + META_BYTES - (XW - 1) * WORD_BYTES;
  // The receive space of the unit's buffer reads.
  localparam int unsigned MAX_READS_OUT = 8;

  // Loop bounds as variables: the bench's loops over sectors, words and bytes stay loops in
  // the C++ model (Verilator unrolls loops with constant bounds, which at 512-bit words
  // gives functions too large to compile in reasonable time).
  int unsigned n_sectors = PAGE_SECTORS;
  int unsigned n_xw = XW;
  int unsigned n_word_bytes = WORD_BYTES;
  int unsigned n_word_bits = WORD_BITS;
  int unsigned n_slot_words = SLOT_WORDS;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [8*META_BYTES-1:0] meta_t;
  // One sector as the unit sees it: words 0 .. XW - 1.
  typedef word_t sector_img_t[XW];

  // The byte mask of an XOR word: every byte below word XW - 1, the metadata bytes of it.
  function automatic word_t word_mask(input int unsigned w);
    word_t m;
    m = '0;
    for (int unsigned b = 0; b < n_word_bytes; b++) begin
      if (w < XW - 1 || (w == XW - 1 && b < LAST_USED_BYTES)) m[8*b+:8] = 8'hFF;
    end
    return m;
  endfunction

  // The metadata bytes placed at byte sector_bytes of the sector (words DW .. XW - 1).
  function automatic word_t meta_word(input meta_t meta, input int unsigned w);
    word_t v;
    v = '0;
    for (int unsigned b = 0; b < n_word_bytes; b++) begin
      int unsigned at;
      at = w * WORD_BYTES + b;
      if (at >= SECTOR_BYTES && at < SECTOR_BYTES + META_BYTES)
        v[8*b+:8] = meta[8*(at-SECTOR_BYTES)+:8];
    end
    return v;
  endfunction

  function automatic word_t rand_word();
    word_t v;
    for (int unsigned i = 0; i < n_word_bits / 32; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic meta_t rand_meta();
    meta_t v;
    for (int unsigned i = 0; i < META_BYTES; i++) v[8*i+:8] = 8'($urandom);
    return v;
  endfunction

  function automatic int unsigned slot_of(input int unsigned frame, input int unsigned sector);
    return frame * PAGE_SECTORS + sector;
  endfunction

  `include "xor_log.svh"
  `include "xor_page.svh"
  `include "xor_ref_model.svh"
  `include "xor_env.svh"
  `include "xor_test_base.svh"
  `include "xor_test_stripes.svh"
  `include "xor_test_rebuild.svh"
  `include "xor_test_errors.svh"
  `include "xor_test_reset.svh"
endpackage
