// idn_sched_chan: dispatch of one channel. Picks one die among the dies of the channel
// that have a proposal (round-robin, reads first), reads the payload of the picked
// command(s) from the channel's payload RAM, builds the nand_op_t and offers it to the
// channel sequencer. The payload RAM holds mask, t, raw and frame of every queued command
// of the channel at {die on channel, slot}.
// Latency: pick to op_valid_o 3 cycles (one plane) or 4 cycles (two planes); one op in
// work at a time per channel (NAND operations last thousands of cycles).
// Handshakes: pick_o is a one-cycle event to the die queue; op valid/ready; the payload
// slot is released (slot_free_valid_o) in the cycle it is read.
module idn_sched_chan #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   sched_cmd_t = logic,
    parameter type                   nand_op_t   = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // No pick in the next cycle (an abort launched now searches the queues then; registered
    // here, a copy of the scheduler's abort register)
    input logic hold_next_i,
    // Proposals of the dies of the channel
    input logic [CFG.dies_per_channel-1:0] prop_valid_i,
    input logic [CFG.dies_per_channel-1:0] prop_read_i,
    input logic [CFG.dies_per_channel-1:0] prop_two_i,
    input logic [CFG.dies_per_channel-1:0] prop_preempt_i,
    input logic [CFG.dies_per_channel-1:0] prop_cache_i,
    input sched_cmd_t [1:0] prop_cmd_i[CFG.dies_per_channel],
    input logic [1:0][$clog2(CFG.die_queue_depth)-1:0] prop_slot_i[CFG.dies_per_channel],
    output logic [CFG.dies_per_channel-1:0] pick_o,
    // Payload slot release to the die queue
    output logic [CFG.dies_per_channel-1:0] slot_free_valid_o,
    output logic [$clog2(CFG.die_queue_depth)-1:0] slot_free_o,
    // Payload RAM write (command accepted)
    input logic pl_wr_en_i,
    input logic [idn_cfg_pkg::ldie_bits(CFG)+$clog2(CFG.die_queue_depth)-1:0] pl_wr_addr_i,
    input sched_cmd_t pl_wr_cmd_i,
    // Operation to the channel sequencer
    output logic op_valid_o,
    input logic op_ready_i,
    output nand_op_t op_o
);

  localparam int unsigned DIES = CFG.dies_per_channel;
  localparam int unsigned DIE_IDX = (DIES <= 2) ? 1 : $clog2(DIES);
  localparam int unsigned LDIE_BITS = idn_cfg_pkg::ldie_bits(CFG);
  localparam int unsigned SLOT_BITS = $clog2(CFG.die_queue_depth);
  localparam int unsigned RAM_DEPTH = DIES * CFG.die_queue_depth;
  localparam int unsigned RAM_ABITS = LDIE_BITS + SLOT_BITS;
  localparam int unsigned SECTORS = CFG.page_sectors;
  localparam int unsigned FRM_BITS = idn_cfg_pkg::frame_bits(CFG);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_sched_chan: invalid configuration");
  end
  if ($bits(sched_cmd_t) <= 1 || $bits(nand_op_t) <= 1) begin : gen_type_check
    $error("idn_sched_chan: type parameters must be overridden");
  end

  typedef struct packed {
    logic [SECTORS-1:0]             mask;
    logic [idn_cfg_pkg::T_BITS-1:0] t;
    logic                           raw;
    logic [FRM_BITS-1:0]            frame;
  } payload_t;

  localparam int unsigned PL_BITS = $bits(payload_t);

  typedef enum logic [2:0] {
    CH_IDLE,  // waiting for a proposal
    CH_RD0,   // payload read of plane 0
    CH_RD1,   // plane 0 payload back; payload read of plane 1
    CH_CAP1,  // plane 1 payload back
    CH_OUT    // op offered to the sequencer
  } ch_state_e;

  ch_state_e                              state_q;
  ch_state_e                              state_d;
  nand_op_t                               op_q;
  logic      [DIE_IDX-1:0]                die_q;
  logic      [        1:0][SLOT_BITS-1:0] slot_q;

  // ---------------------------------------------------------------------------------------
  // Pick: reads first, then round-robin.
  // ---------------------------------------------------------------------------------------
  logic      [   DIES-1:0]                req_rd;
  logic      [   DIES-1:0]                req;
  logic      [   DIES-1:0]                gnt;
  logic      [DIE_IDX-1:0]                gnt_idx;
  logic                                   gnt_valid;
  logic                                   pick;

  logic                                   hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_next_i;
    end
  end

  assign req_rd = prop_valid_i & prop_read_i;
  assign req    = (state_q == CH_IDLE && !hold_q) ?
                  ((req_rd != '0) ? req_rd : prop_valid_i) : '0;
  assign pick   = gnt_valid;
  assign pick_o = gnt;

  idn_rr_arb #(
      .N(DIES)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .ack_i  (pick),
      .gnt_o  (gnt),
      .idx_o  (gnt_idx),
      .valid_o(gnt_valid)
  );

  // ---------------------------------------------------------------------------------------
  // Payload RAM.
  // ---------------------------------------------------------------------------------------
  payload_t                 wr_pl;
  logic                     rd_en;
  logic     [RAM_ABITS-1:0] rd_addr;
  logic     [  PL_BITS-1:0] rd_data;
  payload_t                 rd_pl;

  assign wr_pl = '{
          mask: pl_wr_cmd_i.mask,
          t: pl_wr_cmd_i.t,
          raw: pl_wr_cmd_i.raw,
          frame: pl_wr_cmd_i.frame
      };
  assign rd_en = (state_q == CH_RD0) || ((state_q == CH_RD1) && op_q.two_plane);
  assign rd_addr = {LDIE_BITS'(die_q), slot_q[(state_q==CH_RD1)?1 : 0]};
  assign rd_pl = payload_t'(rd_data);

  idn_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(PL_BITS)
  ) u_payload_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pl_wr_en_i),
      .wr_addr_i(pl_wr_addr_i),
      .wr_data_i(wr_pl),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  always_comb begin
    slot_free_valid_o = '0;
    if (rd_en) begin
      slot_free_valid_o[die_q] = 1'b1;
    end
  end
  assign slot_free_o = rd_addr[SLOT_BITS-1:0];

  // ---------------------------------------------------------------------------------------
  // Dispatch sequence.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CH_IDLE: if (pick) state_d = CH_RD0;
      CH_RD0:  state_d = CH_RD1;
      CH_RD1:  state_d = op_q.two_plane ? CH_CAP1 : CH_OUT;
      CH_CAP1: state_d = CH_OUT;
      CH_OUT:  if (op_ready_i) state_d = CH_IDLE;
      default: state_d = CH_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CH_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // The picked die's proposal by a one-hot AND-OR select on the grant.
  sched_cmd_t [1:0]                pick_cmd;
  logic       [1:0][SLOT_BITS-1:0] pick_slot;

  always_comb begin
    pick_cmd  = '0;
    pick_slot = '0;
    for (int unsigned k = 0; k < DIES; k++) begin
      pick_cmd  = pick_cmd | (prop_cmd_i[k] & {$bits(pick_cmd) {gnt[k]}});
      pick_slot = pick_slot | (prop_slot_i[k] & {$bits(pick_slot) {gnt[k]}});
    end
  end

  // Op register: search fields at the pick, payload as it returns from the RAM.
  always_ff @(posedge clk_i) begin
    if ((state_q == CH_IDLE) && pick) begin
      die_q           <= gnt_idx;
      slot_q          <= pick_slot;
      op_q            <= '0;
      op_q.two_plane  <= (prop_two_i & gnt) != '0;
      op_q.preempt    <= (prop_preempt_i & gnt) != '0;
      op_q.cache_next <= (prop_cache_i & gnt) != '0;
      op_q.plane      <= pick_cmd;
    end
    if (state_q == CH_RD1) begin
      op_q.plane[0].mask  <= rd_pl.mask;
      op_q.plane[0].t     <= rd_pl.t;
      op_q.plane[0].raw   <= rd_pl.raw;
      op_q.plane[0].frame <= rd_pl.frame;
      if (!op_q.two_plane) begin
        op_q.plane[1].mask  <= rd_pl.mask;
        op_q.plane[1].t     <= rd_pl.t;
        op_q.plane[1].raw   <= rd_pl.raw;
        op_q.plane[1].frame <= rd_pl.frame;
      end
    end
    if (state_q == CH_CAP1) begin
      op_q.plane[1].mask  <= rd_pl.mask;
      op_q.plane[1].t     <= rd_pl.t;
      op_q.plane[1].raw   <= rd_pl.raw;
      op_q.plane[1].frame <= rd_pl.frame;
    end
  end

  assign op_valid_o = (state_q == CH_OUT);
  assign op_o       = op_q;

  // Payload fields of the written command that the RAM does not keep.
  logic unused_wr_fields;
  assign unused_wr_fields = ^{pl_wr_cmd_i.tag, pl_wr_cmd_i.op, pl_wr_cmd_i.die,
                              pl_wr_cmd_i.block, pl_wr_cmd_i.page, pl_wr_cmd_i.retry_idx};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_pick_onehot :
  assert property (@(posedge clk_i) $onehot0(pick_o));
  assert_op_valid_held :
  assert property (@(posedge clk_i) (op_valid_o && !op_ready_i) |=> op_valid_o);
  assert_op_stable :
  assert property (@(posedge clk_i) (op_valid_o && !op_ready_i) |=> $stable(op_o));
  assert_pick_on_proposal :
  assert property (@(posedge clk_i) ((pick_o & ~prop_valid_i) == '0));
`endif

endmodule
