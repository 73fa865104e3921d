// idn_xor_typedef.svh: the internal job struct of the XOR unit, built from one
// configuration. idn_xor writes `IDN_XOR_TYPEDEF(CFG) once and passes xor_job_t to
// idn_xor_ctrl and idn_xor_engine as a type parameter.
// A job runs an absorb (read the words of slot and XOR them into entry; response
// XRSP_TAKEN), then, with out, a read-out of the sectors of mask (written into
// {frame, sector} when write; the address records added when meta; skipped for a sector
// that failed when skip_failed), ending with the response rsp. free: its end frees the
// stripe idx. Every other field is returned with the responses.
`ifndef IDN_XOR_TYPEDEF_SVH
`define IDN_XOR_TYPEDEF_SVH

`define IDN_XOR_TYPEDEF(C)                                                              \
  typedef struct packed {                                                               \
    logic                                    absorb;                                    \
    logic                                    out;                                       \
    logic                                    write;                                     \
    logic                                    meta;                                      \
    logic                                    skip_failed;                               \
    logic                                    free;                                      \
    logic [idn_xor_pkg::entry_bits(C)-1:0]   entry;                                     \
    logic [`IDN_SLOT_W(C)-1:0]               slot;                                      \
    logic [`IDN_FRAME_W(C)-1:0]              frame;                                     \
    logic [C.page_sectors-1:0]               mask;                                      \
    logic [`IDN_DIE_W(C)-1:0]                die;                                       \
    idn_enc_pkg::xor_rsp_e                   rsp;                                       \
    idn_enc_pkg::xor_cause_e                 cause;                                     \
    logic [idn_enc_pkg::XOR_IDX_BITS-1:0]    idx;                                       \
    logic [`IDN_TAG_W(C)-1:0]                tag;                                       \
  } xor_job_t;

`endif
