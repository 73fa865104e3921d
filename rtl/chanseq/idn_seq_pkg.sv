// idn_seq_pkg: encodings shared by the units of the channel sequencer.
package idn_seq_pkg;

  // Bus jobs that the operation flow of a die context hands to its phase engine.
  typedef enum logic [2:0] {
    JOB_FEAT,    // set features (retry entry or default), t_feat, CE off
    JOB_READ,    // page read command (two-plane: 32h, t_dbsy, plane 1), t_wb, CE off
    JOB_SINGLE,  // one command (reset, suspend, resume), t_wb, CE off
    JOB_DOUT,    // data out of every sector of the read, one data phase per plane
    JOB_PROG,    // program data in of both planes and the confirm, t_wb, CE off
    JOB_ERASE    // erase of both planes and the confirm, t_wb, CE off
  } seq_job_e;

endpackage
