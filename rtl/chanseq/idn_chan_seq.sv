// idn_chan_seq: channel sequencer. One idn_seq_die_ctx per die of the channel holds that
// die's operation (and a read preempting its program or erase); idn_seq_bus_arb hands the
// bus to one die per bus phase, so while a die is busy (tR, tPROG, tBERS) the bus serves
// the others. Phy ops leave through a register slice to the PHY adapter; adapter events
// return to the die named in them. Frame allocation (reads, after tR) and release
// (programs, after the data is sent) and the completions are arbitrated among the dies.
// Latency: an op reaches its die context in the cycle it is accepted; phy ops leave one
// cycle after the die context emits them; dones one cycle after the context emits them.
// Handshakes: op, done, pop and free are valid/ready; pevt is always accepted; alloc_req_o
// is a level held until alloc_gnt_i.
// Recovery: a die whose busy wait times out is reset alone (FFh under its CE, t_rst, ready
// poll) by its context; the other dies go on. A fault of the bus itself (PEV_TIMEOUT from
// the adapter: status or data bytes, transmit credits) resets the channel; chan_rst_o
// pulses the cycle after. The adapter is flushed first (flush_o held until flush_done_i;
// the bus sends nothing meanwhile and the bus phases in progress end, their ops dropped by
// the adapter), and every die context ends its operation in progress and issues FFh once
// the flush is done (see idn_seq_die_ctx). A die whose recovery reset fails is offline
// (die_offline_o, level) until a die_online_i pulse resets it and it is ready. A die whose
// R/B disagrees with its status register pulses rb_fault_o[d] and is waited on by polling.
// The die time-outs count ticks of one prescaler (every 2^TMO_TICK_LOG2 cycles).
module idn_chan_seq #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           CHANNEL     = 0,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic,
    parameter type                   phy_op_t    = logic,
    parameter type                   phy_evt_t   = logic
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                    regs_i,
    // Operations from the die scheduler
    input  logic                                                      op_valid_i,
    output logic                                                      op_ready_o,
    input  nand_op_t                                                  op_i,
    // Completions to the die scheduler
    output logic                                                      done_valid_o,
    input  logic                                                      done_ready_i,
    output nand_done_t                                                done_o,
    // Phy ops to the PHY adapter
    output logic                                                      pop_valid_o,
    input  logic                                                      pop_ready_i,
    output phy_op_t                                                   pop_o,
    // Events from the PHY adapter
    input  logic                                                      pevt_valid_i,
    input  phy_evt_t                                                  pevt_i,
    // Synchronized R/B per die (1: ready)
    input  logic                   [        CFG.dies_per_channel-1:0] rb_n_i,
    // Frame allocation (reads, before data out): the frames of every plane in one request
    output logic                                                      alloc_req_o,
    output logic                                                      alloc_two_o,
    input  logic                                                      alloc_gnt_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_p1_i,
    // Frame release (programs, after data in)
    output logic                                                      free_valid_o,
    input  logic                                                      free_ready_i,
    output logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o,
    // Channel reset started (one-cycle pulse; a bus fault, not a die time-out)
    output logic                                                      chan_rst_o,
    // Dies offline (level, bit per die of the channel); bring a die back (pulse per die)
    output logic                   [        CFG.dies_per_channel-1:0] die_offline_o,
    input  logic                   [        CFG.dies_per_channel-1:0] die_online_i,
    // R/B fault (pulse per die of the channel): the die's R/B disagreed with its status
    output logic                   [        CFG.dies_per_channel-1:0] rb_fault_o,
    // Program-pending hint per die of the channel from the die scheduler: a program's
    // confirm may wait for its continuation (level)
    input  logic                   [        CFG.dies_per_channel-1:0] prog_pend_i,
    // Adapter flush of a channel reset (level until flush_done_i)
    output logic                                                      flush_o,
    input  logic                                                      flush_done_i
);

  import idn_enc_pkg::*;

  localparam int unsigned DIES = CFG.dies_per_channel;
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned DIE_BITS = idn_cfg_pkg::die_bits(CFG);
  localparam int unsigned FRAME_BITS = idn_cfg_pkg::frame_bits(CFG);
  localparam int unsigned IDX_BITS = (DIES <= 2) ? 1 : $clog2(DIES);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_chan_seq: invalid configuration");
  end
  if ($bits(
          nand_op_t
      ) <= 1 || $bits(
          nand_done_t
      ) <= 1 || $bits(
          phy_op_t
      ) <= 1 || $bits(
          phy_evt_t
      ) <= 1) begin : gen_type_check
    $error("idn_chan_seq: type parameters must be overridden");
  end
  if (CHANNEL >= CFG.num_channels) begin : gen_channel_check
    $error("idn_chan_seq: CHANNEL out of range");
  end

  typedef logic [FRAME_BITS-1:0] frame_t;

  // ---------------------------------------------------------------------------------------
  // Operation routing: the die on the channel is the low bits of the global die.
  // ---------------------------------------------------------------------------------------
  logic [LDIE_BITS-1:0] op_ldie;
  logic [     DIES-1:0] ctx_op_valid;
  logic [     DIES-1:0] ctx_op_ready;

  assign op_ldie    = op_i.plane[0].die[LDIE_BITS-1:0];
  assign op_ready_o = ctx_op_ready[op_ldie];

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      ctx_op_valid[d] = op_valid_i && (32'(op_ldie) == d);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event routing.
  // ---------------------------------------------------------------------------------------
  logic [DIES-1:0] evt_status;
  logic [DIES-1:0] evt_din_end;
  logic [DIES-1:0] evt_dout_end;
  logic [DIES-1:0] evt_timeout;
  logic [DIES-1:0] evt_tmo_bytes;  // ... of read bytes strobed on the PHY interface

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      evt_status[d] = pevt_valid_i && (32'(pevt_i.die) == d) && (pevt_i.kind == PEV_STATUS);
      evt_din_end[d] = pevt_valid_i && (32'(pevt_i.die) == d) && (pevt_i.kind == PEV_DIN_END);
      evt_dout_end[d] = pevt_valid_i && (32'(pevt_i.die) == d) && (pevt_i.kind == PEV_DOUT_END);
      evt_timeout[d] = pevt_valid_i && (32'(pevt_i.die) == d) && (pevt_i.kind == PEV_TIMEOUT);
      evt_tmo_bytes[d] = evt_timeout[d] && pevt_i.data[PEV_DATA_BYTES_OWED];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Die contexts.
  // ---------------------------------------------------------------------------------------
  logic       [DIES-1:0] bus_req;
  logic       [DIES-1:0] bus_data;
  logic       [DIES-1:0] bus_gnt;
  logic       [DIES-1:0] ctx_fire;
  phy_op_t               ctx_pop        [DIES];
  logic       [DIES-1:0] ctx_alloc_req;
  logic       [DIES-1:0] ctx_alloc_two;
  logic       [DIES-1:0] ctx_alloc_gnt;
  logic       [DIES-1:0] ctx_free_valid;
  logic       [DIES-1:0] ctx_free_ready;
  frame_t                ctx_free_frame [DIES];
  logic       [DIES-1:0] ctx_done_valid;
  logic       [DIES-1:0] ctx_done_ready;
  nand_done_t            ctx_done       [DIES];
  logic       [DIES-1:0] ctx_tmo;
  logic                  chan_rst_q;
  logic                  flush_q;
  logic                  flush_end;
  logic       [DIES-1:0] ctx_split;

  // A die in a data out phase ends it at the next sector boundary when another die asks
  // for the bus for a control phase (command, address or status poll), so that die's array
  // operation starts after one sector at most.
  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      ctx_split[d] = |(bus_req & ~bus_data & ~(DIES'(1) << d));
    end
  end

  // Time-out prescaler: one tick every 2^TMO_TICK_LOG2 cycles for every die context's
  // time-out counters (registered, so the tick's fan-out starts at a flop).
  localparam int unsigned TICK_LOG2 = idn_seq_pkg::TMO_TICK_LOG2;

  logic [TICK_LOG2-1:0] tick_cnt_q;
  logic                 tmo_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q <= '0;
      tmo_tick_q <= 1'b0;
    end else begin
      tick_cnt_q <= tick_cnt_q + 1'b1;
      tmo_tick_q <= (tick_cnt_q == '1);
    end
  end

  for (genvar d = 0; d < DIES; d++) begin : gen_die
    idn_seq_die_ctx #(
        .CFG        (CFG),
        .CHANNEL    (CHANNEL),
        .LDIE       (d),
        .nand_op_t  (nand_op_t),
        .nand_done_t(nand_done_t),
        .phy_op_t   (phy_op_t)
    ) u_ctx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .regs_i            (regs_i),
        .op_valid_i        (ctx_op_valid[d]),
        .op_ready_o        (ctx_op_ready[d]),
        .op_i              (op_i),
        .bus_req_o         (bus_req[d]),
        .bus_data_o        (bus_data[d]),
        .pop_fire_i        (ctx_fire[d]),
        .pop_o             (ctx_pop[d]),
        .split_i           (ctx_split[d]),
        .evt_status_valid_i(evt_status[d]),
        .evt_status_i      (pevt_i.data),
        .evt_din_end_i     (evt_din_end[d]),
        .evt_din_ecc_i     (pevt_i.data[PEV_DATA_BUF_ECC]),
        .evt_dout_end_i    (evt_dout_end[d]),
        .evt_timeout_i     (evt_timeout[d]),
        .evt_tmo_bytes_i   (evt_tmo_bytes[d]),
        .evt_tag_i         (pevt_i.tag),
        .rb_i              (rb_n_i[d]),
        .rb_fault_o        (rb_fault_o[d]),
        .tmo_tick_i        (tmo_tick_q),
        .alloc_req_o       (ctx_alloc_req[d]),
        .alloc_two_o       (ctx_alloc_two[d]),
        .alloc_gnt_i       (ctx_alloc_gnt[d]),
        .alloc_frame_i     (alloc_frame_i),
        .alloc_frame_p1_i  (alloc_frame_p1_i),
        .free_valid_o      (ctx_free_valid[d]),
        .free_ready_i      (ctx_free_ready[d]),
        .free_frame_o      (ctx_free_frame[d]),
        .tmo_o             (ctx_tmo[d]),
        .chan_flush_i      (chan_rst_q),
        .flush_end_i       (flush_end),
        .online_i          (die_online_i[d]),
        .offline_o         (die_offline_o[d]),
        .prog_pend_i       (prog_pend_i[d]),
        .done_valid_o      (ctx_done_valid[d]),
        .done_ready_i      (ctx_done_ready[d]),
        .done_o            (ctx_done[d])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Channel reset: a bus fault on any die's op resets every die of the channel. The die
  // contexts end their operations at their next point off the bus, so bus phases stay
  // whole.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_rst_q <= 1'b0;
    end else begin
      chan_rst_q <= |ctx_tmo;
    end
  end

  assign chan_rst_o = chan_rst_q;

  // Adapter flush: from the reset's start until the adapter reports it empty. A bus fault
  // reported during the flush joins the flush in progress.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (chan_rst_q) begin
      flush_q <= 1'b1;
    end else if (flush_done_i) begin
      flush_q <= 1'b0;
    end
  end

  assign flush_o   = flush_q;
  assign flush_end = flush_q && flush_done_i && !chan_rst_q;

  // ---------------------------------------------------------------------------------------
  // Bus: one die per phase, then a register slice to the adapter.
  // ---------------------------------------------------------------------------------------
  logic    [IDX_BITS-1:0] bus_idx;
  logic                   bus_valid;
  logic                   bus_ready;
  logic                   bus_fire;
  phy_op_t                bus_pop;
  phy_op_t                bus_pop_enc;

  // After reset the first write cycle waits t_ww (write protect high to the first WE; the
  // write protect of the dies is high from power-up).
  logic    [        15:0] ww_q;
  logic                   ww_loaded_q;
  logic                   bus_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ww_q        <= '0;
      ww_loaded_q <= 1'b0;
    end else if (!ww_loaded_q) begin
      ww_q        <= regs_i.t_ww;
      ww_loaded_q <= 1'b1;
    end else if (ww_q != '0) begin
      ww_q <= ww_q - 1'b1;
    end
  end

  assign bus_hold = flush_q || !ww_loaded_q || (ww_q != '0);
  assign bus_pop  = ctx_pop[bus_idx];
  assign bus_fire = bus_valid && !bus_hold && bus_ready;
  assign ctx_fire = bus_gnt & {DIES{bus_fire}};

  idn_seq_bus_arb #(
      .N(DIES)
  ) u_bus_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bus_req),
      .data_i (bus_data),
      .gnt_o  (bus_gnt),
      .idx_o  (bus_idx),
      .valid_o(bus_valid),
      .fire_i (bus_fire),
      .last_i (bus_pop.kind == POP_CE_OFF),
      .flush_i(chan_rst_q)
  );

  // Opcodes, codeword lengths and feature parameters, once per channel.
  idn_seq_op_enc #(
      .CFG     (CFG),
      .phy_op_t(phy_op_t)
  ) u_op_enc (
      .regs_i(regs_i),
      .op_i  (bus_pop),
      .op_o  (bus_pop_enc)
  );

  idn_stream_reg #(
      .T(phy_op_t)
  ) u_pop_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bus_valid && !bus_hold),
      .in_ready_o (bus_ready),
      .in_data_i  (bus_pop_enc),
      .out_valid_o(pop_valid_o),
      .out_ready_i(pop_ready_i),
      .out_data_o (pop_o)
  );

  // ---------------------------------------------------------------------------------------
  // Frame allocation: one die owns the request until the grant (a registered pick keeps
  // alloc_req_o a level that drops the cycle after the grant). The request asks for the
  // frames of every plane of the die's read at once and is granted whole, so no read of
  // the channel ever holds part of its frames.
  // ---------------------------------------------------------------------------------------
  logic                alloc_owner_valid_q;
  logic [IDX_BITS-1:0] alloc_owner_q;
  logic [    DIES-1:0] alloc_pick;
  logic [IDX_BITS-1:0] alloc_pick_idx;
  logic                alloc_pick_valid;
  logic                alloc_take;

  assign alloc_take = !alloc_owner_valid_q && alloc_pick_valid;

  idn_rr_arb #(
      .N(DIES)
  ) u_alloc_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ctx_alloc_req),
      .ack_i  (alloc_take),
      .gnt_o  (alloc_pick),
      .idx_o  (alloc_pick_idx),
      .valid_o(alloc_pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_owner_valid_q <= 1'b0;
      alloc_owner_q       <= '0;
    end else if (alloc_take) begin
      alloc_owner_valid_q <= 1'b1;
      alloc_owner_q       <= alloc_pick_idx;
    end else if (alloc_gnt_i) begin
      alloc_owner_valid_q <= 1'b0;
    end
  end

  assign alloc_req_o = alloc_owner_valid_q;
  assign alloc_two_o = ctx_alloc_two[alloc_owner_q];

  always_comb begin
    for (int unsigned d = 0; d < DIES; d++) begin
      ctx_alloc_gnt[d] = alloc_gnt_i && alloc_owner_valid_q && (32'(alloc_owner_q) == d);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frame release and completions: round-robin among the dies.
  // ---------------------------------------------------------------------------------------
  logic       [IDX_BITS-1:0] free_idx;
  logic       [IDX_BITS-1:0] done_idx;
  logic                      done_arb_valid;
  logic                      done_arb_ready;
  nand_done_t                done_arb;

  idn_stream_arb #(
      .T(frame_t),
      .N(DIES)
  ) u_free_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_free_valid),
      .in_ready_o (ctx_free_ready),
      .in_data_i  (ctx_free_frame),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .out_data_o (free_frame_o),
      .out_idx_o  (free_idx)
  );

  idn_stream_arb #(
      .T(nand_done_t),
      .N(DIES)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_done_valid),
      .in_ready_o (ctx_done_ready),
      .in_data_i  (ctx_done),
      .out_valid_o(done_arb_valid),
      .out_ready_i(done_arb_ready),
      .out_data_o (done_arb),
      .out_idx_o  (done_idx)
  );

  idn_stream_reg #(
      .T(nand_done_t)
  ) u_done_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_arb_valid),
      .in_ready_o (done_arb_ready),
      .in_data_i  (done_arb),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o)
  );

  // Arbiter outputs and event fields the channel does not need: the adapter's job carries
  // tag and sector to the codec, and PEV_DOUT_END is not awaited (see idn_seq_die_ctx).
  logic unused_signals;
  assign unused_signals = ^{alloc_pick, free_idx, done_idx, pevt_i.sector};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_op_on_this_channel :
  assert property (@(posedge clk_i)
    op_valid_i |-> (32'(op_i.plane[0].die) >> LDIE_BITS) == CHANNEL);
  assert_op_valid_held :
  assert property (@(posedge clk_i) (op_valid_i && !op_ready_o) |=> op_valid_i);
  assert_op_stable :
  assert property (@(posedge clk_i) (op_valid_i && !op_ready_o) |=> $stable(op_i));
  assert_pop_valid_held :
  assert property (@(posedge clk_i) (pop_valid_o && !pop_ready_i) |=> pop_valid_o);
  assert_pop_stable :
  assert property (@(posedge clk_i) (pop_valid_o && !pop_ready_i) |=> $stable(pop_o));
  assert_alloc_grant_only_when_requested :
  assert property (@(posedge clk_i) alloc_gnt_i |-> alloc_req_o);
  assert_bus_grant_onehot :
  assert property (@(posedge clk_i) $onehot0(bus_gnt));
  assert_tick_every_prescaler_period :
  assert property (@(posedge clk_i) tmo_tick_q |-> (tick_cnt_q == '0));
  assert_die_width_covers_channel :
  assert property (@(posedge clk_i) DIE_BITS >= LDIE_BITS);
`endif

endmodule
