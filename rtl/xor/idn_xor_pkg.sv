// idn_xor_pkg: limits and sizes of the XOR parity unit (doc/units/xor.rst), derived from
// the configuration: open stripes, rebuild contexts, the words of a sector that the XOR
// covers (data and metadata) and the accumulator layout. Constant functions only,
// evaluated at elaboration; no logic lives here.
package idn_xor_pkg;

  import idn_cfg_pkg::*;

  localparam int unsigned DIES_PER_STRIPE_ID = 4;  // one open stripe per four dies
  localparam int unsigned MAX_STRIPES = 1 << idn_enc_pkg::XOR_IDX_BITS;  // descriptor index
  localparam int unsigned REBUILDS = 1;  // rebuild contexts

  // Open stripes: one per four dies, at least one, at most what the descriptor names.
  function automatic int unsigned stripes(input idn_cfg_t cfg);
    int unsigned n;
    n = num_dies(cfg) / DIES_PER_STRIPE_ID;
    if (n < 1) begin
      n = 1;
    end
    if (n > MAX_STRIPES) begin
      n = MAX_STRIPES;
    end
    return n;
  endfunction

  // Accumulator entries: the open stripes first, then the rebuild contexts.
  function automatic int unsigned entries(input idn_cfg_t cfg);
    return stripes(cfg) + REBUILDS;
  endfunction

  // Buffer words of a sector that the XOR covers (data and metadata) and the data words.
  function automatic int unsigned xor_words(input idn_cfg_t cfg);
    return (cfg.sector_bytes + cfg.meta_bytes + buf_word_bytes(cfg) - 1) / buf_word_bytes(cfg);
  endfunction

  function automatic int unsigned data_words(input idn_cfg_t cfg);
    return cfg.sector_bytes / buf_word_bytes(cfg);
  endfunction

  // Bytes of word xor_words - 1 that hold data or metadata.
  function automatic int unsigned last_word_bytes(input idn_cfg_t cfg);
    return cfg.sector_bytes + cfg.meta_bytes - (xor_words(cfg) - 1) * buf_word_bytes(cfg);
  endfunction

  // Byte mask of the last covered word: ones in the bytes that hold data or metadata, in
  // the low axi_data_bits of the result (the widest bus word is MAX_WORD_BITS).
  localparam int unsigned MAX_WORD_BITS = 512;

  function automatic logic [MAX_WORD_BITS-1:0] last_word_mask(input idn_cfg_t cfg);
    logic [MAX_WORD_BITS-1:0] m;
    m = '0;
    for (int unsigned b = 0; b < MAX_WORD_BITS / 8; b++) begin
      if (b < last_word_bytes(cfg)) begin
        m[8*b+:8] = 8'hFF;
      end
    end
    return m;
  endfunction

  // Words of one accumulator entry (one page) and of the whole accumulator RAM.
  function automatic int unsigned entry_words(input idn_cfg_t cfg);
    return cfg.page_sectors * xor_words(cfg);
  endfunction

  function automatic int unsigned acc_words(input idn_cfg_t cfg);
    return entries(cfg) * entry_words(cfg);
  endfunction

  // Address-record RAM: one word per sector of each open stripe.
  function automatic int unsigned meta_words(input idn_cfg_t cfg);
    return stripes(cfg) * cfg.page_sectors;
  endfunction

  function automatic int unsigned entry_bits(input idn_cfg_t cfg);
    return clog2_min1(entries(cfg));
  endfunction

  // Checks of the sizes the unit relies on.
  function automatic bit xor_cfg_valid(input idn_cfg_t cfg);
    bit ok;
    ok = cfg_valid(cfg);
    ok &= (cfg.sector_bytes % buf_word_bytes(cfg)) == 0;
    ok &= xor_words(cfg) > data_words(cfg);
    ok &= xor_words(cfg) <= slot_words(cfg);
    ok &= 8 * cfg.meta_bytes <= (xor_words(cfg) - data_words(cfg)) * cfg.axi_data_bits;
    ok &= cfg.axi_data_bits <= MAX_WORD_BITS;
    ok &= REBUILDS >= 1 && REBUILDS <= MAX_STRIPES;
    return ok;
  endfunction

endpackage
