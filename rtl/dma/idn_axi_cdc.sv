// idn_axi_cdc: AXI4 clock-domain bridge. The slave side (s_*) faces the DMA master in the
// core domain, the master side (m_*) drives the host AXI in the host domain. One
// idn_fifo_async per channel: AW, W and AR from core to host, B and R from host to core.
// Latency: four to five cycles of the receiving clock per channel. Throughput: one
// transfer per cycle on each channel (the data channels have DATA_DEPTH entries to cover
// the pointer round trip, the address and response channels ADDR_DEPTH).
// Ordering: each channel stays in order; AW and W cross in separate FIFOs, so a W beat may
// reach the host side before its AW, which AXI4 permits (the DMA never presents W data
// whose AW it has not presented).
// Host-side waits: each valid held without ready (AR, AW, W) is timed in host cycles
// against the time-out register (sent to the host domain through idn_hs_sync whenever it
// changes) and reported once per wait into the core domain (s_stall_o, idn_pulse_sync).
// The host-side AR, AW and last-W handshakes are counted modulo 2**ACC_BITS and given to
// the core domain Gray-coded through idn_sync (s_ar_acc_o, s_aw_acc_o, s_w_acc_o), three
// to four core edges behind the host, so the DMA can tell which of its transactions the
// host has taken whole.
// Handshakes: AXI4 valid/ready on every channel of both sides.
module idn_axi_cdc #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG        = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   axi_req_t  = logic,
    parameter  type                   axi_rsp_t  = logic,
    parameter  type                   axi_ax_t   = logic,
    parameter  type                   axi_w_t    = logic,
    parameter  type                   axi_b_t    = logic,
    parameter  type                   axi_r_t    = logic,
    // Width of the handshake counts (the DMA's choice), of the ready-wait reports and of
    // the time-out register
    localparam int unsigned           ACC_BITS   = idn_cfg_pkg::dma_acc_bits(CFG),
    localparam int unsigned           STALL_BITS = 3,
    localparam int unsigned           TMO_BITS   = 32
) (
    // Core domain: AXI4 slave side
    input  logic                      s_clk_i,
    input  logic                      s_rst_ni,
    input  axi_req_t                  s_req_i,
    output axi_rsp_t                  s_rsp_o,
    // Core domain: the time-out register (regs.timeout_axi, static while the block is
    // enabled), host-side ready waits past it (one pulse per wait, bit order AXI_STALL_AR,
    // _AW, _W), host-side AR, AW and last-W handshakes (Gray-coded counts, synchronized)
    input  logic     [  TMO_BITS-1:0] s_timeout_axi_i,
    output logic     [STALL_BITS-1:0] s_stall_o,
    output logic     [  ACC_BITS-1:0] s_ar_acc_o,
    output logic     [  ACC_BITS-1:0] s_aw_acc_o,
    output logic     [  ACC_BITS-1:0] s_w_acc_o,
    // Host domain: AXI4 master side
    input  logic                      m_clk_i,
    input  logic                      m_rst_ni,
    output axi_req_t                  m_req_o,
    input  axi_rsp_t                  m_rsp_i
);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_axi_cdc: invalid configuration");
  end
  if ($bits(
          axi_req_t
      ) <= 1 || $bits(
          axi_rsp_t
      ) <= 1 || $bits(
          axi_ax_t
      ) <= 1 || $bits(
          axi_w_t
      ) <= 1 || $bits(
          axi_b_t
      ) <= 1 || $bits(
          axi_r_t
      ) <= 1) begin : gen_type_check
    $error("idn_axi_cdc: every struct type parameter must be overridden");
  end

  // FIFO depths: the data channels cover the Gray-pointer round trip (two synchronizer
  // flops and one pointer register each way) at one beat per cycle.
  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned ADDR_DEPTH = 4;

  // ---------------------------------------------------------------------------------------
  // Core to host: AW, W, AR.
  // ---------------------------------------------------------------------------------------
  idn_fifo_async #(
      .T    (axi_ax_t),
      .DEPTH(ADDR_DEPTH)
  ) u_aw_fifo (
      .wclk_i     (s_clk_i),
      .wrst_ni    (s_rst_ni),
      .in_valid_i (s_req_i.aw_valid),
      .in_ready_o (s_rsp_o.aw_ready),
      .in_data_i  (s_req_i.aw),
      .rclk_i     (m_clk_i),
      .rrst_ni    (m_rst_ni),
      .out_valid_o(m_req_o.aw_valid),
      .out_ready_i(m_rsp_i.aw_ready),
      .out_data_o (m_req_o.aw)
  );

  idn_fifo_async #(
      .T    (axi_w_t),
      .DEPTH(DATA_DEPTH)
  ) u_w_fifo (
      .wclk_i     (s_clk_i),
      .wrst_ni    (s_rst_ni),
      .in_valid_i (s_req_i.w_valid),
      .in_ready_o (s_rsp_o.w_ready),
      .in_data_i  (s_req_i.w),
      .rclk_i     (m_clk_i),
      .rrst_ni    (m_rst_ni),
      .out_valid_o(m_req_o.w_valid),
      .out_ready_i(m_rsp_i.w_ready),
      .out_data_o (m_req_o.w)
  );

  idn_fifo_async #(
      .T    (axi_ax_t),
      .DEPTH(ADDR_DEPTH)
  ) u_ar_fifo (
      .wclk_i     (s_clk_i),
      .wrst_ni    (s_rst_ni),
      .in_valid_i (s_req_i.ar_valid),
      .in_ready_o (s_rsp_o.ar_ready),
      .in_data_i  (s_req_i.ar),
      .rclk_i     (m_clk_i),
      .rrst_ni    (m_rst_ni),
      .out_valid_o(m_req_o.ar_valid),
      .out_ready_i(m_rsp_i.ar_ready),
      .out_data_o (m_req_o.ar)
  );

  // ---------------------------------------------------------------------------------------
  // Host to core: B, R.
  // ---------------------------------------------------------------------------------------
  idn_fifo_async #(
      .T    (axi_b_t),
      .DEPTH(ADDR_DEPTH)
  ) u_b_fifo (
      .wclk_i     (m_clk_i),
      .wrst_ni    (m_rst_ni),
      .in_valid_i (m_rsp_i.b_valid),
      .in_ready_o (m_req_o.b_ready),
      .in_data_i  (m_rsp_i.b),
      .rclk_i     (s_clk_i),
      .rrst_ni    (s_rst_ni),
      .out_valid_o(s_rsp_o.b_valid),
      .out_ready_i(s_req_i.b_ready),
      .out_data_o (s_rsp_o.b)
  );

  idn_fifo_async #(
      .T    (axi_r_t),
      .DEPTH(DATA_DEPTH)
  ) u_r_fifo (
      .wclk_i     (m_clk_i),
      .wrst_ni    (m_rst_ni),
      .in_valid_i (m_rsp_i.r_valid),
      .in_ready_o (m_req_o.r_ready),
      .in_data_i  (m_rsp_i.r),
      .rclk_i     (s_clk_i),
      .rrst_ni    (s_rst_ni),
      .out_valid_o(s_rsp_o.r_valid),
      .out_ready_i(s_req_i.r_ready),
      .out_data_o (s_rsp_o.r)
  );

  // ---------------------------------------------------------------------------------------
  // Time-out register into the host domain. The value to send is held while a transfer
  // waits for the handshake cell and sent again whenever it differs from the last one sent;
  // both sides start from the register's reset value.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TMO_TICKS = 8;
  localparam int unsigned HW_AR = idn_enc_pkg::AXI_STALL_AR;
  localparam int unsigned HW_AW = idn_enc_pkg::AXI_STALL_AW;
  localparam int unsigned HW_W = idn_enc_pkg::AXI_STALL_W;
  // Host-side handshakes counted for the DMA, in this order.
  localparam int unsigned ACC_AR = 0;
  localparam int unsigned ACC_AW = 1;
  localparam int unsigned ACC_W = 2;
  localparam int unsigned NUM_ACC = 3;

  logic [  TMO_BITS-1:0]               tmo_next_q;
  logic [  TMO_BITS-1:0]               tmo_sent_q;
  logic                                tmo_send_valid;
  logic                                tmo_send_ready;
  logic                                tmo_host_valid;
  logic [  TMO_BITS-1:0]               tmo_host;
  logic [  TMO_BITS-1:0]               tmo_host_q;
  logic                                host_tick;
  logic [STALL_BITS-1:0]               host_wait;
  logic [STALL_BITS-1:0]               host_expired;
  logic [STALL_BITS-1:0]               host_stall;
  logic [   NUM_ACC-1:0]               acc_event;
  logic [   NUM_ACC-1:0][ACC_BITS-1:0] acc_cnt_q;
  logic [   NUM_ACC-1:0][ACC_BITS-1:0] acc_gray_q;
  logic [   NUM_ACC-1:0][ACC_BITS-1:0] acc_core;

  assign tmo_send_valid = (tmo_next_q != tmo_sent_q);

  always_ff @(posedge s_clk_i or negedge s_rst_ni) begin
    if (!s_rst_ni) begin
      tmo_next_q <= idn_enc_pkg::RST_TIMEOUT_AXI;
      tmo_sent_q <= idn_enc_pkg::RST_TIMEOUT_AXI;
    end else begin
      if (!tmo_send_valid || tmo_send_ready) begin
        tmo_next_q <= s_timeout_axi_i;
      end
      if (tmo_send_valid && tmo_send_ready) begin
        tmo_sent_q <= tmo_next_q;
      end
    end
  end

  idn_hs_sync #(
      .T(logic [TMO_BITS-1:0])
  ) u_tmo_sync (
      .src_clk_i  (s_clk_i),
      .src_rst_ni (s_rst_ni),
      .src_valid_i(tmo_send_valid),
      .src_ready_o(tmo_send_ready),
      .src_data_i (tmo_next_q),
      .dst_clk_i  (m_clk_i),
      .dst_rst_ni (m_rst_ni),
      .dst_valid_o(tmo_host_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (tmo_host)
  );

  always_ff @(posedge m_clk_i or negedge m_rst_ni) begin
    if (!m_rst_ni) begin
      tmo_host_q <= idn_enc_pkg::RST_TIMEOUT_AXI;
    end else if (tmo_host_valid) begin
      tmo_host_q <= tmo_host;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Host-side ready waits, in host cycles: one prescaler and a tick counter per channel
  // (the cells of the DMA's own bounded waits). A wait is reported once however long it
  // lasts (the counter saturates until the handshake clears it); a W wait is per beat.
  // Reports of one channel are a time-out apart at least, far more than the pulse
  // synchronizer needs between two pulses.
  // ---------------------------------------------------------------------------------------
  idn_dma_presc #(
      .TMO_BITS(TMO_BITS),
      .TICKS   (TMO_TICKS)
  ) u_host_presc (
      .clk_i    (m_clk_i),
      .rst_ni   (m_rst_ni),
      .timeout_i(tmo_host_q),
      .tick_o   (host_tick)
  );

  assign host_wait[HW_AR] = m_req_o.ar_valid && !m_rsp_i.ar_ready;
  assign host_wait[HW_AW] = m_req_o.aw_valid && !m_rsp_i.aw_ready;
  assign host_wait[HW_W]  = m_req_o.w_valid && !m_rsp_i.w_ready;

  idn_dma_wait #(
      .NUM  (STALL_BITS),
      .TICKS(TMO_TICKS)
  ) u_host_waits (
      .clk_i      (m_clk_i),
      .rst_ni     (m_rst_ni),
      .tick_i     (host_tick),
      .wait_i     (host_wait),
      .clr_i      ('0),
      .exp_o      (host_expired),
      .exp_pulse_o(host_stall)
  );

  // A wait is reported by its pulse; the level is not needed.
  logic unused_host_expired;
  assign unused_host_expired = ^host_expired;

  for (genvar c = 0; c < STALL_BITS; c++) begin : gen_stall_sync
    idn_pulse_sync u_stall_sync (
        .src_clk_i  (m_clk_i),
        .src_rst_ni (m_rst_ni),
        .src_pulse_i(host_stall[c]),
        .dst_clk_i  (s_clk_i),
        .dst_rst_ni (s_rst_ni),
        .dst_pulse_o(s_stall_o[c])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Host-side handshakes, counted and Gray-coded in registers (one bit changes per
  // handshake, at most one handshake per host cycle), synchronized into the core domain:
  // AR and AW addresses, and the last W beats (the write bursts whose data the host has
  // taken; W bursts leave in AW order, so the n-th one is the n-th AW's).
  // ---------------------------------------------------------------------------------------
  assign acc_event[ACC_AR] = m_req_o.ar_valid && m_rsp_i.ar_ready;
  assign acc_event[ACC_AW] = m_req_o.aw_valid && m_rsp_i.aw_ready;
  assign acc_event[ACC_W]  = m_req_o.w_valid && m_rsp_i.w_ready && m_req_o.w.last;

  function automatic logic [ACC_BITS-1:0] bin_to_gray(input logic [ACC_BITS-1:0] b);
    return b ^ (b >> 1);
  endfunction

  for (genvar c = 0; c < NUM_ACC; c++) begin : gen_acc
    always_ff @(posedge m_clk_i or negedge m_rst_ni) begin
      if (!m_rst_ni) begin
        acc_cnt_q[c]  <= '0;
        acc_gray_q[c] <= '0;
      end else if (acc_event[c]) begin
        acc_cnt_q[c]  <= acc_cnt_q[c] + 1'b1;
        acc_gray_q[c] <= bin_to_gray(acc_cnt_q[c] + 1'b1);
      end
    end

    idn_sync #(
        .WIDTH(ACC_BITS)
    ) u_acc_sync (
        .clk_i (s_clk_i),
        .rst_ni(s_rst_ni),
        .d_i   (acc_gray_q[c]),
        .q_o   (acc_core[c])
    );

`ifndef SYNTHESIS
    assert_host_count_gray_one_bit :
    assert property (@(posedge m_clk_i) disable iff (!m_rst_ni) $onehot0(
        acc_gray_q[c] ^ $past(acc_gray_q[c])
    ));
    assert_host_count_gray_of_binary :
    assert property (@(posedge m_clk_i) disable iff (!m_rst_ni) acc_gray_q[c] == bin_to_gray(
        acc_cnt_q[c]
    ));
`endif
  end

  assign s_ar_acc_o = acc_core[ACC_AR];
  assign s_aw_acc_o = acc_core[ACC_AW];
  assign s_w_acc_o  = acc_core[ACC_W];

`ifndef SYNTHESIS
  default disable iff (!s_rst_ni); assert_core_aw_held_until_ready :
  assert property (@(posedge s_clk_i)
    (s_req_i.aw_valid && !s_rsp_o.aw_ready) |=> (s_req_i.aw_valid && $stable(
      s_req_i.aw
  )));
  assert_core_w_held_until_ready :
  assert property (@(posedge s_clk_i)
    (s_req_i.w_valid && !s_rsp_o.w_ready) |=> (s_req_i.w_valid && $stable(
      s_req_i.w
  )));
  assert_core_ar_held_until_ready :
  assert property (@(posedge s_clk_i)
    (s_req_i.ar_valid && !s_rsp_o.ar_ready) |=> (s_req_i.ar_valid && $stable(
      s_req_i.ar
  )));
  assert_host_b_held_until_ready :
  assert property (@(posedge m_clk_i) disable iff (!m_rst_ni)
    (m_rsp_i.b_valid && !m_req_o.b_ready) |=> (m_rsp_i.b_valid && $stable(
      m_rsp_i.b
  )));
  assert_host_r_held_until_ready :
  assert property (@(posedge m_clk_i) disable iff (!m_rst_ni)
    (m_rsp_i.r_valid && !m_req_o.r_ready) |=> (m_rsp_i.r_valid && $stable(
      m_rsp_i.r
  )));
  assert_host_stall_only_after_a_wait :
  assert property (@(posedge m_clk_i) disable iff (!m_rst_ni) (host_stall & ~$past(
      host_wait
  )) == '0);
  assert_timeout_send_held_until_ready :
  assert property (@(posedge s_clk_i)
    (tmo_send_valid && !tmo_send_ready) |=> (tmo_send_valid && $stable(
      tmo_next_q
  )));
`endif

endmodule
