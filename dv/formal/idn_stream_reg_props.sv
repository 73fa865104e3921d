// idn_stream_reg_props: proof wrapper of idn_stream_reg. Instantiates the register slice,
// keeps a reference occupancy (transfers in minus transfers out since reset or flush) and
// one tracked entry, and checks the contract of doc/units/common.rst: at most two entries
// are held, in_ready_o is high exactly while fewer than two are held and out_valid_o
// exactly while one is held (both therefore follow registered state only: ready and valid
// are cut, one cycle latency, one transfer per cycle), entries leave in order with their
// data, and a waiting output keeps valid and data. The tracked entry is the one accepted
// while track_i is high and no other entry is tracked (a free input of the proof, random in
// simulation). The input is assumed to keep valid and data until ready, except across a
// flush. Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise
// the same properties are concurrent SVA for Verilator.
module idn_stream_reg_props #(
    parameter int unsigned DATA_W = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    // Input stream
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [DATA_W-1:0] in_data_i,
    // Output stream
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [DATA_W-1:0] out_data_o,
    // Proof choice: track the entry accepted in this cycle
    input  logic              track_i
);

  // Two entries; the model level has room to show a third.
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned LEVEL_W = 2;

  typedef logic [DATA_W-1:0] data_t;

  idn_stream_reg #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  logic                push;
  logic                pop;
  logic  [LEVEL_W-1:0] level_q;
  logic  [LEVEL_W-1:0] level_d;
  logic                trk_q;
  logic  [LEVEL_W-1:0] trk_ahead_q;
  data_t               trk_data_q;
  logic                trk_arm;
  logic                trk_head;

  assign push     = in_valid_i && in_ready_o;
  assign pop      = out_valid_o && out_ready_i;
  assign trk_arm  = push && track_i && !trk_q;
  assign trk_head = trk_q && (trk_ahead_q == '0);

  always_comb begin
    level_d = level_q;
    if (push) begin
      level_d = level_d + 1'b1;
    end
    if (pop) begin
      level_d = level_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // Tracked entry: the entries ahead of it count down with each transfer out; it leaves
  // with the transfer made while none is ahead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
    end else if (flush_i) begin
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
    end else if (trk_q) begin
      if (pop && trk_head) begin
        trk_q <= 1'b0;
      end else if (pop) begin
        trk_ahead_q <= trk_ahead_q - 1'b1;
      end
    end else if (trk_arm) begin
      trk_q       <= 1'b1;
      trk_ahead_q <= pop ? level_q - 1'b1 : level_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_arm) begin
      trk_data_q <= in_data_i;
    end
  end

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
  logic in_waiting;
  logic out_waiting;

  assign in_waiting  = in_valid_i && !in_ready_o && !flush_i;
  assign out_waiting = out_valid_o && !out_ready_i && !flush_i;

`ifdef FORMAL
  logic  init_q = 1'b1;
  logic  past_q;
  logic  in_waiting_q;
  logic  out_waiting_q;
  data_t in_data_q;
  data_t out_data_q;

  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    in_data_q  <= in_data_i;
    out_data_q <= out_data_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q        <= 1'b0;
      in_waiting_q  <= 1'b0;
      out_waiting_q <= 1'b0;
    end else begin
      past_q        <= 1'b1;
      in_waiting_q  <= in_waiting;
      out_waiting_q <= out_waiting;
    end
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
    if (rst_ni && past_q && in_waiting_q) begin
      assume_in_valid_held : assume (in_valid_i);
      assume_in_data_stable : assume (in_data_i == in_data_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_at_most_two_entries : assert (level_q <= LEVEL_W'(ENTRIES));
      assert_ready_while_below_two : assert (in_ready_o == (level_q < LEVEL_W'(ENTRIES)));
      assert_valid_while_not_empty : assert (out_valid_o == (level_q != '0));
      assert_tracked_entry_held : assert (!trk_q || (trk_ahead_q < level_q));
      assert_data_in_order : assert (!trk_head || (out_valid_o && (out_data_o == trk_data_q)));
    end
    if (rst_ni && past_q && out_waiting_q) begin
      assert_out_valid_held : assert (out_valid_o);
      assert_out_data_stable : assert (out_data_o == out_data_q);
    end
  end

  // Reachability (cover task): the tracked entry leaves behind another one, from a full
  // slice, and a transfer in and out happen in one cycle.
  always_comb begin
    if (rst_ni) begin
      cover_tracked_read_when_full : cover (trk_head && pop && (level_q == LEVEL_W'(ENTRIES)));
      cover_in_and_out : cover (push && pop && (level_q == LEVEL_W'(1)));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_in_valid_held :
  assume property (@(posedge clk_i) in_waiting |=> in_valid_i);
  assume_in_data_stable :
  assume property (@(posedge clk_i) in_waiting |=> $stable(in_data_i));

  assert_at_most_two_entries :
  assert property (@(posedge clk_i) level_q <= LEVEL_W'(ENTRIES));
  assert_ready_while_below_two :
  assert property (@(posedge clk_i) in_ready_o == (level_q < LEVEL_W'(ENTRIES)));
  assert_valid_while_not_empty :
  assert property (@(posedge clk_i) out_valid_o == (level_q != '0));
  assert_tracked_entry_held :
  assert property (@(posedge clk_i) trk_q |-> (trk_ahead_q < level_q));
  assert_data_in_order :
  assert property (@(posedge clk_i) trk_head |-> (out_valid_o && (out_data_o == trk_data_q)));
  assert_out_valid_held :
  assert property (@(posedge clk_i) out_waiting |=> out_valid_o);
  assert_out_data_stable :
  assert property (@(posedge clk_i) out_waiting |=> $stable(out_data_o));
`endif

endmodule
