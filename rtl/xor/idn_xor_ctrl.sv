// idn_xor_ctrl: stripe and rebuild state of the XOR unit. Decodes the front end's
// commands (doc/units/xor.rst, "Unit idn_xor"), keeps per open stripe its die bitmap,
// page counts, close and drop, and the frame bindings of the data pages; the rebuild
// contexts are in idn_xor_rbctx. Queues jobs for idn_xor_engine and turns their ends into
// responses.
// Latency: a command takes effect at the edge of its handshake; an immediate response
// (XRSP_ADD, a decided close without cause, a refused close or parity) is in its queue
// the cycle after; a job is in the job queue the cycle after. A job end taken in cycle t
// updates the state at that edge and its response is in the job-response queue in t+1.
// Handshakes: cmd valid/ready (cmd_ready_o from flops only: init done, room for one job
// and one immediate response); job valid/ready (the job queue's head); done valid/ready
// (ready = room in the job-response queue); rsp valid/ready (round robin between the
// immediate and the job-response queues).
module idn_xor_ctrl #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   xor_cmd_t = logic,
    parameter  type                   xor_rsp_t = logic,
    parameter  type                   xor_job_t = logic,
    localparam int unsigned           FRAMES    = idn_cfg_pkg::num_frames(CFG),
    localparam int unsigned           STRIPES   = idn_xor_pkg::stripes(CFG),
    localparam int unsigned           REBUILDS  = idn_xor_pkg::REBUILDS,
    localparam int unsigned           IDX_BITS  = idn_enc_pkg::XOR_IDX_BITS,
    localparam int unsigned           SECTORS   = CFG.page_sectors
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Accumulators cleared after reset
    input  logic                                 init_done_i,
    // Commands and responses
    input  logic                                 cmd_valid_i,
    output logic                                 cmd_ready_o,
    input  xor_cmd_t                             cmd_i,
    output logic                                 rsp_valid_o,
    input  logic                                 rsp_ready_i,
    output xor_rsp_t                             rsp_o,
    // Jobs to the engine, and their ends (XRSP_TAKEN after an absorb, then job.rsp)
    output logic                                 job_valid_o,
    input  logic                                 job_ready_i,
    output xor_job_t                             job_o,
    input  logic                                 done_valid_i,
    output logic                                 done_ready_o,
    input  idn_enc_pkg::xor_rsp_e                done_kind_i,
    input  xor_job_t                             done_job_i,
    input  logic                                 done_ecc_i,
    input  logic                                 done_wrote_i,
    // Sectors that failed, per rebuild context (the engine skips their read-out)
    output logic                  [ SECTORS-1:0] failed_o        [REBUILDS],
    // Frame bindings of the data pages
    output logic                  [  FRAMES-1:0] fr_bound_o,
    output logic                  [IDX_BITS-1:0] fr_stripe_o     [  FRAMES],
    // Status
    output logic                  [ STRIPES-1:0] stripe_open_o,
    output logic                  [ STRIPES-1:0] stripe_closing_o,
    output logic                  [ STRIPES-1:0] stripe_broken_o,
    output logic                  [REBUILDS-1:0] rebuild_busy_o,
    output logic                                 parity_done_o,
    output logic                                 sector_rebuilt_o,
    output logic                                 err_o
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  localparam int unsigned DIES = num_dies(CFG);
  localparam int unsigned DIE_BITS = die_bits(CFG);
  localparam int unsigned SEC_BITS = sector_bits(CFG);
  localparam int unsigned FRAME_BITS = frame_bits(CFG);
  localparam int unsigned TAG_BITS = tag_bits(CFG);
  localparam int unsigned MAX_PAGES = DIES - 1;  // data pages of a stripe at most
  localparam int unsigned SIDX_BITS = clog2_min1(STRIPES);  // index of the stripe arrays
  localparam int unsigned RIDX_BITS = clog2_min1(REBUILDS);  // index of the context arrays
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned IMM_DEPTH = 4;
  localparam int unsigned JRSP_DEPTH = 2;
  localparam int unsigned JOB_CNT_BITS = $clog2(JOB_DEPTH + 1);
  localparam int unsigned IMM_CNT_BITS = $clog2(IMM_DEPTH + 1);
  localparam int unsigned JRSP_CNT_BITS = $clog2(JRSP_DEPTH + 1);

  if (!idn_xor_pkg::xor_cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_xor_ctrl: invalid configuration");
  end
  if ($bits(
          xor_cmd_t
      ) <= 1 || $bits(
          xor_rsp_t
      ) <= 1 || $bits(
          xor_job_t
      ) <= 1) begin : gen_type_check
    $error("idn_xor_ctrl: xor_cmd_t, xor_rsp_t and xor_job_t must be overridden");
  end

  // Stripe states: FREE (nothing), OPEN (pages or a close), READY (close decided without
  // cause, waiting for XCMD_PARITY or XCMD_DROP), BUSY (a job that frees it is queued).
  typedef enum logic [1:0] {
    SS_FREE  = 2'd0,
    SS_OPEN  = 2'd1,
    SS_READY = 2'd2,
    SS_BUSY  = 2'd3
  } stripe_state_e;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  stripe_state_e                     st_state_q      [STRIPES];
  logic          [         DIES-1:0] st_dies_q       [STRIPES];
  logic          [     DIE_BITS-1:0] st_pages_q      [STRIPES];
  logic          [     DIE_BITS-1:0] st_bound_q      [STRIPES];
  logic          [      STRIPES-1:0] st_close_q;
  logic          [      STRIPES-1:0] st_drop_q;
  logic          [      STRIPES-1:0] st_broken_q;
  logic          [     DIE_BITS-1:0] st_count_q      [STRIPES];
  logic          [     DIE_BITS-1:0] st_pdie_q       [STRIPES];
  logic          [     TAG_BITS-1:0] st_ctag_q       [STRIPES];
  logic          [     TAG_BITS-1:0] st_dtag_q       [STRIPES];

  logic          [       FRAMES-1:0] fr_bound_q;
  logic          [     IDX_BITS-1:0] fr_stripe_q     [ FRAMES];


  // ---------------------------------------------------------------------------------------
  // Queues: jobs, immediate responses, job responses; the two response queues merge.
  // ---------------------------------------------------------------------------------------
  logic                              cmd_fire;
  logic                              job_push;
  xor_job_t                          job_new;
  logic                              job_push_ready;
  logic          [ JOB_CNT_BITS-1:0] job_count;
  logic                              imm_push;
  xor_rsp_t                          imm_new;
  logic                              imm_push_ready;
  logic          [ IMM_CNT_BITS-1:0] imm_count;
  logic                              jrsp_push;
  xor_rsp_t                          jrsp_new;
  logic                              jrsp_push_ready;
  logic          [JRSP_CNT_BITS-1:0] jrsp_count;
  logic          [              1:0] q_valid;
  logic          [              1:0] q_ready;
  xor_rsp_t                          q_data          [      2];
  logic                              rsp_idx;

  // A command may push one job (XCMD_RB_MEMBER's absorb and read-out are one job) and one
  // immediate response; the counts are registered, so the ready comes from flops.
  assign cmd_ready_o = init_done_i && (32'(job_count) < JOB_DEPTH) &&
                       (32'(imm_count) < IMM_DEPTH);
  assign cmd_fire    = cmd_valid_i && cmd_ready_o;

  idn_fifo_sync #(
      .T    (xor_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_push),
      .in_ready_o (job_push_ready),
      .in_data_i  (job_new),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (job_o),
      .count_o    (job_count)
  );

  idn_fifo_sync #(
      .T    (xor_rsp_t),
      .DEPTH(IMM_DEPTH)
  ) u_imm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (imm_push),
      .in_ready_o (imm_push_ready),
      .in_data_i  (imm_new),
      .out_valid_o(q_valid[0]),
      .out_ready_i(q_ready[0]),
      .out_data_o (q_data[0]),
      .count_o    (imm_count)
  );

  idn_fifo_sync #(
      .T    (xor_rsp_t),
      .DEPTH(JRSP_DEPTH)
  ) u_jrsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (jrsp_push),
      .in_ready_o (jrsp_push_ready),
      .in_data_i  (jrsp_new),
      .out_valid_o(q_valid[1]),
      .out_ready_i(q_ready[1]),
      .out_data_o (q_data[1]),
      .count_o    (jrsp_count)
  );

  idn_stream_arb #(
      .T(xor_rsp_t),
      .N(2)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (q_valid),
      .in_ready_o (q_ready),
      .in_data_i  (q_data),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .out_idx_o  (rsp_idx)
  );

  // ---------------------------------------------------------------------------------------
  // Command decode: the addressed stripe or context and the checks.
  // ---------------------------------------------------------------------------------------
  logic                           is_add;
  logic                           is_add_end;
  logic                           is_close;
  logic                           is_parity;
  logic                           is_drop;
  logic                           is_rb_start;
  logic                           is_rb_member;
  logic                           is_rb_fail;
  logic                           is_rb_end;
  logic          [  IDX_BITS-1:0] c_idx;
  logic          [ SIDX_BITS-1:0] c_sidx;
  logic          [ RIDX_BITS-1:0] c_ridx;
  logic          [FRAME_BITS-1:0] c_frame;
  logic          [  SEC_BITS-1:0] c_sector;
  stripe_state_e                  c_state;
  logic                           c_busy_or_ready;
  xor_cause_e                     add_cause;

  assign is_add          = cmd_fire && (cmd_i.kind == XCMD_ADD);
  assign is_add_end      = cmd_fire && (cmd_i.kind == XCMD_ADD_END);
  assign is_close        = cmd_fire && (cmd_i.kind == XCMD_CLOSE);
  assign is_parity       = cmd_fire && (cmd_i.kind == XCMD_PARITY);
  assign is_drop         = cmd_fire && (cmd_i.kind == XCMD_DROP);
  assign is_rb_start     = cmd_fire && (cmd_i.kind == XCMD_RB_START);
  assign is_rb_member    = cmd_fire && (cmd_i.kind == XCMD_RB_MEMBER);
  assign is_rb_fail      = cmd_fire && (cmd_i.kind == XCMD_RB_FAIL);
  assign is_rb_end       = cmd_fire && (cmd_i.kind == XCMD_RB_END);

  assign c_idx           = cmd_i.idx;
  assign c_sidx          = SIDX_BITS'(cmd_i.idx);
  assign c_ridx          = RIDX_BITS'(cmd_i.idx);
  assign c_frame         = cmd_i.frame;
  assign c_sector        = SEC_BITS'(cmd_i.slot);
  assign c_state         = st_state_q[c_sidx];
  assign c_busy_or_ready = (c_state == SS_READY) || (c_state == SS_BUSY);

  always_comb begin
    add_cause = XE_NONE;
    if (st_drop_q[c_sidx]) begin
      add_cause = XE_DROPPED;
    end else if (c_busy_or_ready || (32'(st_pages_q[c_sidx]) >= MAX_PAGES) ||
                 (st_close_q[c_sidx] && (st_pages_q[c_sidx] >= st_count_q[c_sidx]))) begin
      add_cause = XE_COUNT;
    end else if (st_dies_q[c_sidx][cmd_i.die]) begin
      add_cause = XE_DUP_DIE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stripe of the command after its own effect, and the decision of a close or a drop.
  // ---------------------------------------------------------------------------------------
  logic       [DIE_BITS-1:0] n_pages;
  logic       [DIE_BITS-1:0] n_bound;
  logic                      n_close;
  logic                      n_drop;
  logic                      n_broken;
  logic       [DIE_BITS-1:0] n_count;
  logic       [DIE_BITS-1:0] n_pdie;
  logic                      close_second;
  logic                      stripe_cmd;
  logic                      drop_decide;
  logic                      drop_queued;
  logic                      close_decide;
  xor_cause_e                close_cause;

  assign close_second = is_close && (st_close_q[c_sidx] || c_busy_or_ready);
  assign stripe_cmd   = is_add_end || (is_close && !close_second) || is_drop;

  always_comb begin
    n_pages  = st_pages_q[c_sidx];
    n_bound  = st_bound_q[c_sidx];
    n_close  = st_close_q[c_sidx];
    n_drop   = st_drop_q[c_sidx];
    n_broken = st_broken_q[c_sidx];
    n_count  = st_count_q[c_sidx];
    n_pdie   = st_pdie_q[c_sidx];
    if (is_add_end) begin
      n_bound = st_bound_q[c_sidx] - 1'b1;
      if (!cmd_i.keep) begin
        n_broken = 1'b1;
      end
    end
    if (is_close && !close_second) begin
      n_close = 1'b1;
      n_count = cmd_i.count;
      n_pdie  = cmd_i.die;
    end
    if (is_drop && (c_state != SS_BUSY)) begin
      n_drop = 1'b1;
    end
  end

  // A drop of a busy stripe (its read-out or clear is queued) is answered by a job of its
  // own behind it; a drop of a free stripe at once by an empty job.
  assign drop_queued = is_drop && ((c_state == SS_BUSY) || (c_state == SS_FREE));
  assign drop_decide  = stripe_cmd && !drop_queued && n_drop && (n_bound == '0) &&
                        (c_state != SS_BUSY);
  assign close_decide = stripe_cmd && !drop_decide && !drop_queued && n_close &&
                        (c_state == SS_OPEN || c_state == SS_FREE) && (n_bound == '0) &&
                        (n_pages >= n_count);

  always_comb begin
    if (n_broken) begin
      close_cause = XE_BROKEN;
    end else if (n_pages > n_count) begin
      close_cause = XE_COUNT;
    end else if (st_dies_q[c_sidx][n_pdie]) begin
      close_cause = XE_DUP_DIE;
    end else begin
      close_cause = XE_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rebuild context of the command: the member's sector count.
  // ---------------------------------------------------------------------------------------
  logic                  rb_sector_full;
  logic [FRAME_BITS-1:0] rb_frame;
  logic [   SECTORS-1:0] rb_partial;
  logic                  rb_ecc_fail;
  logic [   SECTORS-1:0] rb_end_mask;
  logic [  DIE_BITS-1:0] rb_end_die;
  logic                  rb_end_ecc;

  // ---------------------------------------------------------------------------------------
  // Job of the command.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    job_push      = 1'b0;
    job_new       = '0;
    job_new.idx   = c_idx;
    job_new.tag   = cmd_i.tag;
    job_new.cause = XE_NONE;
    job_new.entry = $bits(job_new.entry)'(c_idx);
    job_new.meta  = 1'b1;
    job_new.mask  = '1;
    if (is_parity && (c_state == SS_READY)) begin
      job_push      = 1'b1;
      job_new.out   = 1'b1;
      job_new.write = 1'b1;
      job_new.frame = c_frame;
      job_new.free  = 1'b1;
      job_new.rsp   = XRSP_PARITY;
    end else if (drop_queued) begin
      job_push     = 1'b1;
      job_new.out  = 1'b1;
      job_new.mask = '0;
      job_new.rsp  = XRSP_DROP;
    end else if (drop_decide) begin
      job_push     = 1'b1;
      job_new.out  = 1'b1;
      job_new.free = 1'b1;
      job_new.rsp  = XRSP_DROP;
      job_new.tag  = is_drop ? cmd_i.tag : st_dtag_q[c_sidx];
    end else if (close_decide && (close_cause != XE_NONE)) begin
      job_push      = 1'b1;
      job_new.out   = 1'b1;
      job_new.free  = 1'b1;
      job_new.rsp   = XRSP_READY;
      job_new.cause = close_cause;
      job_new.tag   = is_close ? cmd_i.tag : st_ctag_q[c_sidx];
    end else if (is_rb_member) begin
      job_push            = 1'b1;
      job_new.entry       = $bits(job_new.entry)'(STRIPES + 32'(c_idx));
      job_new.meta        = 1'b0;
      job_new.absorb      = 1'b1;
      job_new.slot        = cmd_i.slot;
      job_new.die         = cmd_i.die;
      job_new.out         = rb_sector_full;
      job_new.write       = 1'b1;
      job_new.skip_failed = 1'b1;
      job_new.frame       = rb_frame;
      job_new.mask        = SECTORS'(1) << c_sector;
      job_new.rsp         = XRSP_SECTOR;
    end else if (is_rb_end) begin
      job_push      = 1'b1;
      job_new.entry = $bits(job_new.entry)'(STRIPES + 32'(c_idx));
      job_new.meta  = 1'b0;
      job_new.out   = 1'b1;
      job_new.rsp   = XRSP_RB_END;
      job_new.mask  = rb_partial;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Immediate response of the command.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    imm_push      = 1'b0;
    imm_new       = '0;
    imm_new.idx   = c_idx;
    imm_new.tag   = cmd_i.tag;
    imm_new.cause = XE_NONE;
    if (is_add) begin
      imm_push      = 1'b1;
      imm_new.kind  = XRSP_ADD;
      imm_new.cause = add_cause;
    end else if (close_second) begin
      imm_push      = 1'b1;
      imm_new.kind  = XRSP_READY;
      imm_new.cause = XE_COUNT;
    end else if (close_decide && (close_cause == XE_NONE)) begin
      imm_push     = 1'b1;
      imm_new.kind = XRSP_READY;
      imm_new.tag  = is_close ? cmd_i.tag : st_ctag_q[c_sidx];
    end else if (is_parity && (c_state != SS_READY)) begin
      imm_push      = 1'b1;
      imm_new.kind  = XRSP_PARITY;
      imm_new.cause = XE_COUNT;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job ends: responses, and the state they change.
  // ---------------------------------------------------------------------------------------
  logic                 done_fire;
  logic                 done_taken;
  logic                 done_final;
  logic                 done_is_rb;
  logic [ IDX_BITS-1:0] d_idx;
  logic [SIDX_BITS-1:0] d_sidx;
  logic [RIDX_BITS-1:0] d_ridx;
  logic [ SEC_BITS-1:0] d_sector;
  logic                 done_free;
  logic                 done_rb_end;

  assign done_ready_o = jrsp_push_ready;
  assign done_fire    = done_valid_i && done_ready_o;
  assign done_taken   = done_fire && (done_kind_i == XRSP_TAKEN);
  assign done_final   = done_fire && (done_kind_i != XRSP_TAKEN);
  assign d_idx        = done_job_i.idx;
  assign d_sidx       = SIDX_BITS'(done_job_i.idx);
  assign d_ridx       = RIDX_BITS'(done_job_i.idx);
  assign d_sector     = SEC_BITS'(done_job_i.slot);
  assign done_is_rb   = 32'(done_job_i.entry) >= STRIPES;
  assign done_free    = done_final && done_job_i.free;
  assign done_rb_end  = done_final && (done_kind_i == XRSP_RB_END);

  always_comb begin
    jrsp_push      = 1'b0;
    jrsp_new       = '0;
    jrsp_new.kind  = done_kind_i;
    jrsp_new.idx   = d_idx;
    jrsp_new.tag   = done_job_i.tag;
    jrsp_new.cause = done_job_i.cause;
    jrsp_new.slot  = done_job_i.slot;
    if (done_taken) begin
      jrsp_push = 1'b1;
      if (done_ecc_i) begin
        jrsp_new.cause = XE_BUF_ECC;
      end
    end else if (done_final && (done_kind_i == XRSP_SECTOR)) begin
      // A read-out skipped because its sector failed gives no response.
      jrsp_push     = done_wrote_i;
      jrsp_new.slot = {done_job_i.frame, d_sector};
    end else if (done_rb_end) begin
      jrsp_push      = 1'b1;
      jrsp_new.die   = rb_end_die;
      jrsp_new.mask  = rb_end_mask;
      jrsp_new.cause = rb_end_ecc ? XE_BUF_ECC : XE_NONE;
    end else if (done_final) begin
      jrsp_push = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stripe state. A job end that frees a stripe overrides; commands on a busy stripe do
  // not change it (they are refused or answered by a job of their own).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_close_q  <= '0;
      st_drop_q   <= '0;
      st_broken_q <= '0;
      for (int unsigned s = 0; s < STRIPES; s++) begin
        st_state_q[s] <= SS_FREE;
        st_dies_q[s]  <= '0;
        st_pages_q[s] <= '0;
        st_bound_q[s] <= '0;
        st_count_q[s] <= '0;
        st_pdie_q[s]  <= '0;
        st_ctag_q[s]  <= '0;
        st_dtag_q[s]  <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < STRIPES; s++) begin
        if (done_free && !done_is_rb && (32'(d_idx) == s)) begin
          st_state_q[s]  <= SS_FREE;
          st_dies_q[s]   <= '0;
          st_pages_q[s]  <= '0;
          st_bound_q[s]  <= '0;
          st_close_q[s]  <= 1'b0;
          st_drop_q[s]   <= 1'b0;
          st_broken_q[s] <= 1'b0;
        end else if (32'(c_idx) == s) begin
          if (is_add && (add_cause == XE_NONE)) begin
            st_state_q[s]           <= SS_OPEN;
            st_dies_q[s][cmd_i.die] <= 1'b1;
            st_pages_q[s]           <= st_pages_q[s] + 1'b1;
            st_bound_q[s]           <= st_bound_q[s] + 1'b1;
          end
          if (stripe_cmd && !drop_queued) begin
            st_bound_q[s]  <= n_bound;
            st_broken_q[s] <= n_broken;
            st_drop_q[s]   <= n_drop;
            st_close_q[s]  <= n_close && !close_decide;
            st_count_q[s]  <= n_count;
            st_pdie_q[s]   <= n_pdie;
            if (is_close && !close_second) begin
              st_ctag_q[s] <= cmd_i.tag;
            end
            if (is_drop) begin
              st_dtag_q[s] <= cmd_i.tag;
            end
            if (drop_decide || (close_decide && (close_cause != XE_NONE))) begin
              st_state_q[s] <= SS_BUSY;
            end else if (close_decide) begin
              st_state_q[s] <= SS_READY;
            end else if (is_close && !close_second && (c_state == SS_FREE)) begin
              st_state_q[s] <= SS_OPEN;
            end
          end
          if (is_parity && (c_state == SS_READY)) begin
            st_state_q[s] <= SS_BUSY;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frame bindings.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_bound_q <= '0;
      for (int unsigned f = 0; f < FRAMES; f++) begin
        fr_stripe_q[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < FRAMES; f++) begin
        if (32'(c_frame) == f) begin
          if (is_add && (add_cause == XE_NONE)) begin
            fr_bound_q[f]  <= 1'b1;
            fr_stripe_q[f] <= c_idx;
          end else if (is_add_end) begin
            fr_bound_q[f] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rebuild contexts.
  // ---------------------------------------------------------------------------------------
  assign rb_ecc_fail = done_is_rb && done_taken && done_ecc_i;

  idn_xor_rbctx #(
      .CFG(CFG)
  ) u_rbctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (is_rb_start),
      .member_i     (is_rb_member),
      .fail_i       (is_rb_fail),
      .end_i        (is_rb_end),
      .cmd_ctx_i    (c_ridx),
      .cmd_frame_i  (c_frame),
      .cmd_mask_i   (cmd_i.mask),
      .cmd_count_i  (cmd_i.count),
      .cmd_die_i    (cmd_i.die),
      .cmd_sector_i (c_sector),
      .sector_full_o(rb_sector_full),
      .frame_o      (rb_frame),
      .partial_o    (rb_partial),
      .ecc_fail_i   (rb_ecc_fail),
      .end_done_i   (done_rb_end && done_is_rb),
      .done_ctx_i   (d_ridx),
      .done_sector_i(d_sector),
      .done_die_i   (done_job_i.die),
      .end_mask_o   (rb_end_mask),
      .end_die_o    (rb_end_die),
      .end_ecc_o    (rb_end_ecc),
      .failed_o     (failed_o),
      .busy_o       (rebuild_busy_o)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < STRIPES; s++) begin
      stripe_open_o[s] = (st_state_q[s] != SS_FREE);
    end
    for (int unsigned f = 0; f < FRAMES; f++) begin
      fr_stripe_o[f] = fr_stripe_q[f];
    end
  end

  // Fields of a job end that only the engine uses, and the job-response queue's count.
  logic unused_done_fields;
  assign unused_done_fields = ^{done_job_i, jrsp_count};

  assign stripe_closing_o   = st_close_q;
  assign stripe_broken_o    = st_broken_q;
  assign fr_bound_o         = fr_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_done_o    <= 1'b0;
      sector_rebuilt_o <= 1'b0;
      err_o            <= 1'b0;
    end else begin
      parity_done_o <= done_final && (done_kind_i == XRSP_PARITY);
      sector_rebuilt_o <= done_final && (done_kind_i == XRSP_SECTOR) && done_wrote_i;
      err_o            <= (imm_push && (imm_new.cause != XE_NONE)) ||
                          (jrsp_push && (jrsp_new.cause != XE_NONE));
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_cmd_valid_held_until_ready :
  assert property (@(posedge clk_i) (cmd_valid_i && !cmd_ready_o) |=> cmd_valid_i);
  assert_cmd_stable_until_ready :
  assert property (@(posedge clk_i) (cmd_valid_i && !cmd_ready_o) |=> $stable(cmd_i));
  assert_rsp_held_until_ready :
  assert property (@(posedge clk_i) (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(
      rsp_o
  )));
  assert_stripe_index_in_range :
  assert property (@(posedge clk_i)
    (cmd_fire && (cmd_i.kind inside {XCMD_ADD, XCMD_ADD_END, XCMD_CLOSE, XCMD_PARITY,
                                     XCMD_DROP})) |-> (32'(c_idx) < STRIPES));
  assert_add_frame_not_bound :
  assert property (@(posedge clk_i) is_add |-> !fr_bound_q[c_frame]);
  assert_add_end_of_bound_frame :
  assert property (@(posedge clk_i)
    is_add_end |-> (fr_bound_q[c_frame] && (fr_stripe_q[c_frame] == c_idx) &&
                    (st_bound_q[c_sidx] != '0) && (c_state == SS_OPEN)));
  assert_close_count_not_zero :
  assert property (@(posedge clk_i) is_close |-> (cmd_i.count != '0));
  assert_job_push_has_room :
  assert property (@(posedge clk_i) job_push |-> job_push_ready);
  assert_imm_push_has_room :
  assert property (@(posedge clk_i) imm_push |-> imm_push_ready);
  assert_stripe_freed_only_when_busy :
  assert property (@(posedge clk_i) (done_free && !done_is_rb) |-> (st_state_q[d_sidx] == SS_BUSY));
  assert_die_bitmap_counts_pages :
  assert property (@(posedge clk_i) ($countones(st_dies_q[c_sidx]) == 32'(st_pages_q[c_sidx])));
  assert_bound_within_pages :
  assert property (@(posedge clk_i) st_bound_q[c_sidx] <= st_pages_q[c_sidx]);
  assert_frame_of_free_stripe_not_bound :
  assert property (@(posedge clk_i)
    (fr_bound_q[c_frame]) |-> (st_state_q[SIDX_BITS'(fr_stripe_q[c_frame])] == SS_OPEN));
  assert_rsp_from_a_queue :
  assert property (@(posedge clk_i) rsp_valid_o |-> q_valid[rsp_idx]);
`endif

endmodule
