// idn_xor_engine: runs the jobs of the XOR unit one at a time, in queue order, on the
// unit's buffer port and port B of the two accumulator RAMs.
// Absorb: reads words 0 .. XW-1 of the job's slot (at most AB_DEPTH reads outstanding,
// the room of its receive queue, since buffer responses cannot be stalled), masks the
// bytes past the metadata in the last word, and accumulates each word into the job's
// entry; ends with XRSP_TAKEN (ecc set if a word had ecc_err) once the last word has
// entered the accumulate pipeline.
// Read-out: for each sector of the mask, lowest first: with meta, reads and clears the
// sector's address record first; then reads and clears words 0 .. XW-1 of the entry (the
// address record XORed into words DW ..), and with write sends each word to the buffer
// at slot {frame, sector} (at most OUT_DEPTH words between the RAM and the buffer port).
// A sector that failed (skip_failed) is cleared without writing. Ends with the job's
// response kind once the last buffer write is accepted.
// Latency: a job starts the cycle after the previous one's end is taken; a sector read-out
// costs XW cycles plus 3 (plus 4 for the address record) without port contention.
// Handshakes: job valid/ready; done valid/ready (payload stable while valid); the RAM
// ports valid/ready; buffer port valid/ready, read responses without ready.
module idn_xor_engine #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type xor_job_t = logic,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    localparam int unsigned REBUILDS = idn_xor_pkg::REBUILDS,
    localparam int unsigned SECTORS = CFG.page_sectors,
    localparam int unsigned DATA_BITS = CFG.axi_data_bits,
    localparam int unsigned ACC_BITS = idn_cfg_pkg::clog2_min1(idn_xor_pkg::acc_words(CFG)),
    localparam int unsigned META_BITS = idn_cfg_pkg::clog2_min1(idn_xor_pkg::meta_words(CFG)),
    localparam int unsigned META_WIDTH = 8 * CFG.meta_bytes
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Jobs
    input  logic                                   job_valid_i,
    output logic                                   job_ready_o,
    input  xor_job_t                               job_i,
    // Job ends
    output logic                                   done_valid_o,
    input  logic                                   done_ready_i,
    output idn_enc_pkg::xor_rsp_e                  done_kind_o,
    output xor_job_t                               done_job_o,
    output logic                                   done_ecc_o,
    output logic                                   done_wrote_o,
    // Sectors that failed, per rebuild context
    input  logic                  [   SECTORS-1:0] failed_i       [REBUILDS],
    // Accumulator RAM, port B
    output logic                                   acc_valid_o,
    input  logic                                   acc_ready_i,
    output logic                                   acc_clear_o,
    output logic                  [  ACC_BITS-1:0] acc_addr_o,
    output logic                  [ DATA_BITS-1:0] acc_data_o,
    input  logic                                   acc_rd_valid_i,
    input  logic                  [ DATA_BITS-1:0] acc_rd_data_i,
    // Address-record RAM, port B (read-out only)
    output logic                                   meta_valid_o,
    input  logic                                   meta_ready_i,
    output logic                  [ META_BITS-1:0] meta_addr_o,
    input  logic                                   meta_rd_valid_i,
    input  logic                  [META_WIDTH-1:0] meta_rd_data_i,
    // Buffer port
    output logic                                   buf_req_valid_o,
    input  logic                                   buf_req_ready_i,
    output buf_req_t                               buf_req_o,
    input  logic                                   buf_rsp_valid_i,
    input  buf_rsp_t                               buf_rsp_i
);

  import idn_cfg_pkg::*;
  import idn_enc_pkg::*;

  localparam int unsigned XW = idn_xor_pkg::xor_words(CFG);
  localparam int unsigned DW = idn_xor_pkg::data_words(CFG);
  localparam int unsigned MW = XW - DW;  // words that hold metadata
  localparam int unsigned EW = idn_xor_pkg::entry_words(CFG);
  localparam int unsigned STRIPES = idn_xor_pkg::stripes(CFG);
  localparam int unsigned SEC_BITS = sector_bits(CFG);
  localparam int unsigned WORD_BITS = word_bits(CFG);
  localparam int unsigned SLOT_BITS = slot_bits(CFG);
  localparam int unsigned XW_BITS = $clog2(XW + 1);
  localparam int unsigned AB_DEPTH = 6;  // absorb receive queue: reads outstanding at most
  // Read-out words between the RAM and the buffer port at most (issued and not returned,
  // plus queued): at one word per cycle three are in the accumulate pipeline (its read-out
  // latency) and one is queued, so a read-out issues every cycle while the buffer port
  // takes a word per cycle.
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned AB_CNT_BITS = $clog2(AB_DEPTH + 1);
  localparam int unsigned OUT_CNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RB_BITS = clog2_min1(REBUILDS);

  if (!idn_xor_pkg::xor_cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_xor_engine: invalid configuration");
  end
  if ($bits(
          xor_job_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1) begin : gen_type_check
    $error("idn_xor_engine: xor_job_t, buf_req_t and buf_rsp_t must be overridden");
  end
  if (MW * DATA_BITS < META_WIDTH) begin : gen_meta_check
    $error("idn_xor_engine: the metadata words do not hold the address record");
  end

  // Bytes of the last covered word that hold data or metadata; the rest is masked.
  localparam logic [DATA_BITS-1:0] LAST_MASK = DATA_BITS'(idn_xor_pkg::last_word_mask(CFG));

  typedef enum logic [3:0] {
    E_IDLE      = 4'd0,
    E_AB        = 4'd1,  // absorb: buffer reads and accumulates
    E_AB_DONE   = 4'd2,  // absorb end offered (XRSP_TAKEN)
    E_SEC       = 4'd3,  // read-out: next sector of the mask
    E_META      = 4'd4,  // read-out: address record read issued
    E_META_WAIT = 4'd5,  // read-out: address record on its way
    E_WORDS     = 4'd6,  // read-out: words of the sector
    E_DRAIN     = 4'd7,  // read-out: last buffer writes
    E_DONE      = 4'd8   // job end offered
  } state_e;

  typedef logic [DATA_BITS-1:0] ab_word_t;

  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    logic [WORD_BITS-1:0] word;
    logic [DATA_BITS-1:0] data;
  } out_word_t;

  state_e                       state_q;
  state_e                       state_d;
  xor_job_t                     job_q;
  logic      [     SECTORS-1:0] rem_q;
  logic      [    SEC_BITS-1:0] sec_q;
  logic      [    ACC_BITS-1:0] base_q;
  logic                         write_q;
  logic                         wrote_q;
  logic                         ecc_q;
  logic      [     XW_BITS-1:0] issue_q;  // words issued (reads or read-outs)
  logic      [     XW_BITS-1:0] ret_q;  // buffer responses or RAM read-outs back
  logic      [     XW_BITS-1:0] acc_q;  // absorbed words accepted by the RAM
  logic      [  META_WIDTH-1:0] meta_q;

  logic                         job_fire;
  logic                         done_fire;
  logic                         buf_fire;
  logic                         acc_fire;
  logic                         meta_fire;
  logic      [     SECTORS-1:0] sec_onehot;
  logic      [    SEC_BITS-1:0] sec_next;
  logic      [    SEC_BITS-1:0] job_sector;
  logic      [    ACC_BITS-1:0] base_job;
  logic      [    ACC_BITS-1:0] base_sec;
  logic      [     RB_BITS-1:0] rb_idx;
  logic                         sec_failed;

  // Absorb receive queue and read-out queue.
  logic                         ab_push;
  ab_word_t                     ab_in;
  logic                         ab_valid;
  logic                         ab_pop;
  ab_word_t                     ab_head;
  logic      [ AB_CNT_BITS-1:0] ab_count;
  logic                         ab_in_ready;
  logic      [     XW_BITS-1:0] ab_inflight;
  logic                         out_push;
  out_word_t                    out_in;
  logic                         out_valid;
  logic                         out_pop;
  out_word_t                    out_head;
  logic      [OUT_CNT_BITS-1:0] out_count;
  logic                         out_in_ready;
  logic      [     XW_BITS-1:0] out_pending;

  assign job_ready_o = (state_q == E_IDLE);
  assign job_fire = job_valid_i && job_ready_o;
  assign done_fire = done_valid_o && done_ready_i;
  assign buf_fire = buf_req_valid_o && buf_req_ready_i;
  assign acc_fire = acc_valid_o && acc_ready_i;
  assign meta_fire = meta_valid_o && meta_ready_i;

  // ---------------------------------------------------------------------------------------
  // Addresses: entry * EW + sector * XW (constant multiplies), then + word.
  // ---------------------------------------------------------------------------------------
  assign job_sector = SEC_BITS'(job_i.slot);
  assign base_job = ACC_BITS'(job_i.entry) * ACC_BITS'(EW) + ACC_BITS'(job_sector) * ACC_BITS'(XW);
  assign sec_onehot = rem_q & (~rem_q + 1'b1);

  always_comb begin
    sec_next = '0;
    for (int unsigned k = 0; k < SECTORS; k++) begin
      sec_next |= sec_onehot[k] ? SEC_BITS'(k) : '0;
    end
  end

  assign base_sec   = ACC_BITS'(job_q.entry) * ACC_BITS'(EW) + ACC_BITS'(sec_next) * ACC_BITS'(XW);
  assign rb_idx     = RB_BITS'(job_q.idx);
  assign sec_failed = job_q.skip_failed && ((failed_i[rb_idx] & sec_onehot) != '0);

  // ---------------------------------------------------------------------------------------
  // State machine: next state.
  // ---------------------------------------------------------------------------------------
  logic ab_last_acc;
  logic rd_last_ret;

  assign ab_last_acc = acc_fire && (32'(acc_q) == XW - 1);
  assign rd_last_ret = acc_rd_valid_i && (32'(ret_q) == XW - 1);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      E_IDLE: begin
        if (job_fire) begin
          if (job_i.absorb) begin
            state_d = E_AB;
          end else if (job_i.out) begin
            state_d = E_SEC;
          end else begin
            state_d = E_DONE;
          end
        end
      end
      E_AB: begin
        if (ab_last_acc) begin
          state_d = E_AB_DONE;
        end
      end
      E_AB_DONE: begin
        if (done_fire) begin
          state_d = job_q.out ? E_SEC : E_IDLE;
        end
      end
      E_SEC: begin
        if (rem_q == '0) begin
          state_d = E_DRAIN;
        end else if (job_q.meta) begin
          state_d = E_META;
        end else begin
          state_d = E_WORDS;
        end
      end
      E_META: begin
        if (meta_fire) begin
          state_d = E_META_WAIT;
        end
      end
      E_META_WAIT: begin
        if (meta_rd_valid_i) begin
          state_d = E_WORDS;
        end
      end
      E_WORDS: begin
        if (rd_last_ret) begin
          state_d = E_SEC;
        end
      end
      E_DRAIN: begin
        if ((out_count == '0) && !out_push) begin
          state_d = E_DONE;
        end
      end
      E_DONE: begin
        if (done_fire) begin
          state_d = E_IDLE;
        end
      end
      default: state_d = E_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= E_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job registers and counters (control, reset).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q   <= '0;
      rem_q   <= '0;
      sec_q   <= '0;
      base_q  <= '0;
      write_q <= 1'b0;
      wrote_q <= 1'b0;
      ecc_q   <= 1'b0;
      issue_q <= '0;
      ret_q   <= '0;
      acc_q   <= '0;
    end else begin
      if (job_fire) begin
        job_q   <= job_i;
        rem_q   <= job_i.mask;
        base_q  <= base_job;
        wrote_q <= 1'b0;
        ecc_q   <= 1'b0;
        issue_q <= '0;
        ret_q   <= '0;
        acc_q   <= '0;
      end else if (state_q == E_SEC && (rem_q != '0)) begin
        rem_q   <= rem_q & ~sec_onehot;
        sec_q   <= sec_next;
        base_q  <= base_sec;
        write_q <= job_q.write && !sec_failed;
        issue_q <= '0;
        ret_q   <= '0;
      end else begin
        if (buf_fire && !buf_req_o.we) begin
          issue_q <= issue_q + 1'b1;
        end
        if ((state_q == E_WORDS) && acc_fire) begin
          issue_q <= issue_q + 1'b1;
        end
        if (buf_rsp_valid_i || ((state_q == E_WORDS) && acc_rd_valid_i)) begin
          ret_q <= ret_q + 1'b1;
        end
        if ((state_q == E_AB) && acc_fire) begin
          acc_q <= acc_q + 1'b1;
        end
        if (ab_push && buf_rsp_i.ecc_err) begin
          ecc_q <= 1'b1;
        end
        if (out_push) begin
          wrote_q <= 1'b1;
        end
      end
    end
  end

  // The address record of the sector being read out (datapath).
  always_ff @(posedge clk_i) begin
    if ((state_q == E_META_WAIT) && meta_rd_valid_i) begin
      meta_q <= meta_rd_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Absorb: buffer reads within the receive queue's room, responses into the queue, the
  // queue's head into the accumulator. Reads in flight plus queued words never grow while
  // a read waits, so a read once offered stays offered.
  // ---------------------------------------------------------------------------------------
  assign ab_inflight = issue_q - ret_q;
  assign ab_push     = buf_rsp_valid_i;

  assign ab_in       = (32'(ret_q) == XW - 1) ? (buf_rsp_i.rdata & LAST_MASK) : buf_rsp_i.rdata;

  idn_fifo_sync #(
      .T    (ab_word_t),
      .DEPTH(AB_DEPTH)
  ) u_ab_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ab_push),
      .in_ready_o (ab_in_ready),
      .in_data_i  (ab_in),
      .out_valid_o(ab_valid),
      .out_ready_i(ab_pop),
      .out_data_o (ab_head),
      .count_o    (ab_count)
  );

  assign ab_pop = (state_q == E_AB) && acc_ready_i && ab_valid;

  // ---------------------------------------------------------------------------------------
  // Read-out: RAM read-outs within the output queue's room (when writing), each returned
  // word with its address record into the output queue.
  // ---------------------------------------------------------------------------------------
  logic [MW*DATA_BITS-1:0] meta_words;
  logic [   DATA_BITS-1:0] ret_meta;

  assign meta_words  = (MW * DATA_BITS)'(meta_q);
  assign out_pending = issue_q - ret_q;

  always_comb begin
    ret_meta = '0;
    for (int unsigned j = 0; j < MW; j++) begin
      if (job_q.meta && (32'(ret_q) == DW + j)) begin
        ret_meta = meta_words[j*DATA_BITS+:DATA_BITS];
      end
    end
  end

  assign out_push = (state_q == E_WORDS) && acc_rd_valid_i && write_q;

  always_comb begin
    out_in.slot = SLOT_BITS'({job_q.frame, sec_q});
    out_in.word = WORD_BITS'(ret_q);
    out_in.data = acc_rd_data_i ^ ret_meta;
  end

  idn_fifo_sync #(
      .T    (out_word_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------------------
  // Port outputs.
  // ---------------------------------------------------------------------------------------
  logic ab_read_ok;
  logic rd_issue_ok;

  assign ab_read_ok  = (state_q == E_AB) && (32'(issue_q) < XW) &&
                       (32'(ab_inflight) + 32'(ab_count) < AB_DEPTH);
  assign rd_issue_ok = (state_q == E_WORDS) && (32'(issue_q) < XW) &&
                       (!write_q || (32'(out_pending) + 32'(out_count) < OUT_DEPTH));

  always_comb begin
    buf_req_o = '0;
    if (state_q == E_AB) begin
      buf_req_valid_o = ab_read_ok;
      buf_req_o.we    = 1'b0;
      buf_req_o.slot  = job_q.slot;
      buf_req_o.word  = WORD_BITS'(issue_q);
    end else begin
      buf_req_valid_o = out_valid;
      buf_req_o.we    = 1'b1;
      buf_req_o.slot  = out_head.slot;
      buf_req_o.word  = out_head.word;
      buf_req_o.wdata = out_head.data;
    end
  end

  assign out_pop = (state_q != E_AB) && out_valid && buf_req_ready_i;

  always_comb begin
    if (state_q == E_AB) begin
      acc_valid_o = ab_valid;
      acc_clear_o = 1'b0;
      acc_addr_o  = base_q + ACC_BITS'(acc_q);
      acc_data_o  = ab_head;
    end else begin
      acc_valid_o = rd_issue_ok;
      acc_clear_o = 1'b1;
      acc_addr_o  = base_q + ACC_BITS'(issue_q);
      acc_data_o  = '0;
    end
  end

  assign meta_valid_o = (state_q == E_META);
  assign meta_addr_o  = META_BITS'(job_q.entry) * META_BITS'(SECTORS) + META_BITS'(sec_q);

  assign done_valid_o = (state_q == E_AB_DONE) || (state_q == E_DONE);
  assign done_kind_o  = (state_q == E_AB_DONE) ? XRSP_TAKEN : job_q.rsp;
  assign done_job_o   = job_q;
  assign done_ecc_o   = ecc_q;
  assign done_wrote_o = wrote_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_buf_rsp_only_for_absorb_reads :
  assert property (@(posedge clk_i) buf_rsp_valid_i |-> ((state_q == E_AB) && (ab_inflight != '0)));
  assert_ab_queue_never_overflows :
  assert property (@(posedge clk_i) ab_push |-> ab_in_ready);
  assert_out_queue_never_overflows :
  assert property (@(posedge clk_i) out_push |-> out_in_ready);
  assert_readout_only_in_words :
  assert property (@(posedge clk_i) acc_rd_valid_i |-> (state_q == E_WORDS));
  assert_meta_readout_only_when_waiting :
  assert property (@(posedge clk_i) meta_rd_valid_i |-> (state_q == E_META_WAIT));
  assert_buf_req_held_until_ready :
  assert property (@(posedge clk_i)
    (buf_req_valid_o && !buf_req_ready_i) |=> (buf_req_valid_o && $stable(
      buf_req_o
  )));
  assert_acc_held_until_ready :
  assert property (@(posedge clk_i) (acc_valid_o && !acc_ready_i) |=> (acc_valid_o && $stable(
      acc_addr_o
  )));
  assert_done_held_until_ready :
  assert property (@(posedge clk_i) (done_valid_o && !done_ready_i) |=> (done_valid_o && $stable(
      done_kind_o
  )));
  assert_job_sector_slot_matches_mask :
  assert property (@(posedge clk_i)
    (job_fire && job_i.absorb && job_i.out) |-> (job_i.mask == (SECTORS'(1) << job_sector)));
  assert_meta_only_for_stripes :
  assert property (@(posedge clk_i) (job_fire && job_i.meta) |-> (32'(job_i.entry) < STRIPES));
  assert_out_drained_before_absorb :
  assert property (@(posedge clk_i) (state_q == E_AB) |-> !out_valid);
`endif

endmodule
