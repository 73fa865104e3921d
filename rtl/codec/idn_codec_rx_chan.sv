// idn_codec_rx_chan: receive side of one channel in the codec. Takes the PHY adapter's
// receive stream (descrambled groups of dq_beats bytes, first and last group of each sector
// marked, the sector's t and decode flag on every group), cuts it into lane words (byte 0
// of the codeword first, little-endian as in a buffer word), counts the lane words of each
// decode sector, zeroes the bits past the codeword in its final lane word and drops the
// words after it and every word of a raw sector. The lane words go to the channel's state
// bank in its syndrome lane. The CRC-32 of the data words and the received metadata and CRC
// field give the sector's check data (chk), computed 2 cycles after the last metadata word
// is taken by the lane and pushed when the sector's final word is taken, so the check
// queue holds only sectors whose syndromes the lane will produce. The sector's sequence
// number (rx_strm_t.seq) goes with its lane words and its check data.
// Flush (flush_i, a level): while it is high every group of the stream is taken and
// dropped, no lane word leaves, and the partial sector (gearbox, lane-word register, check
// data in work) and every queued check record are dropped.
// Latency: a register slice on the stream, then a group taken from it in cycle k is in the
// lane-word register at the next edge (the gearbox is combinational from the slice).
// Throughput: one group per cycle when a group holds at most one lane word; one lane word
// per cycle otherwise. A data word of the next sector waits while this sector's check data
// is pending (it restarts the CRC register).
// Handshakes: valid/ready on the stream, the lane words and the check data.
module idn_codec_rx_chan #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   rx_strm_t = logic
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Receive stream from the PHY adapter
    input  logic                                    strm_valid_i,
    output logic                                    strm_ready_o,
    input  rx_strm_t                                strm_i,
    // Flush of the channel: drop the partial sector and the queued check records (level)
    input  logic                                    flush_i,
    // Lane words to the channel's state bank
    output logic                                    lw_valid_o,
    input  logic                                    lw_ready_i,
    output logic     [           CFG.lane_bits-1:0] lw_data_o,
    output logic                                    lw_first_o,
    output logic                                    lw_last_o,
    output logic     [     idn_cfg_pkg::T_BITS-1:0] lw_t_o,
    output logic     [idn_cfg_pkg::RX_SEQ_BITS-1:0] lw_seq_o,
    // Check data of each decode sector and its sequence number
    output logic                                    chk_valid_o,
    input  logic                                    chk_ready_i,
    output logic     [                        31:0] chk_crc_calc_o,
    output logic     [                        31:0] chk_crc_stored_o,
    output logic     [idn_cfg_pkg::RX_SEQ_BITS-1:0] chk_seq_o
);

  import idn_bch_tables_pkg::*;

  localparam int unsigned GF_M = CFG.gf_m;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned T_BITS = idn_cfg_pkg::T_BITS;
  localparam int unsigned SEQ_W = idn_cfg_pkg::RX_SEQ_BITS;
  localparam int unsigned CRC_BITS = 8 * idn_cfg_pkg::CRC_BYTES;
  localparam int unsigned LANE = CFG.lane_bits;
  localparam int unsigned LANE_B = LANE / 8;
  localparam int unsigned GROUP_BITS = CFG.dq_beats * idn_cfg_pkg::DQ_BITS;
  localparam bit GROUP_FITS = (GROUP_BITS <= LANE);  // a group holds at most one lane word
  localparam int unsigned GPW = GROUP_FITS ? LANE / GROUP_BITS : 1;  // groups per lane word
  localparam int unsigned WPG = GROUP_FITS ? 1 : GROUP_BITS / LANE;  // lane words per group
  localparam int unsigned ACC_N = (GPW > 1) ? GPW - 1 : 1;
  localparam int unsigned GC_W = idn_cfg_pkg::clog2_min1(GPW);
  localparam int unsigned SUB_W = idn_cfg_pkg::clog2_min1(WPG);
  localparam int unsigned META_W = 8 * CFG.meta_bytes;
  localparam int unsigned TAIL_W = META_W + CRC_BITS;  // metadata and CRC field
  localparam int unsigned DATA_LW = CFG.sector_bytes / LANE_B;
  localparam int unsigned TAIL_LW = TAIL_W / LANE;
  localparam int unsigned MSG_LW = DATA_LW + TAIL_LW;
  localparam int unsigned PW_MAX = (idn_cfg_pkg::parity_bits(T_MAX, GF_M) + LANE - 1) / LANE;
  localparam int unsigned LW_W = $clog2(MSG_LW + PW_MAX + 1);
  localparam int unsigned PW_W = $clog2(PW_MAX + 1);
  localparam int unsigned LBIT_W = $clog2(LANE + 1);
  localparam int unsigned TI_W = idn_cfg_pkg::clog2_min1(TAIL_LW);
  localparam int unsigned CHK_DEPTH = 2;
  localparam bit IS_M14 = (GF_M == GF_M_M14);
  localparam logic [CRC_BITS-1:0] CRC_INIT = '1;

  // A register slice on the stream: the adapter's stream queue pop sees a ready from a
  // flop, not the chain through the lane's bank grant and the gearbox. A flush empties it.
  logic     slc_valid;
  logic     slc_ready;
  rx_strm_t slc;

  idn_stream_reg #(
      .T(rx_strm_t)
  ) u_strm_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (strm_valid_i),
      .in_ready_o (strm_ready_o),
      .in_data_i  (strm_i),
      .out_valid_o(slc_valid),
      .out_ready_i(slc_ready),
      .out_data_o (slc)
  );

  // ---------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------
  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_codec_rx_chan: invalid configuration");
  end
  if ($bits(rx_strm_t) <= 1) begin : gen_type_check
    $error("idn_codec_rx_chan: rx_strm_t must be overridden");
  end
  if ((GROUP_FITS && (LANE % GROUP_BITS) != 0) || (!GROUP_FITS && (GROUP_BITS % LANE) != 0) ||
      (TAIL_W % LANE) != 0 || META_W < LANE || (CFG.sector_bytes % LANE_B) != 0)
  begin : gen_layout_check
    $error("idn_codec_rx_chan: groups, lane words and the sector layout do not fit");
  end

  // Parity word count and bits used in the final word, per t (constant tables).
  function automatic logic [T_MAX:0][PW_W-1:0] words_table();
    logic [T_MAX:0][PW_W-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = PW_W'(IS_M14 ? PAR_WORDS_M14[t] : PAR_WORDS_M13[(t<=T_MAX_M13)?t : 0]);
    end
    return tab;
  endfunction

  function automatic logic [T_MAX:0][LBIT_W-1:0] last_table();
    logic [T_MAX:0][LBIT_W-1:0] tab;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      tab[t] = LBIT_W'(IS_M14 ? PAR_LAST_M14[t] : PAR_LAST_M13[(t<=T_MAX_M13)?t : 0]);
    end
    return tab;
  endfunction

  localparam logic [T_MAX:0][PW_W-1:0] WORDS_TAB = words_table();
  localparam logic [T_MAX:0][LBIT_W-1:0] LAST_TAB = last_table();

  // Serial position (0 = first) of lane-word bit b: byte b/8, bit 7 - b%8.
  function automatic int unsigned serial_pos(input int unsigned b);
    return 8 * (b / 8) + 7 - (b % 8);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Gearbox: stream groups to lane words. gb_first marks the word that holds the sector's
  // first group, gb_end the word that holds its last group.
  // ---------------------------------------------------------------------------------------
  logic            gb_valid;
  logic            gb_take;
  logic [LANE-1:0] gb_data;
  logic            gb_first;
  logic            gb_end;

  if (GROUP_FITS) begin : gen_gather
    logic [GROUP_BITS-1:0] acc_q       [ACC_N];
    logic [      GC_W-1:0] acc_cnt_q;
    logic                  acc_first_q;
    logic [      GC_W-1:0] cnt_eff;
    logic                  completes;
    logic                  acc_take;

    // A first group starts a new lane word whatever was gathered before it.
    assign cnt_eff   = slc.first ? '0 : acc_cnt_q;
    assign completes = (32'(cnt_eff) == GPW - 1) || slc.last;
    assign gb_valid  = slc_valid && completes;
    assign gb_first  = (cnt_eff == '0) ? slc.first : acc_first_q;
    assign gb_end    = slc.last;
    assign acc_take  = slc_valid && !completes && !flush_i;
    assign slc_ready = !completes || gb_take || flush_i;

    always_comb begin
      gb_data = '0;
      for (int unsigned k = 0; k < GPW; k++) begin
        if (k < 32'(cnt_eff)) begin
          gb_data[k*GROUP_BITS+:GROUP_BITS] = acc_q[(k<ACC_N)?k : 0];
        end else if (k == 32'(cnt_eff)) begin
          gb_data[k*GROUP_BITS+:GROUP_BITS] = slc.data;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_cnt_q   <= '0;
        acc_first_q <= 1'b0;
      end else if (flush_i) begin
        acc_cnt_q <= '0;
      end else if (acc_take) begin
        acc_cnt_q <= cnt_eff + 1'b1;
        if (cnt_eff == '0) begin
          acc_first_q <= slc.first;
        end
      end else if (gb_valid && gb_take) begin
        acc_cnt_q <= '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (acc_take) begin
        acc_q[(32'(cnt_eff)<ACC_N)?cnt_eff : 0] <= slc.data;
      end
    end
  end else begin : gen_split
    logic [     SUB_W-1:0] sub_q;
    logic                  sub_final;
    logic [GROUP_BITS-1:0] group_bits;

    assign group_bits = slc.data;

    assign sub_final  = (32'(sub_q) == WPG - 1);
    assign gb_valid   = slc_valid;
    assign gb_data    = group_bits[sub_q*LANE+:LANE];
    assign gb_first   = slc.first && (sub_q == '0);
    assign gb_end     = slc.last && sub_final;
    assign slc_ready  = (gb_take && sub_final) || flush_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sub_q <= '0;
      end else if (flush_i) begin
        sub_q <= '0;
      end else if (gb_valid && gb_take) begin
        sub_q <= sub_final ? '0 : sub_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Word stage: index within the sector, final-word mask, drop past the codeword.
  // ---------------------------------------------------------------------------------------
  logic [  LW_W-1:0] idx_q;
  logic              drop_q;
  logic [  LW_W-1:0] idx;
  logic [  LW_W-1:0] num_lw;
  logic [LBIT_W-1:0] last_bits;
  logic              at_end;
  logic              is_final;
  logic              emit;
  logic              lw_valid_q;
  logic              lw_fire;
  logic              lw_free;
  logic [  LANE-1:0] mask;
  logic              unused_strm;

  always_comb begin
    num_lw    = '0;
    last_bits = '0;
    for (int unsigned t = 0; t <= T_MAX; t++) begin
      if (slc.t == T_BITS'(t)) begin
        num_lw    = LW_W'(MSG_LW) + LW_W'(WORDS_TAB[t]);
        last_bits = LAST_TAB[t];
      end
    end
  end

  assign idx      = gb_first ? '0 : idx_q;
  assign at_end   = (idx == num_lw - 1'b1);
  assign is_final = at_end || gb_end;
  // A raw sector and the words past the codeword are dropped; a first word ends a drop.
  assign emit     = slc.dec && (gb_first || !drop_q);
  assign lw_free  = !lw_valid_q || lw_fire;
  assign gb_take  = gb_valid && (!emit || lw_free) && !flush_i;

  for (genvar b = 0; b < LANE; b++) begin : gen_mask
    assign mask[b] = !at_end || (last_bits > LBIT_W'(serial_pos(b)));
  end

  // After a flush the words up to the next sector's first word are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q  <= '0;
      drop_q <= 1'b0;
    end else if (flush_i) begin
      idx_q  <= '0;
      drop_q <= 1'b1;
    end else if (gb_valid && gb_take) begin
      if (emit) begin
        idx_q  <= idx + 1'b1;
        drop_q <= is_final && !gb_end;
      end else if (gb_end) begin
        drop_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane-word register to the state bank.
  // ---------------------------------------------------------------------------------------
  logic [  LANE-1:0] lw_data_q;
  logic              lw_first_q;
  logic              lw_last_q;
  logic [T_BITS-1:0] lw_t_q;
  logic [ SEQ_W-1:0] lw_seq_q;
  logic [ SEQ_W-1:0] pend_seq_q;
  logic              lw_is_data_q;
  logic              lw_is_tail_q;
  logic              lw_meta_end_q;
  logic [  TI_W-1:0] lw_tail_idx_q;
  logic              lw_load;
  logic              chk_pend_q;
  logic              chk_sent_q;
  logic              closing;
  logic              hold_valid_q;
  logic              hold_done_q;
  logic              pend_closed_q;
  logic              capture;
  logic              hold_push;

  assign lw_load = gb_valid && gb_take && emit;

  // A flush drops the word in the register, whichever sector it belongs to: a final word
  // not yet taken by the lane has not closed its sector.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_valid_q <= 1'b0;
    end else if (flush_i) begin
      lw_valid_q <= 1'b0;
    end else if (lw_load) begin
      lw_valid_q <= 1'b1;
    end else if (lw_fire) begin
      lw_valid_q <= 1'b0;
    end
  end

  // The sector's final word taken by the lane closes it.
  assign closing = lw_fire && lw_last_q;

  always_ff @(posedge clk_i) begin
    if (lw_load) begin
      lw_data_q     <= gb_data & mask;
      lw_first_q    <= (idx == '0);
      lw_last_q     <= is_final;
      lw_t_q        <= slc.t;
      lw_seq_q      <= slc.seq;
      lw_is_data_q  <= (idx < LW_W'(DATA_LW));
      lw_is_tail_q  <= (idx >= LW_W'(DATA_LW)) && (idx < LW_W'(MSG_LW));
      lw_meta_end_q <= (idx == LW_W'(MSG_LW - 1));
      lw_tail_idx_q <= TI_W'(idx - LW_W'(DATA_LW));
    end
  end

  // A data word waits while the previous sector's check data is pending, because it
  // restarts the CRC register. A final word waits while an earlier sector's check data is
  // held for want of queue room (pending check data of this sector can then not move into
  // the hold register either).
  assign lw_valid_o = lw_valid_q && !flush_i && !(lw_is_data_q && chk_pend_q) &&
                      !(lw_last_q && hold_valid_q && hold_done_q);
  assign lw_fire = lw_valid_o && lw_ready_i;
  assign lw_data_o = lw_data_q;
  assign lw_first_o = lw_first_q;
  assign lw_last_o = lw_last_q;
  assign lw_t_o = lw_t_q;
  assign lw_seq_o = lw_seq_q;

  // ---------------------------------------------------------------------------------------
  // CRC-32 of the data words and capture of the metadata and CRC field, as the lane takes
  // them; then the check data.
  // ---------------------------------------------------------------------------------------
  logic [CRC_BITS-1:0] crc_q;
  logic [CRC_BITS-1:0] crc_data_next;
  logic [CRC_BITS-1:0] crc_chk_next;
  logic [  TAIL_W-1:0] tail_q;
  logic                chk_in_ready;
  logic [  SEQ_W+63:0] chk_in;
  logic [  SEQ_W+63:0] hold_q;
  logic [  SEQ_W+63:0] chk_out;
  logic [         1:0] chk_count;
  logic                chk_set;

  idn_crc32_par #(
      .DATA_BITS(LANE)
  ) u_crc_data (
      .data_i(lw_data_q),
      .crc_i (lw_first_q ? CRC_INIT : crc_q),
      .crc_o (crc_data_next)
  );

  always_ff @(posedge clk_i) begin
    if (lw_fire && lw_is_data_q) begin
      crc_q <= crc_data_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lw_fire && lw_is_tail_q) begin
      tail_q[lw_tail_idx_q*LANE+:LANE] <= lw_data_q;
    end
  end

  // Check data after the last metadata word, or at the final word of a sector that ended
  // before it (so every decode sector has exactly one check entry).
  assign chk_set = lw_fire && (lw_meta_end_q || (lw_last_q && !chk_sent_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pend_q    <= 1'b0;
      chk_sent_q    <= 1'b0;
      pend_closed_q <= 1'b0;
    end else if (flush_i) begin
      chk_pend_q    <= 1'b0;
      chk_sent_q    <= 1'b0;
      pend_closed_q <= 1'b0;
    end else begin
      if (chk_set) begin
        chk_pend_q    <= 1'b1;
        pend_closed_q <= closing;
      end else if (capture) begin
        chk_pend_q    <= 1'b0;
        pend_closed_q <= 1'b0;
      end
      if (closing) begin
        chk_sent_q <= 1'b0;
      end else if (chk_set) begin
        chk_sent_q <= 1'b1;
      end
    end
  end

  // Check data held from its computation until the sector's final word is taken: pending
  // check data moves into the hold register, which pushes into the queue once the sector
  // is closed. At most one of the two belongs to an open sector.
  assign capture   = chk_pend_q && (!hold_valid_q || hold_push) && !flush_i;
  assign hold_push = hold_valid_q && (hold_done_q || closing) && chk_in_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_done_q  <= 1'b0;
    end else if (flush_i) begin
      hold_valid_q <= 1'b0;
    end else if (capture) begin
      hold_valid_q <= 1'b1;
      hold_done_q  <= pend_closed_q || closing;
    end else if (hold_push) begin
      hold_valid_q <= 1'b0;
    end else if (closing && hold_valid_q) begin
      hold_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_set) begin
      pend_seq_q <= lw_seq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      hold_q <= chk_in;
    end
  end

  // The CRC register is stable while chk_pend_q is set (data words wait, see above).
  idn_crc32_par #(
      .DATA_BITS(META_W)
  ) u_crc_chk (
      .data_i(tail_q[META_W-1:0]),
      .crc_i (crc_q),
      .crc_o (crc_chk_next)
  );

  assign chk_in = {
    pend_seq_q,
    ~crc_chk_next,
    tail_q[META_W+:8],
    tail_q[META_W+8+:8],
    tail_q[META_W+16+:8],
    tail_q[META_W+24+:8]
  };

  idn_fifo_sync #(
      .T    (logic [SEQ_W+63:0]),
      .DEPTH(CHK_DEPTH)
  ) u_chk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (hold_push),
      .in_ready_o (chk_in_ready),
      .in_data_i  (hold_q),
      .out_valid_o(chk_valid_o),
      .out_ready_i(chk_ready_i),
      .out_data_o (chk_out),
      .count_o    (chk_count)
  );

  assign chk_crc_calc_o   = chk_out[63:32];
  assign chk_crc_stored_o = chk_out[31:0];
  assign chk_seq_o        = chk_out[64+:SEQ_W];

  assign unused_strm      = ^{chk_count, slc};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_strm_t_in_range :
  assert property (slc_valid && slc.dec |-> slc.t >= T_BITS'(CFG.t_min) && slc.t <= T_BITS'(T_MAX));
  // A flush ends an offer (its words are dropped); otherwise it is held until taken.
  assert_lw_held_until_ready :
  assert property (lw_valid_o && !lw_ready_i |=> flush_i || lw_valid_o && $stable(
      lw_data_o
  ) && $stable(
      lw_last_o
  ) && $stable(
      lw_first_o
  ) && $stable(
      lw_t_o
  ) && $stable(
      lw_seq_o
  ));
  assert_chk_held_until_ready :
  assert property (chk_valid_o && !chk_ready_i |=> flush_i || chk_valid_o && $stable(chk_out));
  assert_no_word_out_in_flush :
  assert property (flush_i |-> !lw_valid_o && !gb_take);
  assert_chk_push_has_room :
  assert property (hold_push |-> chk_in_ready);
  assert_chk_only_for_closed_sectors :
  assert property (hold_push |-> hold_done_q || closing);
  assert_no_pend_and_open_hold :
  assert property (!(chk_pend_q && hold_valid_q && !hold_done_q));
  assert_chk_queue_bounded :
  assert property (chk_count <= 2'(CHK_DEPTH));
  assert_chk_not_overwritten :
  assert property (chk_set |-> !chk_pend_q || capture);
  assert_word_index_in_range :
  assert property (lw_load |-> idx < num_lw || gb_end);
`endif

endmodule
