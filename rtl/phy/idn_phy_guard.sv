// idn_phy_guard: bounded waits and flush control of the PHY adapter. Two progress watchdogs
// run on the adapter's waits: read bytes strobed but not yet received (a status byte or
// the data bytes of a POP_DOUT), and transmit credits held by the PHY. Each counts the
// cycles without progress and expires at timeout_i (timeout_misc) cycles: the guard then
// raises PEV_TIMEOUT with the waiting op's die and tag and holds stop_o until a flush. A
// flush (flush_i, a level held until flush_done_o) stops the adapter and runs four steps,
// each bounded by timeout_i cycles without progress counted from the step's start (both
// watchdogs restart as the flush begins): (1) every transmit credit back (else the count
// is resynchronized) and the strobed bytes (given up after RX_QUIET cycles without a
// byte, counted once every credit is back); (2) the receive stream and the reported
// sectors' jobs drain into the codec; (3) the codec's flush request (strm_flush_o, level)
// until its acknowledge (codec_ack_i); (4) with the request still high the stream queue is
// dropped (queue_drop_o) and the jobs left go to the codec, answered without records,
// until the buffer port and the queues are idle; then flush_done_o until flush_i falls. An
// expired wait does not stop the flush: flush_timeout_o pulses once at flush_done_o. After
// an expired step (4) the request stays high and the jobs left go on to the codec (the
// tail, hold_dout_o: no data-out starts meanwhile), so no reported sector's job is dropped.
// Latency: expiry to evt_valid_o 1 cycle; the event is held until evt_ack_i. flush_i to
// flushing_o and stop_o 1 cycle (no combinational path from flush_i to an output).
module idn_phy_guard #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   phy_evt_t = logic,
    localparam int unsigned           NB_BITS   = $clog2(CFG.dq_beats + 1),
    localparam int unsigned           LDIE_W    = idn_cfg_pkg::ldie_bits(CFG),
    localparam int unsigned           TAG_W     = idn_cfg_pkg::tag_bits(CFG)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Registers
    input  logic     [       31:0] timeout_i,
    // Flush from the sequencer
    input  logic                   flush_i,
    output logic                   flush_done_o,
    output logic                   flush_timeout_o,
    // Flush agreed with the codec: request (level) and acknowledge
    output logic                   strm_flush_o,
    input  logic                   codec_ack_i,
    output logic                   queue_drop_o,
    output logic                   hold_dout_o,
    // Adapter control
    output logic                   stop_o,
    output logic                   flushing_o,
    output logic                   credit_resync_o,
    // Transmit side: strobed bytes, credits and the op in execution
    input  logic     [NB_BITS-1:0] strobe_bytes_i,
    input  logic                   credit_give_i,
    input  logic                   credits_full_i,
    input  logic     [ LDIE_W-1:0] tx_die_i,
    input  logic     [  TAG_W-1:0] tx_tag_i,
    // Receive side: bytes received, the data-out context
    input  logic     [NB_BITS-1:0] rx_bytes_i,
    input  logic                   rx_dout_i,
    input  logic     [ LDIE_W-1:0] rx_die_i,
    input  logic     [  TAG_W-1:0] rx_tag_i,
    // Drain state of the adapter: stream queue empty, stream or job or buffer progress,
    // nothing left but jobs (buffer side idle), nothing left at all
    input  logic                   strm_empty_i,
    input  logic                   progress_i,
    input  logic                   buf_idle_i,
    input  logic                   idle_i,
    // Time-out event
    output logic                   evt_valid_o,
    input  logic                   evt_ack_i,
    output phy_evt_t               evt_o
);

  localparam int unsigned CNT_BITS = 32;
  localparam int unsigned OB_BITS = 16;
  // Cycles without a byte after which a flush stops waiting for strobed bytes: longer than
  // the PHY's fixed receive latency and any pause inside a data phase.
  localparam int unsigned RX_QUIET = 64;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_phy_guard: invalid configuration");
  end
  if ($bits(phy_evt_t) <= 1) begin : gen_evt_type_check
    $error("idn_phy_guard: phy_evt_t must be overridden");
  end

  typedef enum logic [2:0] {
    FL_RUN,    // no flush
    FL_DRAIN,  // credits and strobed bytes
    FL_CODEC,  // receive stream and jobs into the codec
    FL_REQ,    // codec flush request, waiting for the acknowledge
    FL_FIN,    // queues dropped, buffer port draining
    FL_DONE    // flush_done_o until flush_i falls
  } flush_state_e;

  flush_state_e                state_q;
  logic                        stop_q;
  logic         [ OB_BITS-1:0] obytes_q;
  logic         [CNT_BITS-1:0] byte_wait_q;
  logic         [CNT_BITS-1:0] credit_wait_q;
  logic                        byte_expired;
  logic                        credit_expired;
  logic                        expire;
  logic                        byte_progress;
  logic                        bytes_settled;
  logic                        credits_settled;
  logic                        flush_start;
  logic                        byte_hold;
  logic         [CNT_BITS-1:0] fl_wait_q;
  logic                        fl_expired;
  logic                        fl_tmo_q;
  logic                        fl_tmo_set;
  logic                        flush_timeout_q;
  logic                        fl_step;
  logic                        fin_idle;
  logic                        tail_q;
  logic                        evt_valid_q;
  phy_evt_t                    evt_q;
  phy_evt_t                    evt_d;

  // ---------------------------------------------------------------------------------------
  // Strobed bytes not yet received. Bytes arrive only after their strobe entry is played.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obytes_q <= '0;
    end else if (state_q == FL_DRAIN && credits_settled && !bytes_settled &&
                 32'(byte_wait_q) >= RX_QUIET) begin
      obytes_q <= '0;
    end else begin
      obytes_q <= obytes_q + OB_BITS'(strobe_bytes_i) - OB_BITS'(rx_bytes_i);
    end
  end

  assign byte_progress = (rx_bytes_i != '0);

  // ---------------------------------------------------------------------------------------
  // Watchdogs: cycles without progress on each wait. Both restart in the cycle the flush
  // begins (flush_i in FL_RUN): each wait of the flush counts from its own start, so a
  // watchdog that expired and started the flush does not end the flush's wait at once (a
  // credit count set back to full while the PHY still holds entries would then be raised
  // past the PHY FIFO's depth by their credits). In the flush the byte watchdog also holds
  // at zero until every credit is back: a strobed byte comes only after its entry plays.
  // ---------------------------------------------------------------------------------------
  assign flush_start = (state_q == FL_RUN) && flush_i;
  assign byte_hold = (state_q == FL_DRAIN) && !credits_settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_wait_q <= '0;
    end else if (byte_progress || obytes_q == '0 || flush_start || byte_hold) begin
      byte_wait_q <= '0;
    end else if (byte_wait_q != '1) begin
      byte_wait_q <= byte_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_wait_q <= '0;
    end else if (credit_give_i || credits_full_i || credit_resync_o || flush_start) begin
      credit_wait_q <= '0;
    end else if (credit_wait_q != '1) begin
      credit_wait_q <= credit_wait_q + 1'b1;
    end
  end

  assign byte_expired   = (obytes_q != '0) && (byte_wait_q >= timeout_i);
  assign credit_expired = !credits_full_i && (credit_wait_q >= timeout_i);
  assign expire         = (state_q == FL_RUN) && !stop_q && (byte_expired || credit_expired);

  // ---------------------------------------------------------------------------------------
  // Time-out event: the op whose bytes are missing (the data-out context, else the status
  // op still in execution) or, for credits, the op in execution.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    evt_d                                        = '0;
    evt_d.kind                                   = idn_enc_pkg::PEV_TIMEOUT;
    evt_d.data[idn_enc_pkg::PEV_DATA_BYTES_OWED] = byte_expired;
    if (byte_expired && rx_dout_i) begin
      evt_d.die = rx_die_i;
      evt_d.tag = rx_tag_i;
    end else begin
      evt_d.die = tx_die_i;
      evt_d.tag = tx_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q      <= 1'b0;
      evt_valid_q <= 1'b0;
    end else if (state_q == FL_DONE && !flush_i) begin
      stop_q      <= 1'b0;
      evt_valid_q <= 1'b0;
    end else if (flush_i) begin
      evt_valid_q <= 1'b0;
    end else if (expire) begin
      stop_q      <= 1'b1;
      evt_valid_q <= 1'b1;
    end else if (evt_ack_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (expire) begin
      evt_q <= evt_d;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------------------
  // Flush: credits and strobed bytes, the drain into the codec, the codec's flush, then the
  // rest of the adapter.
  // ---------------------------------------------------------------------------------------
  assign credits_settled = credits_full_i;
  assign bytes_settled = (obytes_q == '0);
  assign credit_resync_o = (state_q == FL_DRAIN) && credit_expired;

  // Cycles without progress in the drain and in the end, and without the acknowledge in
  // the request.
  assign fin_idle = buf_idle_i && strm_empty_i && idle_i;
  assign fl_expired = (fl_wait_q >= timeout_i);
  assign fl_step = ((state_q == FL_DRAIN) && credits_settled && bytes_settled) ||
                   ((state_q == FL_CODEC) && ((strm_empty_i && idle_i) || fl_expired)) ||
                   ((state_q == FL_REQ) && (codec_ack_i || fl_expired)) ||
                   ((state_q == FL_FIN) && (fin_idle || fl_expired));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_wait_q <= '0;
    end else if (fl_step || progress_i || !(state_q inside {FL_CODEC, FL_REQ, FL_FIN})) begin
      fl_wait_q <= '0;
    end else if (fl_wait_q != '1) begin
      fl_wait_q <= fl_wait_q + 1'b1;
    end
  end

  // A wait given up: the credits resynchronized, the drain, the acknowledge or the end
  // expired.
  assign fl_tmo_set = credit_resync_o ||
                      ((state_q == FL_CODEC) && !(strm_empty_i && idle_i) && fl_expired) ||
                      ((state_q == FL_REQ) && !codec_ack_i && fl_expired) ||
                      ((state_q == FL_FIN) && !fin_idle && fl_expired);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FL_RUN;
    end else begin
      unique case (state_q)
        FL_RUN: begin
          if (flush_i) begin
            state_q <= FL_DRAIN;
          end
        end
        FL_DRAIN: begin
          if (fl_step) begin
            state_q <= FL_CODEC;
          end
        end
        FL_CODEC: begin
          if (fl_step) begin
            state_q <= FL_REQ;
          end
        end
        FL_REQ: begin
          if (fl_step) begin
            state_q <= FL_FIN;
          end
        end
        FL_FIN: begin
          if (fl_step) begin
            state_q <= FL_DONE;
          end
        end
        FL_DONE: begin
          if (!flush_i) begin
            state_q <= FL_RUN;
          end
        end
        default: begin
          state_q <= FL_RUN;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_tmo_q        <= 1'b0;
      flush_timeout_q <= 1'b0;
    end else begin
      flush_timeout_q <= 1'b0;
      if (state_q == FL_RUN) begin
        fl_tmo_q <= 1'b0;
      end else if (fl_tmo_set) begin
        fl_tmo_q <= 1'b1;
      end
      if ((state_q == FL_FIN) && fl_step) begin
        flush_timeout_q <= fl_tmo_q || fl_tmo_set;
      end
    end
  end

  // Tail of an expired end step: the jobs still queued (the codec's response path did not
  // take them within timeout_i) go on to the codec after flush_done_o, with the request
  // still high, so each is answered as a flush answer and none is dropped. The receive
  // side starts no data-out until they have gone: a new sector's records would otherwise
  // meet a job of the old numbering.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else if (fin_idle) begin
      tail_q <= 1'b0;
    end else if ((state_q == FL_FIN) && fl_expired) begin
      tail_q <= 1'b1;
    end
  end

  // The request stays high in FL_FIN (and in the tail): the codec answers the jobs still
  // queued (after an expired drain) without pairing them, so every reported sector gets
  // its response; no job of a reported sector is ever dropped.
  assign strm_flush_o    = (state_q inside {FL_REQ, FL_FIN}) || tail_q;
  assign queue_drop_o    = (state_q == FL_FIN) || tail_q;
  assign hold_dout_o     = tail_q;
  assign flush_timeout_o = flush_timeout_q;
  assign flush_done_o    = (state_q == FL_DONE);
  assign stop_o          = stop_q || flushing_o;

  // flushing_o is flush_i one cycle later (state_q leaves FL_RUN the cycle after flush_i
  // rises and returns to it the cycle after flush_i falls), so no path runs from flush_i
  // to the adapter's outputs (pop_ready_o through the transmit side). In the flush's first
  // cycle (flush_i high, state_q still FL_RUN) the adapter is already stopped: the
  // sequencer raises flush_i only for a channel reset, which only a PEV_TIMEOUT starts, and
  // the expiry that raised the event set stop_q in the same cycle; stop_q falls only at the
  // end of a flush. So in that cycle no op is taken (pop_ready_o low: an op the sequencer
  // still offers from its output register waits one cycle and is then taken and dropped),
  // no entry is written and no strobe starts; the adapter's event register takes flush_i
  // itself, so no event leaves from flush_i on.
  assign flushing_o      = (state_q != FL_RUN);

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_bytes_not_unrequested :
  assert property (@(posedge clk_i) OB_BITS'(rx_bytes_i) <= obytes_q);
  assert_no_strobe_while_stopped :
  assert property (@(posedge clk_i) stop_o |-> (strobe_bytes_i == '0));
  assert_flush_held_until_done :
  assert property (@(posedge clk_i) (state_q == FL_DRAIN) |-> flush_i);
  // A flush starts only on an adapter stopped by its time-out, so its first cycle, before
  // flushing_o, takes no op and writes no entry.
  assert_flush_starts_stopped :
  assert property (@(posedge clk_i) flush_start |-> (stop_q && stop_o));
  assert_flushing_follows_flush :
  assert property (@(posedge clk_i) flush_i |=> flushing_o);
  assert_evt_held_until_ack :
  assert property (@(posedge clk_i)
    (evt_valid_o && !evt_ack_i && !flush_i) |=> (evt_valid_o && $stable(
      evt_o
  )));
  assert_codec_request_only_in_flush :
  assert property (@(posedge clk_i) strm_flush_o |-> (flushing_o || tail_q));
  // The tail holds only jobs and buffer accesses of the flush: no new data-out meanwhile.
  assert_tail_only_after_expired_end :
  assert property (@(posedge clk_i) $rose(tail_q) |-> $past(state_q == FL_FIN && fl_expired));
  assert_flush_timeout_at_done :
  assert property (@(posedge clk_i) flush_timeout_o |-> flush_done_o);
  // The flush's waits start from zero, so a time-out that started the flush never expires
  // the flush's credit wait in its first cycle.
  assert_flush_waits_restart :
  assert property (@(posedge clk_i) flush_start |=> (credit_wait_q == '0 && byte_wait_q == '0));
  assert_no_resync_at_flush_start :
  assert property (@(posedge clk_i) ($past(flush_start) && timeout_i != '0) |-> !credit_resync_o);
  assert_drain_bounded :
  assert property (@(posedge clk_i)
    (state_q inside {FL_CODEC, FL_REQ, FL_FIN}) |-> fl_wait_q <= timeout_i);
`endif

endmodule
