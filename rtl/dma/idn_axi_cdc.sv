// idn_axi_cdc: AXI4 clock-domain bridge. The slave side (s_*) faces the DMA master in the
// core domain, the master side (m_*) drives the host AXI in the host domain. One
// idn_fifo_async per channel: AW, W and AR from core to host, B and R from host to core.
// Latency: four to five cycles of the receiving clock per channel. Throughput: one
// transfer per cycle on each channel (the data channels have DATA_DEPTH entries to cover
// the pointer round trip, the address and response channels ADDR_DEPTH).
// Ordering: each channel stays in order; AW and W cross in separate FIFOs, so a W beat may
// reach the host side before its AW, which AXI4 permits (the DMA never presents W data
// whose AW it has not presented).
// Handshakes: AXI4 valid/ready on every channel of both sides.
module idn_axi_cdc #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   axi_req_t = logic,
    parameter type                   axi_rsp_t = logic,
    parameter type                   axi_ax_t  = logic,
    parameter type                   axi_w_t   = logic,
    parameter type                   axi_b_t   = logic,
    parameter type                   axi_r_t   = logic
) (
    // Core domain: AXI4 slave side
    input  logic     s_clk_i,
    input  logic     s_rst_ni,
    input  axi_req_t s_req_i,
    output axi_rsp_t s_rsp_o,
    // Host domain: AXI4 master side
    input  logic     m_clk_i,
    input  logic     m_rst_ni,
    output axi_req_t m_req_o,
    input  axi_rsp_t m_rsp_i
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
`endif

endmodule
