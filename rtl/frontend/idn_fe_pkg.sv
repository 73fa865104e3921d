// idn_fe_pkg: encodings internal to the front end (idn_frontend and its sub-units): the
// kinds of event that update the tag table and the event sources in front of it. The
// configuration-dependent front-end structs are built by IDN_FE_TYPEDEF in
// idn_fe_typedef.svh. Only types and constants.
package idn_fe_pkg;

  // Events into the tag-table read-modify-write pipeline.
  typedef enum logic [2:0] {
    EVT_INIT   = 3'd0,  // command accepted: progress reset, read/erase/reset scheduled
    EVT_ISSUED = 3'd1,  // program: host-to-buffer jobs issued (count) into frame
    EVT_CODEC  = 3'd2,  // codec_rsp_t: sector decoded, copied raw, or encoded
    EVT_H2B    = 3'd3,  // host-to-buffer job finished (resp)
    EVT_B2H    = 3'd4,  // buffer-to-host job finished (resp)
    EVT_DONE   = 3'd5   // nand_done_t from the die scheduler
  } fe_evt_e;

  // Entries of a table indexed by event kind.
  localparam int unsigned NUM_EVT_KINDS = 1 << $bits(fe_evt_e);

  // Event sources, one queue each in front of the tag table. SRC_CTRL must be 0: it has
  // strict priority, the others follow it in round-robin order.
  localparam int unsigned SRC_CTRL = 0;
  localparam int unsigned SRC_CODEC = 1;
  localparam int unsigned SRC_H2B = 2;
  localparam int unsigned SRC_B2H = 3;
  localparam int unsigned SRC_DONE = 4;
  localparam int unsigned NUM_SRC = 5;

  // A NAND completion that ends a read before all its sectors came out of the die: the
  // sector results still to come are the decode jobs the adapter issued (sec_jobs; none
  // for a die offline, which the operation never reached).
  function automatic logic nst_ends_read(input logic [2:0] code);
    return (code == 3'(idn_enc_pkg::NST_TIMEOUT)) || (code == 3'(idn_enc_pkg::NST_ABORTED)) ||
           (code == 3'(idn_enc_pkg::NST_FLUSHED)) || (code == 3'(idn_enc_pkg::NST_OFFLINE));
  endfunction

  // Descriptor fetch jobs in flight at most (job id carried in dma_rd_req_t.slot).
  localparam int unsigned FETCH_JOBS = 4;
  localparam int unsigned FETCH_JOB_BITS = 2;

endpackage
