// idn_apb_cdc: APB4 bridge from the host clock domain (slave side, s_*) into the core
// clock domain (master side, m_*). One transfer at a time: the host-side request (address,
// protection, direction, write data, strobes) crosses through one idn_hs_sync, the
// core side runs a setup and an access phase on m_req_o until m_rsp_i.pready, and the
// read data and PSLVERR cross back through a second idn_hs_sync.
// Latency: the host access phase lasts about 10 host cycles plus the core-side wait
// states (10 to 15 seen with 0 to 3 wait states at 400 and 500 MHz); s_rsp_o.pready is low
// in the host domain until the core-domain response has returned, then high for exactly
// one access-phase cycle.
// Handshakes: APB4 on both sides (PSEL, PENABLE, PREADY).
module idn_apb_cdc #(
    parameter type apb_req_t = logic,
    parameter type apb_rsp_t = logic
) (
    // Host domain: APB4 slave
    input  logic     s_clk_i,
    input  logic     s_rst_ni,
    input  apb_req_t s_req_i,
    output apb_rsp_t s_rsp_o,
    // Core domain: APB4 master
    input  logic     m_clk_i,
    input  logic     m_rst_ni,
    output apb_req_t m_req_o,
    input  apb_rsp_t m_rsp_i
);

  if ($bits(apb_req_t) <= 1 || $bits(apb_rsp_t) <= 1) begin : gen_type_check
    $error("idn_apb_cdc: apb_req_t and apb_rsp_t must be overridden");
  end

  // Host-side transfer state: waiting for a request, or waiting for its response.
  typedef enum logic {
    S_IDLE = 1'b0,
    S_WAIT = 1'b1
  } s_state_e;

  // Core-side transfer state.
  typedef enum logic [1:0] {
    M_IDLE   = 2'd0,
    M_SETUP  = 2'd1,
    M_ACCESS = 2'd2,
    M_RESP   = 2'd3
  } m_state_e;

  s_state_e s_state_q;
  s_state_e s_state_d;
  m_state_e m_state_q;
  m_state_e m_state_d;

  logic     req_src_valid;
  logic     req_src_ready;
  logic     req_dst_valid;
  logic     req_dst_ready;
  apb_req_t req_dst_data;
  logic     rsp_src_valid;
  logic     rsp_src_ready;
  logic     rsp_dst_valid;
  logic     rsp_dst_ready;
  apb_rsp_t rsp_dst_data;
  apb_req_t m_req_q;
  apb_rsp_t m_rsp_q;

  // ---------------------------------------------------------------------------------------
  // Host domain. A selected transfer (setup or access phase) is sent once; the APB master
  // holds its address and data until PREADY, so the payload is stable while offered.
  // ---------------------------------------------------------------------------------------
  assign req_src_valid = (s_state_q == S_IDLE) && s_req_i.psel;

  // PENABLE rises between the setup and the access phase while the request is offered; the
  // core side makes its own phases, so the payload carries PENABLE low and stays stable.
  apb_req_t req_src_data;

  always_comb begin
    req_src_data         = s_req_i;
    req_src_data.penable = 1'b0;
  end
  assign rsp_dst_ready = (s_state_q == S_WAIT) && s_req_i.psel && s_req_i.penable;

  always_comb begin
    s_state_d = s_state_q;
    unique case (s_state_q)
      S_IDLE: begin
        if (req_src_valid && req_src_ready) begin
          s_state_d = S_WAIT;
        end
      end
      S_WAIT: begin
        if (rsp_dst_valid && rsp_dst_ready) begin
          s_state_d = S_IDLE;
        end
      end
      default: s_state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge s_clk_i or negedge s_rst_ni) begin
    if (!s_rst_ni) begin
      s_state_q <= S_IDLE;
    end else begin
      s_state_q <= s_state_d;
    end
  end

  // PREADY only in the access phase in which the response is taken.
  always_comb begin
    s_rsp_o         = rsp_dst_data;
    s_rsp_o.pready  = rsp_dst_valid && rsp_dst_ready;
    s_rsp_o.prdata  = rsp_dst_data.prdata;
    s_rsp_o.pslverr = rsp_dst_data.pslverr && s_rsp_o.pready;
  end

  idn_hs_sync #(
      .T(apb_req_t)
  ) u_req_sync (
      .src_clk_i  (s_clk_i),
      .src_rst_ni (s_rst_ni),
      .src_valid_i(req_src_valid),
      .src_ready_o(req_src_ready),
      .src_data_i (req_src_data),
      .dst_clk_i  (m_clk_i),
      .dst_rst_ni (m_rst_ni),
      .dst_valid_o(req_dst_valid),
      .dst_ready_i(req_dst_ready),
      .dst_data_o (req_dst_data)
  );

  idn_hs_sync #(
      .T(apb_rsp_t)
  ) u_rsp_sync (
      .src_clk_i  (m_clk_i),
      .src_rst_ni (m_rst_ni),
      .src_valid_i(rsp_src_valid),
      .src_ready_o(rsp_src_ready),
      .src_data_i (m_rsp_q),
      .dst_clk_i  (s_clk_i),
      .dst_rst_ni (s_rst_ni),
      .dst_valid_o(rsp_dst_valid),
      .dst_ready_i(rsp_dst_ready),
      .dst_data_o (rsp_dst_data)
  );

  // ---------------------------------------------------------------------------------------
  // Core domain: setup phase, access phase until PREADY, then return the response.
  // ---------------------------------------------------------------------------------------
  assign req_dst_ready = (m_state_q == M_IDLE);
  assign rsp_src_valid = (m_state_q == M_RESP);

  always_comb begin
    m_state_d = m_state_q;
    unique case (m_state_q)
      M_IDLE: begin
        if (req_dst_valid) begin
          m_state_d = M_SETUP;
        end
      end
      M_SETUP: begin
        m_state_d = M_ACCESS;
      end
      M_ACCESS: begin
        if (m_rsp_i.pready) begin
          m_state_d = M_RESP;
        end
      end
      M_RESP: begin
        if (rsp_src_ready) begin
          m_state_d = M_IDLE;
        end
      end
      default: m_state_d = M_IDLE;
    endcase
  end

  always_ff @(posedge m_clk_i or negedge m_rst_ni) begin
    if (!m_rst_ni) begin
      m_state_q <= M_IDLE;
    end else begin
      m_state_q <= m_state_d;
    end
  end

  // Request and response payload registers of the core side.
  always_ff @(posedge m_clk_i) begin
    if (req_dst_valid && req_dst_ready) begin
      m_req_q <= req_dst_data;
    end
    if ((m_state_q == M_ACCESS) && m_rsp_i.pready) begin
      m_rsp_q <= m_rsp_i;
    end
  end

  always_comb begin
    m_req_o         = m_req_q;
    m_req_o.psel    = (m_state_q == M_SETUP) || (m_state_q == M_ACCESS);
    m_req_o.penable = (m_state_q == M_ACCESS);
  end

`ifndef SYNTHESIS
  default disable iff (!s_rst_ni); assert_host_pready_only_in_access :
  assert property (@(posedge s_clk_i)
    s_rsp_o.pready |-> (s_req_i.psel && s_req_i.penable && (s_state_q == S_WAIT)));
  assert_host_request_held_while_waiting :
  assert property (@(posedge s_clk_i) (s_state_q == S_WAIT) |-> s_req_i.psel);
  assert_host_address_stable_while_waiting :
  assert property (@(posedge s_clk_i) ((s_state_q == S_WAIT) && $past(
      s_state_q == S_WAIT
  )) |-> $stable(
      s_req_i.paddr
  ));
  assert_core_setup_then_access :
  assert property (@(posedge m_clk_i) disable iff (!m_rst_ni)
    (m_state_q == M_SETUP) |=> (m_state_q == M_ACCESS));
  assert_core_access_held_until_ready :
  assert property (@(posedge m_clk_i)
    disable iff (!m_rst_ni)
    ((m_state_q == M_ACCESS) && !m_rsp_i.pready) |=> (m_state_q == M_ACCESS));
  assert_core_payload_stable_in_transfer :
  assert property (@(posedge m_clk_i)
    disable iff (!m_rst_ni)
    ((m_state_q == M_SETUP) || (m_state_q == M_ACCESS)) |=> $stable(
      m_req_q
  ));
`endif

endmodule
