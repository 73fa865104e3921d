// idn_fifo_sync_props: proof wrapper of idn_fifo_sync. Instantiates the FIFO, keeps a
// reference fill level (pushes minus pops since reset or flush) and one tracked entry, and
// checks the contract of doc/units/common.rst: count_o is the fill level, no overflow and
// no underflow (in_ready_o low exactly when full, out_valid_o high exactly when not empty,
// so an entry is readable from the cycle after its write), entries leave in write order
// with their data, and a waiting output keeps valid and data. The tracked entry is the one
// written while track_i is high and no other entry is tracked (track_i is a free input of
// the proof, random in simulation). The write side is assumed to keep valid and data until
// ready, except across a flush. Under FORMAL the checks are immediate assertions for Yosys
// read_slang; otherwise the same properties are concurrent SVA for Verilator.
module idn_fifo_sync_props #(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned DATA_W = 2,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    // Write side
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [DATA_W-1:0] in_data_i,
    // Read side
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [DATA_W-1:0] out_data_o,
    // Fill level
    output logic [ CNT_W-1:0] count_o,
    // Proof choice: track the entry written in this cycle
    input  logic              track_i
);

  // The model level has one bit more than count_o, so an overflow cannot wrap it.
  localparam int unsigned MODEL_W = CNT_W + 1;

  typedef logic [DATA_W-1:0] data_t;

  idn_fifo_sync #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------------------
  logic                push;
  logic                pop;
  logic  [MODEL_W-1:0] level_q;
  logic  [MODEL_W-1:0] level_d;
  logic                trk_q;
  logic  [MODEL_W-1:0] trk_ahead_q;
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

  // Tracked entry: the number of entries ahead of it counts down with each pop; it leaves
  // with the pop made while none is ahead.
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
  // Values of the previous cycle; past_q is high when that cycle was out of reset.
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
      assert_count_is_fill_level : assert (MODEL_W'(count_o) == level_q);
      assert_level_within_depth : assert (level_q <= MODEL_W'(DEPTH));
      assert_ready_low_only_when_full : assert (in_ready_o == (level_q != MODEL_W'(DEPTH)));
      assert_valid_high_when_not_empty : assert (out_valid_o == (level_q != '0));
      assert_tracked_entry_held : assert (!trk_q || (trk_ahead_q < level_q));
      assert_data_in_order : assert (!trk_head || (out_valid_o && (out_data_o == trk_data_q)));
    end
    if (rst_ni && past_q && out_waiting_q) begin
      assert_out_valid_held : assert (out_valid_o);
      assert_out_data_stable : assert (out_data_o == out_data_q);
    end
  end

  // Reachability (cover task): the tracked entry leaves a full FIFO while a write waits,
  // and a flush empties a FIFO that holds entries.
  always_comb begin
    if (rst_ni) begin
      cover_tracked_read_when_full :
      cover (trk_head && pop && (level_q == MODEL_W'(DEPTH)) && in_valid_i);
      cover_flush_when_not_empty : cover (flush_i && (level_q != '0));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_in_valid_held :
  assume property (@(posedge clk_i) in_waiting |=> in_valid_i);
  assume_in_data_stable :
  assume property (@(posedge clk_i) in_waiting |=> $stable(in_data_i));

  assert_count_is_fill_level :
  assert property (@(posedge clk_i) MODEL_W'(count_o) == level_q);
  assert_level_within_depth :
  assert property (@(posedge clk_i) level_q <= MODEL_W'(DEPTH));
  assert_ready_low_only_when_full :
  assert property (@(posedge clk_i) in_ready_o == (level_q != MODEL_W'(DEPTH)));
  assert_valid_high_when_not_empty :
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
