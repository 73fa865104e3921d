// idn_rr_arb_props: proof wrapper of idn_rr_arb. Instantiates the arbiter and checks the
// contract of doc/units/common.rst: the grant is one-hot, goes only to a requester and is
// given whenever any requester asks (valid_o says so, idx_o is its index); a grant that
// was not acknowledged is held in the next cycle while its request stays high; and a
// request held high is granted within N - 1 used (acknowledged) grants to other
// requesters, checked as a safety property on a wait counter per requester. Requests and
// ack_i are unconstrained. Under FORMAL the checks are immediate assertions for Yosys
// read_slang; otherwise the same properties are concurrent SVA for Verilator.
module idn_rr_arb_props #(
    parameter  int unsigned N        = 3,
    localparam int unsigned IDX_BITS = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                ack_i,
    output logic [       N-1:0] gnt_o,
    output logic [IDX_BITS-1:0] idx_o,
    output logic                valid_o
);

  // Wait counters count up to N - 1; one more bit shows a count past the bound.
  localparam int unsigned WAIT_W = $clog2(N + 1);
  localparam int unsigned WAIT_MAX = N - 1;

  idn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ack_i  (ack_i),
      .gnt_o  (gnt_o),
      .idx_o  (idx_o),
      .valid_o(valid_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference: used grants, and per requester the used grants to others while it waits
  // ------------------------------------------------------------------------------------
  logic              used;
  logic              gnt_onehot0;
  logic              gnt_to_requester;
  logic              idx_matches;
  logic              stall;
  logic [WAIT_W-1:0] wait_q           [N];
  logic [     N-1:0] last_wait;

  assign used             = ack_i && valid_o;
  assign stall            = valid_o && !ack_i;
  assign gnt_onehot0      = ((gnt_o & (gnt_o - 1'b1)) == '0);
  assign gnt_to_requester = ((gnt_o & ~req_i) == '0);
  assign idx_matches      = !valid_o || gnt_o[idx_o];

  // Grant of the previous cycle, for the rule that a grant not acknowledged is held.
  logic [N-1:0] gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= '0;
    end else begin
      gnt_q <= gnt_o;
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_wait
    // A requester at the bound must win the next used grant.
    assign last_wait[i] = req_i[i] && (wait_q[i] == WAIT_W'(WAIT_MAX));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (used && gnt_o[i])) begin
        wait_q[i] <= '0;
      end else if (used && (wait_q[i] != WAIT_W'(N))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic init_q = 1'b1;
  logic past_q;
  logic stall_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q  <= 1'b0;
      stall_q <= 1'b0;
    end else begin
      past_q  <= 1'b1;
      stall_q <= stall;
    end
  end

  always_comb begin
    if (init_q) begin
      assume_starts_in_reset : assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert_gnt_onehot : assert (gnt_onehot0);
      assert_gnt_only_to_requester : assert (gnt_to_requester);
      assert_valid_when_any_request : assert (valid_o == (req_i != '0));
      assert_gnt_when_any_request : assert ((req_i == '0) || (gnt_o != '0));
      assert_idx_names_granted : assert (idx_matches);
    end
    if (rst_ni && past_q && stall_q && ((req_i & gnt_q) != '0)) begin
      assert_gnt_held_until_ack : assert (gnt_o == gnt_q);
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_wait_check
    always_comb begin
      if (rst_ni) begin
        assert_wait_within_bound : assert (wait_q[i] <= WAIT_W'(WAIT_MAX));
      end
      if (rst_ni && last_wait[i] && used) begin
        assert_held_request_granted_in_time : assert (gnt_o[i]);
      end
    end
  end

  // Reachability (cover task): the last requester is served at the wait bound, and a
  // stalled grant is held while a lower requester asks as well.
  always_comb begin
    if (rst_ni) begin
      cover_served_at_wait_bound : cover (last_wait[N-1] && used && gnt_o[N-1]);
      cover_held_gnt_with_other_request :
      cover (past_q && stall_q && ((req_i & gnt_q) != '0) && req_i[0] && !gnt_o[0]);
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assert_gnt_onehot :
  assert property (@(posedge clk_i) gnt_onehot0);
  assert_gnt_only_to_requester :
  assert property (@(posedge clk_i) gnt_to_requester);
  assert_valid_when_any_request :
  assert property (@(posedge clk_i) valid_o == (req_i != '0));
  assert_gnt_when_any_request :
  assert property (@(posedge clk_i) (req_i != '0) |-> (gnt_o != '0));
  assert_idx_names_granted :
  assert property (@(posedge clk_i) idx_matches);
  assert_gnt_held_until_ack :
  assert property (@(posedge clk_i) stall ##1 ((req_i & gnt_q) != '0) |-> (gnt_o == gnt_q));

  for (genvar i = 0; i < N; i++) begin : gen_wait_check
    assert_wait_within_bound :
    assert property (@(posedge clk_i) wait_q[i] <= WAIT_W'(WAIT_MAX));
    assert_held_request_granted_in_time :
    assert property (@(posedge clk_i) (last_wait[i] && used) |-> gnt_o[i]);
  end
`endif

endmodule
