// idn_phy_tx_props: proof wrapper of the transmit credits of idn_phy_tx (the PHY
// adapter's transmit side) in the boot configuration (the datacenter one with
// IDN_PROPS_DATACENTER defined). Keeps a model of the PHY's transmit
// FIFO (entries written on phy_tx_valid_o, credits returned on phy_tx_credit_i) and checks
// the credit rule of the PHY adapter's unit document and doc/interfaces.rst: the adapter
// never writes an entry without a credit, so the FIFO never holds more than
// phy_tx_credits entries, and its credit counter always equals phy_tx_credits minus the
// entries written and not yet returned (no credit lost or made up, whatever the
// operations, buffer responses, receive-side handshakes, stops, flushes and resets around
// it), and credits_full_o is high exactly when the FIFO is empty. A credit resync
// (credit_resync_i, the guard's answer to a flush whose credits do not come back within the
// time-out) sets the counter to its reset value: the model then takes the PHY's FIFO as
// empty, the entry written in that cycle included, so the PHY returns no credit of an
// entry written before it. The PHY is assumed to return a credit only for an entry it
// holds; stop, flush and resync follow the guard: a flush stops the adapter, and a resync
// comes only during a flush. All other inputs, the registers included, are free.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
module idn_phy_tx_props
  import idn_phy_tx_props_pkg::*;
#(
    localparam int unsigned NB_BITS = $clog2(CFG.dq_beats + 1),
    localparam int unsigned LDIE_W  = idn_cfg_pkg::ldie_bits(CFG),
    localparam int unsigned TAG_W   = idn_cfg_pkg::tag_bits(CFG)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t               regs_i,
    // Guard
    input  logic                                 stop_i,
    input  logic                                 flush_i,
    input  logic                                 credit_resync_i,
    output logic                                 credits_full_o,
    output logic                   [NB_BITS-1:0] strobe_bytes_o,
    output logic                   [ LDIE_W-1:0] op_die_o,
    output logic                   [  TAG_W-1:0] op_tag_o,
    output logic                                 buf_idle_o,
    // Operations
    input  logic                                 op_valid_i,
    output logic                                 op_ready_o,
    input  phy_op_t                              op_i,
    // Receive side control
    output logic                                 rx_start_dout_o,
    output logic                                 rx_start_status_o,
    output phy_op_t                              rx_op_o,
    input  logic                                 rx_dout_space_i,
    input  logic                                 rx_port_idle_i,
    output logic                                 rx_reserve_o,
    input  logic                                 rx_reserve_ok_i,
    input  logic                                 status_valid_i,
    input  logic                   [        7:0] status_byte_i,
    // Events
    output logic                                 evt_valid_o,
    input  logic                                 evt_ack_i,
    output phy_evt_t                             evt_o,
    // Buffer port
    output logic                                 din_active_o,
    output logic                                 buf_req_valid_o,
    input  logic                                 buf_req_ready_i,
    output buf_req_t                             buf_req_o,
    input  logic                                 buf_rsp_valid_i,
    input  buf_rsp_t                             buf_rsp_i,
    // PHY transmit
    output logic                                 phy_tx_valid_o,
    output phy_tx_t                              phy_tx_o,
    input  logic                                 phy_tx_credit_i
);

  localparam int unsigned CREDITS = CFG.phy_tx_credits;
  localparam int unsigned FILL_W = $clog2(CREDITS + 1) + 1;

  idn_phy_tx #(
      .CFG      (CFG),
      .phy_op_t (phy_op_t),
      .phy_evt_t(phy_evt_t),
      .phy_tx_t (phy_tx_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .regs_i           (regs_i),
      .stop_i           (stop_i),
      .flush_i          (flush_i),
      .credit_resync_i  (credit_resync_i),
      .credits_full_o   (credits_full_o),
      .strobe_bytes_o   (strobe_bytes_o),
      .op_die_o         (op_die_o),
      .op_tag_o         (op_tag_o),
      .buf_idle_o       (buf_idle_o),
      .op_valid_i       (op_valid_i),
      .op_ready_o       (op_ready_o),
      .op_i             (op_i),
      .rx_start_dout_o  (rx_start_dout_o),
      .rx_start_status_o(rx_start_status_o),
      .rx_op_o          (rx_op_o),
      .rx_dout_space_i  (rx_dout_space_i),
      .rx_port_idle_i   (rx_port_idle_i),
      .rx_reserve_o     (rx_reserve_o),
      .rx_reserve_ok_i  (rx_reserve_ok_i),
      .status_valid_i   (status_valid_i),
      .status_byte_i    (status_byte_i),
      .evt_valid_o      (evt_valid_o),
      .evt_ack_i        (evt_ack_i),
      .evt_o            (evt_o),
      .din_active_o     (din_active_o),
      .buf_req_valid_o  (buf_req_valid_o),
      .buf_req_ready_i  (buf_req_ready_i),
      .buf_req_o        (buf_req_o),
      .buf_rsp_valid_i  (buf_rsp_valid_i),
      .buf_rsp_i        (buf_rsp_i),
      .phy_tx_valid_o   (phy_tx_valid_o),
      .phy_tx_o         (phy_tx_o),
      .phy_tx_credit_i  (phy_tx_credit_i)
  );

  // ------------------------------------------------------------------------------------
  // Model of the PHY's transmit FIFO: entries written before this cycle and not returned.
  // A credit resync empties it, with the entry written in its cycle.
  // ------------------------------------------------------------------------------------
  logic [FILL_W-1:0] held_q;
  logic [FILL_W-1:0] held_d;
  logic [FILL_W-1:0] used;
  logic              credit_legal;
  logic              guard_legal;
  logic              fill_ok;
  logic              count_ok;
  logic              full_ok;

  assign held_d = credit_resync_i ? '0 :
                  held_q + FILL_W'(phy_tx_valid_o) - FILL_W'(phy_tx_credit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // Entries in the FIFO once this cycle's entry is written.
  assign used = held_q + FILL_W'(phy_tx_valid_o);
  assign credit_legal = !phy_tx_credit_i || (held_q != '0);
  assign fill_ok = (held_q <= FILL_W'(CREDITS)) && (used <= FILL_W'(CREDITS));
  assign count_ok = (FILL_W'(u_dut.credit_q) == FILL_W'(CREDITS) - used);
  assign full_ok = (credits_full_o == (used == '0));
  // The guard's stop covers its flush, and it resynchronizes the credits only in a flush.
  assign guard_legal = (!flush_i || stop_i) && (!credit_resync_i || flush_i);

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni) begin
      assume_credit_only_for_held_entry : assume (credit_legal);
      assume_guard_stop_flush_resync : assume (guard_legal);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assert_fifo_never_over_credits : assert (fill_ok);
      assert_credits_are_free_entries : assert (count_ok);
      assert_credits_full_when_fifo_empty : assert (full_ok);
    end
  end

  // Reachability (cover task): a full FIFO, an entry written as a credit returns, and a
  // resync while the PHY holds entries.
  always_comb begin
    if (rst_ni && !init_q) begin
      cover_fifo_full : cover (used == FILL_W'(CREDITS));
      cover_entry_with_credit_back : cover (phy_tx_valid_o && phy_tx_credit_i && (held_q != 0));
      cover_resync_with_entries_held : cover (credit_resync_i && (used != '0));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_credit_only_for_held_entry :
  assume property (@(posedge clk_i) credit_legal);
  assume_guard_stop_flush_resync :
  assume property (@(posedge clk_i) guard_legal);

  assert_fifo_never_over_credits :
  assert property (@(posedge clk_i) fill_ok);
  assert_credits_are_free_entries :
  assert property (@(posedge clk_i) count_ok);
  assert_credits_full_when_fifo_empty :
  assert property (@(posedge clk_i) full_ok);
`endif

endmodule
