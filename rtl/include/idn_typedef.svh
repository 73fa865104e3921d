// idn_typedef.svh: every inter-unit request and response struct of Idaho-NFC, built from
// one configuration. A scope that has a `CFG` parameter of type idn_cfg_pkg::idn_cfg_t
// writes `IDN_TYPEDEF_ALL(CFG) once and passes the resulting types to the units as type
// parameters. Field meanings are in doc/interfaces.rst; the layout here is the contract.
`ifndef IDN_TYPEDEF_SVH
`define IDN_TYPEDEF_SVH

// Width helpers (constant expressions of the configuration).
`define IDN_TAG_W(C) idn_cfg_pkg::tag_bits(C)
`define IDN_DIE_W(C) idn_cfg_pkg::die_bits(C)
`define IDN_LDIE_W(C) idn_cfg_pkg::ldie_bits(C)
`define IDN_BLK_W(C) idn_cfg_pkg::block_bits(C)
`define IDN_PG_W(C) idn_cfg_pkg::page_bits(C)
`define IDN_SEC_W(C) idn_cfg_pkg::sector_bits(C)
`define IDN_FRAME_W(C) idn_cfg_pkg::frame_bits(C)
`define IDN_SLOT_W(C) idn_cfg_pkg::slot_bits(C)
`define IDN_WORD_W(C) idn_cfg_pkg::word_bits(C)
`define IDN_SGOFF_W(C) idn_cfg_pkg::sg_off_bits(C)
`define IDN_CTX_W idn_cfg_pkg::CODEC_CTX_BITS

// AXI4 channels and the bundled request/response, pulp-style.
`define IDN_TYPEDEF_AXI_CH(C)                                                              \
  typedef struct packed {                                                               \
    logic [C.axi_id_bits-1:0]   id;                                                     \
    logic [C.axi_addr_bits-1:0] addr;                                                   \
    logic [7:0]                 len;                                                    \
    logic [2:0]                 size;                                                   \
    logic [1:0]                 burst;                                                  \
    logic [3:0]                 cache;                                                  \
    logic [2:0]                 prot;                                                   \
  } axi_ax_t;                                                                           \
  typedef struct packed {                                                               \
    logic [C.axi_data_bits-1:0]   data;                                                 \
    logic [C.axi_data_bits/8-1:0] strb;                                                 \
    logic                         last;                                                 \
  } axi_w_t;                                                                            \
  typedef struct packed {                                                               \
    logic [C.axi_id_bits-1:0] id;                                                       \
    logic [1:0]               resp;                                                     \
  } axi_b_t;                                                                            \
  typedef struct packed {                                                               \
    logic [C.axi_id_bits-1:0]   id;                                                     \
    logic [C.axi_data_bits-1:0] data;                                                   \
    logic [1:0]                 resp;                                                   \
    logic                       last;                                                   \
  } axi_r_t;

`define IDN_TYPEDEF_AXI_BUS                                                             \
  typedef struct packed {                                                               \
    axi_ax_t aw;                                                                        \
    logic    aw_valid;                                                                  \
    axi_w_t  w;                                                                         \
    logic    w_valid;                                                                   \
    logic    b_ready;                                                                   \
    axi_ax_t ar;                                                                        \
    logic    ar_valid;                                                                  \
    logic    r_ready;                                                                   \
  } axi_req_t;                                                                          \
  typedef struct packed {                                                               \
    logic   aw_ready;                                                                   \
    logic   w_ready;                                                                    \
    axi_b_t b;                                                                          \
    logic   b_valid;                                                                    \
    logic   ar_ready;                                                                   \
    axi_r_t r;                                                                          \
    logic   r_valid;                                                                    \
  } axi_rsp_t;

`define IDN_TYPEDEF_AXI(C)                                                              \
  `IDN_TYPEDEF_AXI_CH(C)                                                                \
  `IDN_TYPEDEF_AXI_BUS


// APB4 (register port).
`define IDN_TYPEDEF_APB                                                                 \
  typedef struct packed {                                                               \
    logic [idn_cfg_pkg::REG_ADDR_BITS-1:0] paddr;                                       \
    logic [2:0]                            pprot;                                       \
    logic                                  psel;                                        \
    logic                                  penable;                                     \
    logic                                  pwrite;                                      \
    logic [31:0]                           pwdata;                                      \
    logic [3:0]                            pstrb;                                       \
  } apb_req_t;                                                                          \
  typedef struct packed {                                                               \
    logic [31:0] prdata;                                                                \
    logic        pready;                                                                \
    logic        pslverr;                                                               \
  } apb_rsp_t;

// Buffer ports: one request per accepted word; reads answer in order per port.
`define IDN_TYPEDEF_BUF(C)                                                              \
  typedef struct packed {                                                               \
    logic                        we;                                                    \
    logic [`IDN_SLOT_W(C)-1:0]   slot;                                                  \
    logic [`IDN_WORD_W(C)-1:0]   word;                                                  \
    logic [C.axi_data_bits-1:0]  wdata;                                                 \
  } buf_req_t;                                                                          \
  typedef struct packed {                                                               \
    logic [C.axi_data_bits-1:0]  rdata;                                                 \
    logic                        ecc_err;                                               \
  } buf_rsp_t;

// Commands between front end, die scheduler and channel sequencers.
`define IDN_TYPEDEF_NAND(C)                                                             \
  typedef struct packed {                                                               \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    idn_enc_pkg::nand_op_e       op;                                                    \
    logic [`IDN_DIE_W(C)-1:0]    die;                                                   \
    logic [`IDN_BLK_W(C)-1:0]    block;                                                 \
    logic [`IDN_PG_W(C)-1:0]     page;                                                  \
    logic [C.page_sectors-1:0]   mask;                                                  \
    logic [idn_cfg_pkg::T_BITS-1:0] t;                                                  \
    logic                        raw;                                                   \
    logic [`IDN_FRAME_W(C)-1:0]  frame;                                                 \
    logic [4:0]                  retry_idx;                                             \
  } sched_cmd_t;                                                                        \
  typedef struct packed {                                                               \
    logic                        two_plane;                                             \
    logic                        preempt;                                               \
    logic                        cache_next;                                            \
    sched_cmd_t [1:0]            plane;                                                 \
  } nand_op_t;                                                                          \
  typedef struct packed {                                                               \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    logic [`IDN_DIE_W(C)-1:0]    die;                                                   \
    idn_enc_pkg::nand_op_e       op;                                                    \
    idn_enc_pkg::nand_status_e   status;                                                \
    logic [7:0]                  sr;                                                    \
    logic [4:0]                  retry_idx;                                             \
    logic [1:0]                  plane_fail;                                            \
    logic                        abort_late;                                            \
    logic                        read_sent;                                             \
    logic [`IDN_SEC_W(C):0]      sec_jobs;                                              \
    logic                        frame_valid;                                           \
    logic [`IDN_FRAME_W(C)-1:0]  frame;                                                 \
  } nand_done_t;

// Sequencer to PHY adapter operations, adapter events, and the PHY interface itself.
`define IDN_TYPEDEF_PHY_OP(C)                                                              \
  typedef struct packed {                                                               \
    idn_enc_pkg::phy_op_e        kind;                                                  \
    logic [`IDN_LDIE_W(C)-1:0]   die;                                                   \
    logic [7:0]                  byte_val;                                              \
    logic [15:0]                 len;                                                   \
    logic [15:0]                 wait_cycles;                                           \
    logic [`IDN_SLOT_W(C)-1:0]   slot;                                                  \
    logic                        scramble;                                              \
    logic [15:0]                 seed;                                                  \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    logic [`IDN_SEC_W(C)-1:0]    sector;                                                \
    logic [idn_cfg_pkg::T_BITS-1:0] t;                                                  \
    logic                        raw;                                                   \
    logic [31:0]                 feat_data;                                             \
  } phy_op_t;                                                                           \
  typedef struct packed {                                                               \
    idn_enc_pkg::phy_evt_e       kind;                                                  \
    logic [`IDN_LDIE_W(C)-1:0]   die;                                                   \
    logic [7:0]                  data;                                                  \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    logic [`IDN_SEC_W(C)-1:0]    sector;                                                \
  } phy_evt_t;

`define IDN_TYPEDEF_PHY_IF(C)                                                           \
  typedef struct packed {                                                               \
    logic [C.dies_per_channel-1:0] ce_n;                                                \
    logic                          cle;                                                 \
    logic                          ale;                                                 \
    logic [C.dq_beats-1:0]         we;                                                  \
    logic [C.dq_beats-1:0]         re;                                                  \
    logic [C.dq_beats-1:0][7:0]    dq;                                                  \
    logic                          dq_oe;                                               \
    logic                          dqs_gate;                                            \
  } phy_tx_t;                                                                           \
  typedef struct packed {                                                               \
    logic [C.dq_beats-1:0]         valid;                                               \
    logic [C.dq_beats-1:0][7:0]    dq;                                                  \
  } phy_rx_t;

`define IDN_TYPEDEF_PHY(C)                                                              \
  `IDN_TYPEDEF_PHY_OP(C)                                                                \
  `IDN_TYPEDEF_PHY_IF(C)


// Codec jobs and results, and the codec's internal stage interfaces.
`define IDN_TYPEDEF_CODEC(C)                                                            \
  typedef struct packed {                                                               \
    idn_enc_pkg::codec_mode_e    mode;                                                  \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    logic [`IDN_SLOT_W(C)-1:0]   slot;                                                  \
    logic [`IDN_SEC_W(C)-1:0]    sector;                                                \
    logic [idn_cfg_pkg::T_BITS-1:0] t;                                                  \
    logic [15:0]                 zero_count;                                            \
    logic [8*C.meta_bytes-1:0]   meta;                                                  \
    logic                        meta_in_slot;                                          \
    logic [idn_cfg_pkg::RX_SEQ_BITS-1:0] seq;                                           \
  } codec_job_t;                                                                        \
  typedef struct packed {                                                               \
    idn_enc_pkg::codec_mode_e    mode;                                                  \
    logic [`IDN_TAG_W(C)-1:0]    tag;                                                   \
    logic [`IDN_SLOT_W(C)-1:0]   slot;                                                  \
    logic [`IDN_SEC_W(C)-1:0]    sector;                                                \
    idn_enc_pkg::sec_status_e    status;                                                \
    logic [7:0]                  corrected;                                             \
  } codec_rsp_t;                                                                        \
  typedef struct packed {                                                               \
    logic [C.dq_beats-1:0][7:0]  data;                                                  \
    logic                        first;                                                 \
    logic                        last;                                                  \
    logic                        dec;                                                   \
    logic [idn_cfg_pkg::T_BITS-1:0] t;                                                  \
    logic [idn_cfg_pkg::RX_SEQ_BITS-1:0] seq;                                           \
  } rx_strm_t;                                                                          \
  typedef struct packed {                                                               \
    logic [`IDN_CTX_W-1:0]              ctx;                                            \
    logic [idn_cfg_pkg::T_BITS-1:0]     t;                                              \
    logic                               zero;                                           \
    logic [2*C.t_max-1:0][C.gf_m-1:0]   syn;                                            \
  } syn_t;                                                                              \
  typedef struct packed {                                                               \
    logic [`IDN_CTX_W-1:0]              ctx;                                            \
    logic [idn_cfg_pkg::T_BITS-1:0]     t;                                              \
    logic                               fail;                                           \
    logic [7:0]                         degree;                                         \
    logic [C.t_max:0][C.gf_m-1:0]       sigma;                                          \
  } loc_t;                                                                              \
  typedef struct packed {                                                               \
    logic [`IDN_CTX_W-1:0]              ctx;                                            \
    logic [31:0]                        crc_calc;                                       \
    logic [31:0]                        crc_stored;                                     \
  } lane_chk_t;                                                                         \
  typedef struct packed {                                                               \
    logic [`IDN_CTX_W-1:0]              ctx;                                            \
    logic                               done;                                           \
    logic                               fail;                                           \
    logic [7:0]                         count;                                          \
    logic [15:0]                        pos;                                            \
    logic [C.chien_par-1:0]             mask;                                           \
  } chien_out_t;

// DMA jobs from the front end and their results. meta (H2B and B2H jobs): after the len
// granules from sg_off, one more granule at meta_off of the scatter space moves to or from
// the slot words that follow the data (the sector's metadata at byte sector_bytes).
// timeout (responses): no AXI response came within TIMEOUT_AXI; resp then reads SLVERR and
// the late response, if it ever comes, is dropped by the DMA.
`define IDN_TYPEDEF_DMA(C)                                                              \
  typedef struct packed {                                                               \
    idn_enc_pkg::dma_kind_e                        kind;                                \
    logic [`IDN_TAG_W(C)-1:0]                      tag;                                 \
    logic [1:0]                                    ring;                                \
    logic [`IDN_SLOT_W(C)-1:0]                     slot;                                \
    logic [2:0]                                    count;                               \
    logic [idn_cfg_pkg::HOST_ADDR_BITS-1:0]        addr;                                \
    idn_enc_pkg::sg_seg_t [idn_cfg_pkg::SG_SEGMENTS-1:0] sg;                            \
    logic [`IDN_SGOFF_W(C)-1:0]                    sg_off;                              \
    logic [`IDN_SGOFF_W(C)-1:0]                    len;                                 \
    logic                                          meta;                                \
    logic [`IDN_SGOFF_W(C)-1:0]                    meta_off;                            \
  } dma_rd_req_t;                                                                       \
  typedef struct packed {                                                               \
    idn_enc_pkg::dma_kind_e                        kind;                                \
    logic [`IDN_TAG_W(C)-1:0]                      tag;                                 \
    logic [1:0]                                    ring;                                \
    logic [`IDN_SLOT_W(C)-1:0]                     slot;                                \
    logic [1:0]                                    resp;                                \
    logic                                          timeout;                             \
    logic                                          last;                                \
    logic [8*idn_cfg_pkg::DESC_BYTES-1:0]          data;                                \
  } dma_rd_rsp_t;                                                                       \
  typedef struct packed {                                                               \
    idn_enc_pkg::dma_kind_e                        kind;                                \
    logic [`IDN_TAG_W(C)-1:0]                      tag;                                 \
    logic [`IDN_SLOT_W(C)-1:0]                     slot;                                \
    logic [idn_cfg_pkg::HOST_ADDR_BITS-1:0]        addr;                                \
    idn_enc_pkg::sg_seg_t [idn_cfg_pkg::SG_SEGMENTS-1:0] sg;                            \
    logic [`IDN_SGOFF_W(C)-1:0]                    sg_off;                              \
    logic [`IDN_SGOFF_W(C)-1:0]                    len;                                 \
    logic                                          meta;                                \
    logic [`IDN_SGOFF_W(C)-1:0]                    meta_off;                            \
    logic [8*idn_cfg_pkg::CPL_BYTES-1:0]           data;                                \
  } dma_wr_req_t;                                                                       \
  typedef struct packed {                                                               \
    idn_enc_pkg::dma_kind_e                        kind;                                \
    logic [`IDN_TAG_W(C)-1:0]                      tag;                                 \
    logic [`IDN_SLOT_W(C)-1:0]                     slot;                                \
    logic [1:0]                                    resp;                                \
    logic                                          timeout;                             \
    logic                                          buf_ecc;                             \
  } dma_wr_rsp_t;

// XOR parity: commands from the front end to idn_xor and its responses (doc/units/xor.rst).
// idx: stripe id (stripe commands) or rebuild context (rebuild commands); count: data pages
// of a close, member pages of a rebuild; keep: XCMD_ADD_END of a page whose data is in.
`define IDN_TYPEDEF_XOR(C)                                                              \
  typedef struct packed {                                                               \
    idn_enc_pkg::xor_cmd_e                   kind;                                      \
    logic [idn_enc_pkg::XOR_IDX_BITS-1:0]    idx;                                       \
    logic [`IDN_TAG_W(C)-1:0]                tag;                                       \
    logic [`IDN_DIE_W(C)-1:0]                die;                                       \
    logic [`IDN_FRAME_W(C)-1:0]              frame;                                     \
    logic [`IDN_SLOT_W(C)-1:0]               slot;                                      \
    logic [C.page_sectors-1:0]               mask;                                      \
    logic [`IDN_DIE_W(C)-1:0]                count;                                     \
    logic                                    keep;                                      \
  } xor_cmd_t;                                                                          \
  typedef struct packed {                                                               \
    idn_enc_pkg::xor_rsp_e                   kind;                                      \
    logic [idn_enc_pkg::XOR_IDX_BITS-1:0]    idx;                                       \
    logic [`IDN_TAG_W(C)-1:0]                tag;                                       \
    idn_enc_pkg::xor_cause_e                 cause;                                     \
    logic [`IDN_DIE_W(C)-1:0]                die;                                       \
    logic [`IDN_SLOT_W(C)-1:0]               slot;                                      \
    logic [C.page_sectors-1:0]               mask;                                      \
  } xor_rsp_t;

`define IDN_TYPEDEF_ALL(C)                                                              \
  `IDN_TYPEDEF_AXI(C)                                                                   \
  `IDN_TYPEDEF_APB                                                                      \
  `IDN_TYPEDEF_BUF(C)                                                                   \
  `IDN_TYPEDEF_NAND(C)                                                                  \
  `IDN_TYPEDEF_PHY(C)                                                                   \
  `IDN_TYPEDEF_CODEC(C)                                                                 \
  `IDN_TYPEDEF_DMA(C)                                                                   \
  `IDN_TYPEDEF_XOR(C)

`endif
