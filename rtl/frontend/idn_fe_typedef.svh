// idn_fe_typedef.svh: structs internal to the front end, built from one configuration.
// idn_frontend writes `IDN_FE_TYPEDEF(CFG) once and passes the types to its sub-units as
// type parameters. Needs idn_fe_pkg and idn_enc_pkg compiled first.
`ifndef IDN_FE_TYPEDEF_SVH
`define IDN_FE_TYPEDEF_SVH

// Sector counters: 0 .. page_sectors.
`define IDN_FE_CNT_W(C) idn_cfg_pkg::clog2_min1(C.page_sectors + 1)

`define IDN_FE_TYPEDEF(C)                                                               \
  typedef struct packed {                                                               \
    logic [idn_cfg_pkg::RING_IDX_BITS-1:0]     index;                                   \
    logic [1:0]                                ring;                                    \
    idn_enc_pkg::desc_t                        desc;                                    \
  } fe_stage_t;                                                                         \
  typedef struct packed {                                                               \
    idn_fe_pkg::fe_evt_e                       kind;                                    \
    logic [`IDN_TAG_W(C)-1:0]                  tag;                                     \
    logic [`IDN_SLOT_W(C)-1:0]                 slot;                                    \
    idn_enc_pkg::codec_mode_e                  mode;                                    \
    logic [2:0]                                code;                                    \
    logic [1:0]                                resp;                                    \
    logic                                      timeout;                                 \
    logic                                      buf_ecc;                                 \
    logic [7:0]                                corrected;                               \
    logic [`IDN_FE_CNT_W(C)-1:0]               count;                                   \
    logic [`IDN_FRAME_W(C)-1:0]                frame;                                   \
    logic                                      frame_valid;                             \
    logic [1:0]                                plane_fail;                              \
    logic                                      late;                                    \
    logic                                      read_sent;                               \
  } fe_evt_t;                                                                           \
  typedef struct packed {                                                               \
    idn_enc_pkg::sg_seg_t [idn_cfg_pkg::SG_SEGMENTS-1:0] sg;                            \
    logic [31:0]                               user_meta;                               \
    logic [`IDN_DIE_W(C)-1:0]                  die;                                     \
    logic [`IDN_BLK_W(C)-1:0]                  block;                                   \
    logic [`IDN_PG_W(C)-1:0]                   page;                                    \
    logic [C.page_sectors-1:0]                 mask;                                    \
    logic [idn_cfg_pkg::T_BITS-1:0]            t;                                       \
    logic                                      raw;                                     \
    logic                                      meta_en;                                 \
    idn_enc_pkg::nand_op_e                     op;                                      \
    logic [3:0]                                retry_max;                               \
    logic [3:0]                                retry_first;                             \
    logic [1:0]                                ring;                                    \
    logic [idn_cfg_pkg::RING_IDX_BITS-1:0]     desc_index;                              \
  } fe_static_t;                                                                        \
  typedef struct packed {                                                               \
    logic                                      active;                                  \
    idn_enc_pkg::nand_op_e                     op;                                      \
    logic                                      issue_open;                              \
    logic                                      sched_sent;                              \
    logic                                      done_seen;                               \
    idn_enc_pkg::nand_status_e                 nst;                                     \
    logic                                      frame_valid;                             \
    logic [`IDN_FRAME_W(C)-1:0]                frame;                                   \
    logic [`IDN_FE_CNT_W(C)-1:0]               sec_left;                                \
    logic [`IDN_FE_CNT_W(C)-1:0]               att_cnt;                                 \
    logic [`IDN_FE_CNT_W(C):0]                 copy_out;                                \
    logic [`IDN_FE_CNT_W(C)-1:0]               fail_cnt;                                \
    logic [C.page_sectors-1:0]                 failed;                                  \
    logic [C.page_sectors-1:0]                 erased;                                  \
    logic                                      uncorr;                                  \
    logic                                      crc_err;                                 \
    logic                                      buf_ecc;                                 \
    logic                                      pair_err;                                \
    logic                                      flush_cut;                               \
    logic                                      axi_err;                                 \
    logic                                      axi_timeout;                             \
    logic [1:0]                                plane_fail;                              \
    logic                                      late;                                    \
    logic [7:0]                                max_corr;                                \
    logic [15:0]                               total_corr;                              \
    logic [3:0]                                retries;                                 \
    logic                                      retry_open;                              \
    logic [C.page_sectors-1:0]                 delivered;                               \
    logic [3:0]                                reissues;                                \
  } fe_prog_t;

`endif
