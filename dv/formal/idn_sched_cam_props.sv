// idn_sched_cam_props: proof wrapper of idn_sched_cam in the boot configuration with
// NUM_TAGS tags and NUM_BLOCKS blocks per die (the CAM's widths follow them). Keeps a
// reference model of the die's in-flight commands indexed by tag (in flight, block,
// preempting read, program or erase), a structure unlike the CAM's four entries, and
// checks the ordering rule of the die scheduler's unit document: a lookup hits exactly
// when a command in flight has that block (a hit missing would let a later command to the
// block overtake; a stale hit after the done would hold the block back forever), and the
// die status (empty, preempting read busy, program or erase in flight) matches the model.
// The scheduler is assumed to keep at most one operation of each class (the die's
// operation, a preempting read) in flight, with tags not in flight and distinct planes,
// and the sequencer to send a done only for a tag in flight.
// Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise the
// same properties are concurrent SVA for Verilator.
// The boot configuration with the tag and block counts of the proof.
function automatic idn_cfg_pkg::idn_cfg_t proof_cfg(input int unsigned tags,
                                                    input int unsigned blocks);
  proof_cfg                = idn_cfg_pkg::CFG_BOOT;
  proof_cfg.num_tags       = tags;
  proof_cfg.blocks_per_die = blocks;
endfunction

module idn_sched_cam_props #(
    parameter  int unsigned           NUM_TAGS   = 4,
    parameter  int unsigned           NUM_BLOCKS = 8,
    parameter  int unsigned           LOOKUPS    = 2,
    localparam idn_cfg_pkg::idn_cfg_t CFG        = proof_cfg(NUM_TAGS, NUM_BLOCKS),
    localparam int unsigned           TAG_BITS   = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           BLK_BITS   = idn_cfg_pkg::block_bits(CFG)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ins_valid_i,
    input  logic                              ins_pre_i,
    input  logic                              ins_two_i,
    input  logic                              ins_pe_i,
    input  logic [         1:0][TAG_BITS-1:0] ins_tag_i,
    input  logic [         1:0][BLK_BITS-1:0] ins_block_i,
    input  logic                              del_valid_i,
    input  logic [TAG_BITS-1:0]               del_tag_i,
    input  logic [ LOOKUPS-1:0][BLK_BITS-1:0] lk_block_i,
    output logic [ LOOKUPS-1:0]               lk_hit_o,
    output logic                              empty_o,
    output logic                              main_pe_o,
    output logic                              pre_busy_o
);

  idn_sched_cam #(
      .CFG    (CFG),
      .LOOKUPS(LOOKUPS)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_valid_i(ins_valid_i),
      .ins_pre_i  (ins_pre_i),
      .ins_two_i  (ins_two_i),
      .ins_pe_i   (ins_pe_i),
      .ins_tag_i  (ins_tag_i),
      .ins_block_i(ins_block_i),
      .del_valid_i(del_valid_i),
      .del_tag_i  (del_tag_i),
      .lk_block_i (lk_block_i),
      .lk_hit_o   (lk_hit_o),
      .empty_o    (empty_o),
      .main_pe_o  (main_pe_o),
      .pre_busy_o (pre_busy_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference model: the commands in flight, by tag.
  // ------------------------------------------------------------------------------------
  logic [NUM_TAGS-1:0]               fl_q;
  logic [NUM_TAGS-1:0]               pre_q;
  logic [NUM_TAGS-1:0]               pe_q;
  logic [NUM_TAGS-1:0][BLK_BITS-1:0] blk_q;
  logic [NUM_TAGS-1:0]               fl_d;
  logic [NUM_TAGS-1:0]               del_hot;
  logic [NUM_TAGS-1:0]               ins_hot;
  logic [ LOOKUPS-1:0]               model_hit;
  logic                              model_pre_busy;
  logic                              model_main_pe;
  logic                              class_busy;
  logic                              ins_allowed;
  logic                              del_allowed;

  always_comb begin
    del_hot = '0;
    ins_hot = '0;
    if (del_valid_i) begin
      del_hot[del_tag_i] = 1'b1;
    end
    if (ins_valid_i) begin
      ins_hot[ins_tag_i[0]] = 1'b1;
      if (ins_two_i) begin
        ins_hot[ins_tag_i[1]] = 1'b1;
      end
    end
    fl_d = (fl_q & ~del_hot) | ins_hot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_q <= '0;
    end else begin
      fl_q <= fl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (ins_hot[t]) begin
        pre_q[t] <= ins_pre_i;
        pe_q[t]  <= ins_pe_i;
        blk_q[t] <= (32'(ins_tag_i[0]) == t) ? ins_block_i[0] : ins_block_i[1];
      end
    end
  end

  always_comb begin
    model_pre_busy = 1'b0;
    model_main_pe  = 1'b0;
    class_busy     = 1'b0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      model_pre_busy |= fl_q[t] && pre_q[t];
      model_main_pe |= fl_q[t] && !pre_q[t] && pe_q[t];
      class_busy |= fl_q[t] && !del_hot[t] && (pre_q[t] == ins_pre_i);
    end
    model_main_pe = model_main_pe && !model_pre_busy;
    for (int unsigned i = 0; i < LOOKUPS; i++) begin
      model_hit[i] = 1'b0;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        model_hit[i] |= fl_q[t] && (blk_q[t] == lk_block_i[i]);
      end
    end
  end

  // The scheduler inserts into a free class with tags not in flight and distinct planes;
  // the sequencer sends a done only for a tag in flight.
  assign ins_allowed = !ins_valid_i ||
      (!class_busy && !fl_q[ins_tag_i[0]] &&
       (!ins_two_i || (!fl_q[ins_tag_i[1]] && (ins_tag_i[0] != ins_tag_i[1]))));
  assign del_allowed = !del_valid_i || fl_q[del_tag_i];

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
      assume_insert_into_free_class : assume (ins_allowed);
      assume_done_for_tag_in_flight : assume (del_allowed);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_lookup_hits_block_in_flight : assert (lk_hit_o == model_hit);
      assert_empty_when_nothing_in_flight : assert (empty_o == (fl_q == '0));
      assert_pre_busy_with_read_in_flight : assert (pre_busy_o == model_pre_busy);
      assert_main_pe_with_program_in_flight : assert (main_pe_o == model_main_pe);
    end
  end

  // Helper invariant: the refinement map from the CAM's entries to the model (every valid
  // entry is a command in flight with its block, class and kind, every command in flight
  // has its entry, no tag in two entries). Proved like the properties; it makes them
  // inductive.
  logic map_ok;

  always_comb begin
    map_ok = 1'b1;
    for (int unsigned e = 0; e < 4; e++) begin
      if (u_dut.valid_q[e]) begin
        map_ok &= fl_q[u_dut.tag_q[e]];
        map_ok &= blk_q[u_dut.tag_q[e]] == u_dut.block_q[e];
        map_ok &= pre_q[u_dut.tag_q[e]] == (e >= 2);
        map_ok &= pe_q[u_dut.tag_q[e]] == u_dut.pe_q[e];
        for (int unsigned f = e + 1; f < 4; f++) begin
          map_ok &= !u_dut.valid_q[f] || (u_dut.tag_q[f] != u_dut.tag_q[e]);
        end
      end
    end
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      logic found;
      found = 1'b0;
      for (int unsigned e = 0; e < 4; e++) begin
        found |= u_dut.valid_q[e] && (32'(u_dut.tag_q[e]) == t);
      end
      map_ok &= !fl_q[t] || found;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_entries_map_to_model : assert (map_ok);
    end
  end

  // Reachability (cover task): both classes in flight with two planes each and a lookup
  // hit on each, and a delete and an insert of the same class in one cycle.
  always_comb begin
    if (rst_ni) begin
      cover_four_in_flight_two_hits :
      cover ((fl_q != '0) && (lk_hit_o == '1) &&
                                             model_pre_busy && model_main_pe == 1'b0 &&
                                             ($countones(
          fl_q
      ) == 4));
      cover_delete_and_insert_same_class :
      cover (del_valid_i && ins_valid_i && (pre_q[del_tag_i] == ins_pre_i));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_insert_into_free_class :
  assume property (@(posedge clk_i) ins_allowed);
  assume_done_for_tag_in_flight :
  assume property (@(posedge clk_i) del_allowed);

  assert_lookup_hits_block_in_flight :
  assert property (@(posedge clk_i) lk_hit_o == model_hit);
  assert_empty_when_nothing_in_flight :
  assert property (@(posedge clk_i) empty_o == (fl_q == '0));
  assert_pre_busy_with_read_in_flight :
  assert property (@(posedge clk_i) pre_busy_o == model_pre_busy);
  assert_main_pe_with_program_in_flight :
  assert property (@(posedge clk_i) main_pe_o == model_main_pe);
`endif

endmodule
