// idn_cfg_pkg: the configuration struct of Idaho-NFC, the two shipped configurations,
// the widths and sizes derived from a configuration, and the elaboration-time check that
// every module runs on its CFG parameter.
// Every module takes one `parameter idn_cfg_t CFG` and copies the fields it uses into
// localparams at its top through the functions below. No logic lives here.
package idn_cfg_pkg;

  // ---------------------------------------------------------------------------------------
  // Configuration struct. Packed so that it can be a parameter in every tool of the flow.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_channels;      // NAND channels
    int unsigned dies_per_channel;  // dies (one CE each) per channel
    int unsigned num_tags;          // command tags in the tag table
    int unsigned num_rings;         // submission rings in host memory
    int unsigned die_queue_depth;   // scheduler queue entries per die
    int unsigned desc_prefetch;     // descriptors fetched per ring burst at most
    int unsigned axi_data_bits;     // AXI data width, also the buffer word width
    int unsigned axi_addr_bits;     // AXI address width
    int unsigned axi_id_bits;       // AXI ID width
    int unsigned axi_max_reads;     // outstanding AXI read bursts, one ID each
    int unsigned axi_max_writes;    // outstanding AXI write bursts, one ID each
    int unsigned codec_lanes;       // combined encoder and syndrome lanes
    int unsigned lane_bits;         // bits per cycle per lane (MPCN unrolling p)
    int unsigned num_solvers;       // key equation solvers in the pool
    int unsigned chien_engines;     // Chien search engines
    int unsigned chien_par;         // positions per cycle per Chien engine
    int unsigned gf_m;              // field GF(2^m)
    int unsigned gf_poly;           // primitive polynomial, bit m set
    int unsigned sector_bytes;      // data bytes per sector
    int unsigned meta_bytes;        // metadata bytes per sector
    int unsigned t_min;             // smallest correction capability accepted
    int unsigned t_max;             // largest correction capability accepted
    int unsigned page_sectors;      // sectors per page (page size / sector size)
    int unsigned buf_sectors;       // sector slots in the buffer
    int unsigned buf_banks;         // buffer SRAM banks, word interleaved
    int unsigned planes;            // planes per die
    int unsigned blocks_per_die;    // erase blocks per die, plane in bit 0
    int unsigned pages_per_block;   // pages per block
    int unsigned dq_beats;          // DQ beats per core cycle at the PHY interface
    int unsigned phy_tx_credits;    // entries of the PHY transmit FIFO
    int unsigned retry_entries;     // read-retry table entries
    int unsigned prog_die_frames;   // frames a die's programs hold before their data-in
    int unsigned page_bytes;        // flash page bytes per plane, data and spare area
  } idn_cfg_t;

  // ---------------------------------------------------------------------------------------
  // Fixed sizes shared by both configurations (the specification's figures).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CRC_BYTES = 4;  // CRC-32 over data and metadata
  localparam int unsigned DESC_BYTES = 64;  // submission descriptor
  localparam int unsigned CPL_BYTES = 16;  // completion entry
  localparam int unsigned SG_SEGMENTS = 8;  // scatter segments per descriptor
  localparam int unsigned GRANULE_BYTES = 64;  // scatter segment address and length unit
  localparam int unsigned SEG_MAX_GRAN = 64;  // 4 KiB per segment at most
  localparam int unsigned T_BITS = 7;  // width of a t field
  localparam int unsigned DQ_BITS = 8;  // NAND bus width per beat
  localparam int unsigned NUM_OPCODES = 32;  // opcode table entries
  localparam int unsigned REG_ADDR_BITS = 12;  // APB register space, 4 KiB
  localparam int unsigned RING_IDX_BITS = 16;  // ring head and tail indices
  localparam int unsigned HOST_ADDR_BITS = 48;  // host address width in descriptors
  localparam int unsigned CODEC_CTX_BITS = 5;  // codec sector contexts in flight, 32 at most
  // Per-channel receive-sector sequence number (rx_strm_t.seq, codec_job_t.seq): counts the
  // decode sectors a PHY adapter streams to the codec, modulo 2^RX_SEQ_BITS; wide enough
  // that the sectors of one channel closed in the codec and not yet paired never wrap.
  localparam int unsigned RX_SEQ_BITS = 8;

  // ---------------------------------------------------------------------------------------
  // Shipped configurations.
  // ---------------------------------------------------------------------------------------
  localparam idn_cfg_t CFG_DATACENTER = '{
      num_channels: 8,
      dies_per_channel: 4,
      num_tags: 256,
      num_rings: 4,
      die_queue_depth: 8,
      desc_prefetch: 4,
      axi_data_bits: 512,
      axi_addr_bits: 48,
      axi_id_bits: 6,
      axi_max_reads: 32,
      axi_max_writes: 16,
      codec_lanes: 4,
      lane_bits: 64,
      num_solvers: 4,
      chien_engines: 4,
      chien_par: 64,
      gf_m: 14,
      gf_poly: 32'h4443,  // x^14 + x^10 + x^6 + x + 1
      sector_bytes: 1024,
      meta_bytes: 12,
      t_min: 4,
      t_max: 72,
      page_sectors: 16,
      buf_sectors: 384,
      buf_banks: 4,
      planes: 2,
      blocks_per_die: 2048,
      pages_per_block: 512,
      dq_beats: 4,
      phy_tx_credits: 8,
      retry_entries: 16,
      prog_die_frames: 2,
      page_bytes: 18688  // 16 KiB + 2,304 spare: 16 codewords at t = 72 (18,656)
  };

  localparam idn_cfg_t CFG_BOOT = '{
      num_channels: 2,
      dies_per_channel: 2,
      num_tags: 16,
      num_rings: 4,
      die_queue_depth: 8,
      desc_prefetch: 2,
      axi_data_bits: 64,
      axi_addr_bits: 48,
      axi_id_bits: 6,
      axi_max_reads: 8,
      axi_max_writes: 4,
      codec_lanes: 1,
      lane_bits: 16,
      num_solvers: 1,
      chien_engines: 1,
      chien_par: 16,
      gf_m: 13,
      gf_poly: 32'h201B,  // x^13 + x^4 + x^3 + x + 1
      sector_bytes: 512,
      meta_bytes: 12,
      t_min: 4,
      t_max: 8,
      page_sectors: 4,
      buf_sectors: 16,
      buf_banks: 2,
      planes: 2,
      blocks_per_die: 1024,
      pages_per_block: 64,
      dq_beats: 4,
      phy_tx_credits: 8,
      retry_entries: 16,
      prog_die_frames: 2,
      page_bytes: 2176  // 2 KiB + 128 spare: 4 codewords at t = 8 (2,164)
  };

  // ---------------------------------------------------------------------------------------
  // Derived sizes. Constant functions, evaluated at elaboration only.
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned num_dies(input idn_cfg_t cfg);
    return cfg.num_channels * cfg.dies_per_channel;
  endfunction

  function automatic int unsigned tag_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.num_tags);
  endfunction

  function automatic int unsigned die_bits(input idn_cfg_t cfg);
    return clog2_min1(num_dies(cfg));
  endfunction

  function automatic int unsigned chan_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.num_channels);
  endfunction

  function automatic int unsigned ldie_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.dies_per_channel);
  endfunction

  function automatic int unsigned ring_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.num_rings);
  endfunction

  function automatic int unsigned block_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.blocks_per_die);
  endfunction

  function automatic int unsigned page_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.pages_per_block);
  endfunction

  function automatic int unsigned sector_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.page_sectors);
  endfunction

  function automatic int unsigned num_frames(input idn_cfg_t cfg);
    return cfg.buf_sectors / cfg.page_sectors;
  endfunction

  // Frames that programs never hold (the read share): a two-plane read per four channels,
  // two at least, so more than one two-plane read can be in data out, decode or DMA.
  function automatic int unsigned read_frames(input idn_cfg_t cfg);
    return 2 * ((cfg.num_channels + 3) / 4);
  endfunction

  // Frames that programs not yet through data-in may hold together (the program pool).
  function automatic int unsigned prog_pool_frames(input idn_cfg_t cfg);
    return num_frames(cfg) - read_frames(cfg);
  endfunction

  function automatic int unsigned frame_bits(input idn_cfg_t cfg);
    return clog2_min1(num_frames(cfg));
  endfunction

  function automatic int unsigned slot_bits(input idn_cfg_t cfg);
    return frame_bits(cfg) + sector_bits(cfg);
  endfunction

  // DMA write engine: data writes (DMA_B2H) and completion writes (DMA_CPL_WR) hold job
  // entries of their own, so neither kind can take every entry; the front end keeps at most
  // dma_b2h_jobs data writes and dma_cpl_jobs completion writes in the engine. Data bursts
  // leave DMA_CPL_IDS write IDs to completion bursts.
  function automatic int unsigned dma_b2h_jobs(input idn_cfg_t cfg);
    return (cfg.axi_max_writes < 2) ? 2 : cfg.axi_max_writes;
  endfunction

  function automatic int unsigned dma_cpl_jobs(input idn_cfg_t cfg);
    return (cfg.axi_max_writes / 2 < 2) ? 2 : cfg.axi_max_writes / 2;
  endfunction

  localparam int unsigned DMA_CPL_IDS = 1;

  // DMA: idn_axi_cdc counts the host-side AR and AW handshakes modulo 2**dma_acc_bits for
  // the DMA, which starts a response time-out once its address is counted. The addresses
  // issued to the bridge and not yet seen accepted each hold an ID of their engine, so a
  // count whose half range is twice the IDs tells an accepted address from a pending one.
  function automatic int unsigned dma_acc_bits(input idn_cfg_t cfg);
    int unsigned ids;
    ids = (cfg.axi_max_reads > cfg.axi_max_writes) ? cfg.axi_max_reads : cfg.axi_max_writes;
    return clog2_min1(ids) + 2;
  endfunction

  // Size in bits of the minimal polynomial of alpha^a, zero when it repeats the minimal
  // polynomial of a smaller odd power (the same cyclotomic coset).
  function automatic int unsigned minpoly_degree(input int unsigned a, input int unsigned m);
    int unsigned n;
    int unsigned x;
    int unsigned size;
    n = (1 << m) - 1;
    x = a % n;
    size = 0;
    for (int unsigned k = 0; k < m; k++) begin
      if (k != 0 && x == (a % n)) begin
        break;
      end
      if (x < a && (x % 2) == 1) begin
        return 0;
      end
      size++;
      x = (x * 2) % n;
    end
    return size;
  endfunction

  // Parity bits of the BCH code of capability t over GF(2^m): the sum of the degrees of
  // the distinct minimal polynomials M1, M3, ..., M(2t-1).
  function automatic int unsigned parity_bits(input int unsigned t, input int unsigned m);
    int unsigned sum;
    sum = 0;
    for (int unsigned i = 1; i <= t; i++) begin
      sum += minpoly_degree(2 * i - 1, m);
    end
    return sum;
  endfunction

  // Message bits of a sector codeword: data, metadata and CRC.
  function automatic int unsigned msg_bits(input idn_cfg_t cfg);
    return 8 * (cfg.sector_bytes + cfg.meta_bytes + CRC_BYTES);
  endfunction

  function automatic int unsigned parity_bytes(input idn_cfg_t cfg, input int unsigned t);
    return (parity_bits(t, cfg.gf_m) + 7) / 8;
  endfunction

  // Bytes of a sector codeword on flash at capability t (parity padded to a byte).
  function automatic int unsigned codeword_bytes(input idn_cfg_t cfg, input int unsigned t);
    return cfg.sector_bytes + cfg.meta_bytes + CRC_BYTES + parity_bytes(cfg, t);
  endfunction

  // Packing unit of a flash page: the larger of a codec lane word and the DQ bytes of one
  // core cycle, so that every sector starts on a bus entry and a lane word.
  function automatic int unsigned pack_bytes(input idn_cfg_t cfg);
    return (cfg.lane_bits / 8 > cfg.dq_beats) ? cfg.lane_bits / 8 : cfg.dq_beats;
  endfunction

  // Sector pitch of a packed page at capability t: the codeword rounded up to the packing
  // unit (sector s of a page starts at column s * sector_pitch).
  function automatic int unsigned sector_pitch(input idn_cfg_t cfg, input int unsigned t);
    return (codeword_bytes(cfg, t) + pack_bytes(cfg) - 1) / pack_bytes(cfg) * pack_bytes(cfg);
  endfunction

  // Bytes of one buffer slot: the largest codeword, rounded up to a whole scatter granule.
  // A raw sector is held in host memory in a slot of this size (its pitch's bytes first).
  function automatic int unsigned slot_bytes(input idn_cfg_t cfg);
    int unsigned cw;
    cw = codeword_bytes(cfg, cfg.t_max);
    return ((cw + GRANULE_BYTES - 1) / GRANULE_BYTES) * GRANULE_BYTES;
  endfunction

  function automatic int unsigned buf_word_bytes(input idn_cfg_t cfg);
    return cfg.axi_data_bits / 8;
  endfunction

  function automatic int unsigned slot_words(input idn_cfg_t cfg);
    return slot_bytes(cfg) / buf_word_bytes(cfg);
  endfunction

  function automatic int unsigned word_bits(input idn_cfg_t cfg);
    return clog2_min1(slot_words(cfg));
  endfunction

  // Flash page bytes of one plane including the spare area (the sectors lie packed at the
  // pitch of the command's t).
  function automatic int unsigned flash_page_bytes(input idn_cfg_t cfg);
    return cfg.page_bytes;
  endfunction

  // Granules of a command's host data at most (one page of raw sectors, a slot each).
  function automatic int unsigned sg_off_bits(input idn_cfg_t cfg);
    return clog2_min1(cfg.page_sectors * slot_bytes(cfg) / GRANULE_BYTES + 1);
  endfunction

  // Shortened codeword length in bits at capability t.
  function automatic int unsigned codeword_bits(input idn_cfg_t cfg, input int unsigned t);
    return msg_bits(cfg) + parity_bits(t, cfg.gf_m);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Elaboration check. Every module calls it in an initial-free generate check:
  //   if (!idn_cfg_pkg::cfg_valid(CFG)) $error("...");
  // ---------------------------------------------------------------------------------------
  function automatic bit is_pow2(input int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  function automatic bit cfg_valid(input idn_cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= is_pow2(cfg.num_channels) && cfg.num_channels <= 8;
    ok &= is_pow2(cfg.dies_per_channel) && cfg.dies_per_channel <= 8;
    ok &= is_pow2(cfg.num_tags) && cfg.num_tags <= 256;
    ok &= cfg.num_rings == 4;
    ok &= cfg.die_queue_depth >= 2 && is_pow2(cfg.die_queue_depth);
    ok &= cfg.desc_prefetch >= 1 && cfg.desc_prefetch <= 4;
    ok &= cfg.axi_data_bits == 64 || cfg.axi_data_bits == 128 || cfg.axi_data_bits == 256 ||
          cfg.axi_data_bits == 512;
    ok &= cfg.axi_addr_bits == HOST_ADDR_BITS;
    ok &= (1 << cfg.axi_id_bits) >= cfg.axi_max_reads;
    ok &= (1 << cfg.axi_id_bits) >= cfg.axi_max_writes;
    ok &= cfg.axi_max_reads >= 1 && cfg.axi_max_reads <= 32;
    ok &= cfg.axi_max_writes >= 1 && cfg.axi_max_writes <= 16;
    ok &= cfg.codec_lanes >= 1 && cfg.num_solvers >= 1 && cfg.chien_engines >= 1;
    ok &= is_pow2(cfg.lane_bits) && cfg.lane_bits >= 8 && cfg.lane_bits <= cfg.axi_data_bits;
    ok &= is_pow2(cfg.chien_par);
    ok &= cfg.gf_m == 13 || cfg.gf_m == 14;
    ok &= (cfg.gf_poly >> cfg.gf_m) == 1;
    ok &= is_pow2(cfg.sector_bytes);
    ok &= (msg_bits(cfg) % cfg.lane_bits) == 0;
    ok &= cfg.t_min >= 1 && cfg.t_min <= cfg.t_max && cfg.t_max < (1 << T_BITS);
    ok &= codeword_bits(cfg, cfg.t_max) < (1 << cfg.gf_m);
    ok &= is_pow2(cfg.page_sectors) && cfg.page_sectors <= 16;
    ok &= (cfg.buf_sectors % cfg.page_sectors) == 0;
    ok &= num_frames(cfg) >= 2 * cfg.planes;
    ok &= num_frames(cfg) >= read_frames(cfg) + cfg.planes;
    ok &= cfg.prog_die_frames >= cfg.planes && cfg.prog_die_frames <= prog_pool_frames(cfg);
    ok &= cfg.prog_die_frames <= 3;
    ok &= is_pow2(cfg.buf_banks);
    ok &= cfg.planes == 2;
    ok &= is_pow2(cfg.blocks_per_die) && is_pow2(cfg.pages_per_block);
    ok &= block_bits(cfg) + page_bits(cfg) <= 24;
    ok &= cfg.dq_beats == 4;
    ok &= cfg.phy_tx_credits >= 2;
    ok &= cfg.retry_entries == 16;
    ok &= (slot_bytes(cfg) % buf_word_bytes(cfg)) == 0;
    // The flash page holds every sector of a page at the largest codeword, packed.
    ok &= cfg.page_bytes >= cfg.page_sectors * sector_pitch(cfg, cfg.t_max);
    ok &= cfg.page_bytes < 65536;  // a column address is 16 bits
    return ok;
  endfunction

endpackage
