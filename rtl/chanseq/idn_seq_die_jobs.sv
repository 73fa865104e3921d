// idn_seq_die_jobs: bus job requests of one die context's operation flow: which job of the
// phase engine follows what (the first job of an op, the cache read step, 3Fh, the FFh of a
// dropped program, the read after tFEAT or a suspend, the data out, the default feature
// write, the resume, the default feature write after a recovery reset), what the die is
// busy with after it (and so what follows its ready),
// whether its busy wait loads a time-out, and the feature write's kind (retry entry or
// default). A die's recovery reset after its own time-out is RESET LUN (FAh and the row)
// when asked (rst_lun_i), otherwise FFh. A suspend whose status after its busy shows the
// program or erase ended (susp_end_i) starts no read: the operation's status follows, as
// at its own ready. It also gives the busy wait's purpose as the poller and the statuses read it:
// a dropped program's waits look like the array wait after the last 15h (SR_ARDY) and a
// reset (t_rst).
// Latency: job requests are combinational from the flow's events; the busy purpose, the
// time-out load and the feature kind change the cycle after.
// Handshakes: none (one-cycle events from idn_seq_die_flow; ph_start_o to the engine).
module idn_seq_die_jobs (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Events and decisions of the operation flow
    input  logic                  op_start_i,     // an op's first job starts
    input  logic                  rst_go_i,       // the recovery reset starts
    input  logic                  rst_lun_i,      // ... as RESET LUN (FAh)
    input  logic                  rcv_feat_i,     // write the retry default after it
    input  logic                  ready_i,        // the die is ready
    input  logic                  alloc_done_i,   // the read's frames are granted
    input  logic                  do_end_i,       // the read's sectors reported
    input  logic                  resume_i,       // the preempting read is done
    input  logic                  susp_taken_i,   // the die took the suspend
    input  logic                  susp_end_i,     // ... its operation ended meanwhile
    input  logic                  ecc_ardy_i,     // dropped program: array wait
    input  logic                  ecc_ffh_i,      // dropped program: FFh
    // The operation and its cache sequence
    input  idn_enc_pkg::nand_op_e kind_i,         // kind of the op of the jobs
    input  logic                  retry_i,        // ... with retry features
    input  logic                  two_plane_i,    // the main op is two-plane
    input  logic                  prior_valid_i,  // a predecessor is pending
    input  logic                  chained_i,      // the main op is a continuation
    input  logic                  rd_seq_i,       // ... of the next page (31h)
    input  logic                  pg_cache_i,     // confirm the program with 15h
    input  logic                  cf_i,           // the program's confirm is decided
    input  logic                  cf_cache_i,     // ... 15h
    input  logic                  end_rd_i,       // 3Fh ends the read sequence
    input  logic                  end_pe_i,       // the last 15h's array wait
    // Job to the phase engine
    output logic                  ph_start_o,
    output idn_seq_pkg::seq_job_e ph_job_o,
    output idn_enc_pkg::opc_idx_e ph_sc_idx_o,
    output logic                  ph_cache_o,
    output logic                  ft_default_o,   // the feature write's kind
    // Busy wait purpose: the flow's, the poller's; time-out load; SR needed
    output idn_seq_pkg::busy_e    bp_o,
    output idn_seq_pkg::busy_e    bp_poll_o,
    output logic                  tmo_load_o,
    output logic                  need_sr_o
);

  import idn_enc_pkg::*;
  import idn_seq_pkg::*;

  busy_e bp_q;
  busy_e bp_d;
  logic  tmo_load_q;  // load the time-out when the busy wait starts
  logic  tmo_load_d;
  logic  ft_default_q;  // feature write restores the default
  logic  ft_default_d;

  // The busy waits of a dropped program, as the poller knows them: the predecessor's array
  // (SR_ARDY, as after the last 15h) and the FFh (t_rst, timeout_misc).
  always_comb begin : poll_purpose
    if (end_pe_i || ecc_ardy_i) begin
      bp_poll_o = BP_CEND;
    end else if (susp_taken_i) begin
      bp_poll_o = BP_SUSPEND;
    end else if (bp_q == BP_BUF_ARDY) begin
      bp_poll_o = BP_CEND;
    end else if (bp_q == BP_BUF_ECC) begin
      bp_poll_o = BP_RESET;
    end else begin
      bp_poll_o = bp_q;
    end
  end


  // Program and erase report the status register (a cache program's 15h only when its
  // predecessor's result is due), and so does the suspend's busy (SR_ARDY tells whether the
  // operation is suspended or ended); read and reset need only ready.
  assign need_sr_o = (bp_poll_o == BP_PE) || (bp_poll_o == BP_CEND) ||
                     (bp_poll_o == BP_SUSPEND) || ((bp_poll_o == BP_CPROG) && prior_valid_i);

  // ---------------------------------------------------------------------------------------
  // Job requests: which bus job follows what.
  // ---------------------------------------------------------------------------------------
  always_comb begin : job_request
    ph_start_o  = 1'b0;
    ph_job_o    = JOB_SINGLE;
    ph_sc_idx_o = OPC_RESET;
    ph_cache_o  = 1'b0;
    if (rst_go_i) begin
      ph_start_o  = 1'b1;
      ph_sc_idx_o = rst_lun_i ? OPC_RESET_LUN : OPC_RESET;
    end else if (op_start_i && chained_i && (kind_i == NOP_READ)) begin
      // The continuation's cache read: 31h alone for the next page, else its address.
      ph_start_o  = 1'b1;
      ph_job_o    = rd_seq_i ? JOB_SINGLE : JOB_READ;
      ph_sc_idx_o = OPC_READ_CACHE_SEQ;
      ph_cache_o  = 1'b1;
    end else if (op_start_i) begin
      ph_start_o = 1'b1;
      ph_cache_o = pg_cache_i;
      unique case (kind_i)
        NOP_READ:    ph_job_o = retry_i ? JOB_FEAT : JOB_READ;
        NOP_PROGRAM: ph_job_o = JOB_PROG;
        NOP_ERASE:   ph_job_o = JOB_ERASE;
        default:     ph_job_o = JOB_SINGLE;
      endcase
    end else if (end_rd_i) begin
      ph_start_o  = 1'b1;
      ph_sc_idx_o = OPC_READ_CACHE_END;
    end else if (ecc_ffh_i) begin
      ph_start_o  = 1'b1;
      ph_sc_idx_o = OPC_RESET;
    end else if (ready_i) begin
      unique case (bp_q)
        BP_FEAT: begin
          ph_start_o = !ft_default_q;
          ph_job_o   = JOB_READ;
        end
        BP_SUSPEND: begin
          ph_start_o = !susp_end_i;
          ph_job_o   = retry_i ? JOB_FEAT : JOB_READ;
        end
        // The retry feature back to its default after a recovery reset (the reset may
        // have left the die's read levels at their power-on values or at a retry step).
        BP_RECOVER: begin
          ph_start_o = rcv_feat_i;
          ph_job_o   = JOB_FEAT;
        end
        default: ph_start_o = 1'b0;
      endcase
    end else if (alloc_done_i) begin
      ph_start_o = 1'b1;
      ph_job_o   = JOB_DOUT;
    end else if (do_end_i) begin
      ph_start_o = retry_i;
      ph_job_o   = JOB_FEAT;
    end else if (resume_i) begin
      ph_start_o  = 1'b1;
      ph_sc_idx_o = OPC_RESUME;
    end
  end

  // The kind of feature write: the retry entry before a read, the default after it.
  always_comb begin : feature_kind
    ft_default_d = ft_default_q;
    if (op_start_i) begin
      ft_default_d = 1'b0;
    end else if (ready_i && (bp_q == BP_SUSPEND)) begin
      ft_default_d = 1'b0;
    end else if (ready_i && (bp_q == BP_RECOVER)) begin
      ft_default_d = 1'b1;
    end else if (do_end_i && retry_i) begin
      ft_default_d = 1'b1;
    end
  end

  // What the die is busy with after the job that starts, and the time-out load. A resume
  // continues the program or erase's time-out count from where the suspend left it.
  always_comb begin : busy_purpose
    bp_d       = bp_q;
    tmo_load_d = tmo_load_q;
    if (op_start_i) begin
      tmo_load_d = 1'b1;
    end
    if (ready_i && two_plane_i &&
        ((bp_q == BP_PE) || (bp_q == BP_CEND) || (bp_q == BP_BUF_ARDY) ||
         ((bp_q == BP_CPROG) && prior_valid_i) || ((bp_q == BP_SUSPEND) && susp_end_i))) begin
      bp_d       = BP_PSTAT;
      tmo_load_d = 1'b1;
    end else if (ready_i && (bp_q == BP_SUSPEND) && susp_end_i) begin
      // The program or erase ended in the suspend latency: its status was read.
      bp_d = BP_PE;
    end
    if (end_pe_i) begin
      bp_d = BP_CEND;
    end
    if (susp_taken_i) begin
      bp_d       = BP_SUSPEND;
      tmo_load_d = 1'b1;
    end
    if (ecc_ardy_i) begin
      bp_d = BP_BUF_ARDY;
    end
    // The confirm decides a program's busy purpose (the array program or the cache busy).
    if (cf_i) begin
      bp_d = cf_cache_i ? BP_CPROG : BP_PE;
    end
    if (ph_start_o) begin
      unique case (ph_job_o)
        JOB_FEAT: begin
          bp_d       = BP_FEAT;
          tmo_load_d = 1'b1;
        end
        JOB_READ:  bp_d = ph_cache_o ? BP_CACHE : BP_READ;
        JOB_PROG:  bp_d = ph_cache_o ? BP_CPROG : BP_PE;
        JOB_ERASE: bp_d = BP_PE;
        JOB_DOUT:  bp_d = bp_q;
        default: begin
          unique case (ph_sc_idx_o)
            OPC_RESUME: begin
              bp_d       = BP_PE;
              tmo_load_d = 1'b0;
            end
            OPC_READ_CACHE_SEQ, OPC_READ_CACHE_END: begin
              bp_d = BP_CACHE;
            end
            OPC_RESET: begin
              bp_d       = rst_go_i ? BP_RECOVER : (ecc_ffh_i ? BP_BUF_ECC : BP_RESET);
              tmo_load_d = 1'b1;
            end
            default: begin
              bp_d       = rst_go_i ? BP_RECOVER : BP_RESET;
              tmo_load_d = 1'b1;
            end
          endcase
        end
      endcase
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_q         <= BP_READ;
      tmo_load_q   <= 1'b0;
      ft_default_q <= 1'b0;
    end else begin
      bp_q         <= bp_d;
      tmo_load_q   <= tmo_load_d;
      ft_default_q <= ft_default_d;
    end
  end

  assign bp_o         = bp_q;
  assign tmo_load_o   = tmo_load_q;
  assign ft_default_o = ft_default_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_one_first_job :
  assert property (@(posedge clk_i) op_start_i |-> ph_start_o);
  assert_reset_lun_only_for_recovery :
  assert property (@(posedge clk_i)
    (ph_start_o && (ph_sc_idx_o == OPC_RESET_LUN)) |-> (rst_go_i && (ph_job_o == JOB_SINGLE)));
  assert_suspend_end_only_at_suspend_ready :
  assert property (@(posedge clk_i) susp_end_i |-> (ready_i && (bp_q == BP_SUSPEND)));
`endif

endmodule
