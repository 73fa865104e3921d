// idn_sched_cam: in-flight block CAM of one die. Holds the block address and tag of every
// command of the die that was dispatched and has no done yet: entries 0 and 1 for the
// die's operation (planes 0 and 1), entries 2 and 3 for a read that preempts it. The
// sequencer keeps at most these two operations per die in flight, so four entries are
// enough. Every queue entry of the die looks up its block in parallel.
// Latency: lookups and status are combinational on the registered entries; an insert or a
// delete is seen the next cycle.
// Handshakes: ins_valid_i and del_valid_i are one-cycle events, always accepted.
module idn_sched_cam #(
    parameter idn_cfg_pkg::idn_cfg_t CFG     = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           LOOKUPS = 8
) (
    input  logic                                                                    clk_i,
    input  logic                                                                    rst_ni,
    // Insert at dispatch: one or two planes, as the die's operation or as a preempting read
    input  logic                                                                    ins_valid_i,
    input  logic                                                                    ins_pre_i,
    input  logic                                                                    ins_two_i,
    input  logic                                                                    ins_pe_i,
    input  logic [                           1:0][  idn_cfg_pkg::tag_bits(CFG)-1:0] ins_tag_i,
    input  logic [                           1:0][idn_cfg_pkg::block_bits(CFG)-1:0] ins_block_i,
    // Delete on a done from the sequencer
    input  logic                                                                    del_valid_i,
    input  logic [idn_cfg_pkg::tag_bits(CFG)-1:0]                                   del_tag_i,
    // Block lookups of the queue entries
    input  logic [                   LOOKUPS-1:0][idn_cfg_pkg::block_bits(CFG)-1:0] lk_block_i,
    output logic [                   LOOKUPS-1:0]                                   lk_hit_o,
    // Die status
    output logic                                                                    empty_o,
    output logic                                                                    main_pe_o,
    output logic                                                                    pre_busy_o
);

  localparam int unsigned TAG_BITS = idn_cfg_pkg::tag_bits(CFG);
  localparam int unsigned BLK_BITS = idn_cfg_pkg::block_bits(CFG);
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned MAIN_BASE = 0;
  localparam int unsigned PRE_BASE = 2;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_sched_cam: invalid configuration");
  end
  if (LOOKUPS < 1) begin : gen_lookup_check
    $error("idn_sched_cam: LOOKUPS must be at least 1");
  end

  logic [ENTRIES-1:0]               valid_q;
  logic [ENTRIES-1:0]               pe_q;
  logic [ENTRIES-1:0][TAG_BITS-1:0] tag_q;
  logic [ENTRIES-1:0][BLK_BITS-1:0] block_q;
  logic [ENTRIES-1:0]               ins_sel;
  logic [ENTRIES-1:0]               del_sel;

  // Insert positions: plane p of the class goes to entry base + p.
  always_comb begin
    ins_sel = '0;
    if (ins_valid_i) begin
      ins_sel[(ins_pre_i?PRE_BASE : MAIN_BASE)]   = 1'b1;
      ins_sel[(ins_pre_i?PRE_BASE : MAIN_BASE)+1] = ins_two_i;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      del_sel[e] = del_valid_i && valid_q[e] && (tag_q[e] == del_tag_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~del_sel) | ins_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (ins_sel[e]) begin
        tag_q[e]   <= ins_tag_i[e % 2];
        block_q[e] <= ins_block_i[e % 2];
        pe_q[e]    <= ins_pe_i;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < LOOKUPS; i++) begin
      lk_hit_o[i] = 1'b0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        lk_hit_o[i] |= valid_q[e] && (block_q[e] == lk_block_i[i]);
      end
    end
  end

  assign empty_o = (valid_q == '0);
  assign pre_busy_o = valid_q[PRE_BASE] || valid_q[PRE_BASE+1];
  assign main_pe_o  = ((valid_q[MAIN_BASE] && pe_q[MAIN_BASE]) ||
                       (valid_q[MAIN_BASE + 1] && pe_q[MAIN_BASE + 1])) && !pre_busy_o;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_insert_into_free_entries :
  assert property (@(posedge clk_i) (ins_sel & valid_q & ~del_sel) == '0);
  assert_delete_hits_one_entry :
  assert property (@(posedge clk_i) $onehot0(del_sel));
  // Every done (completed, failed, timed out or flushed by a channel reset) names an
  // in-flight tag of the die and frees its entry.
  assert_done_names_an_inflight_tag :
  assert property (@(posedge clk_i) del_valid_i |-> (del_sel != '0));
`endif

endmodule
