// idn_wrr_arb_props: proof wrapper of idn_wrr_arb. Instantiates the arbiter (weights on a
// packed port, passed to the arbiter's unpacked one) and checks the contract of
// doc/units/common.rst: grant one-hot, only to requesters, given whenever any requester
// asks, idx_o its index; a grant not acknowledged is held while its request stays high;
// a requester gets at most its weight (0 counts as 1) consecutive used grants decided
// while others requested (a held grant counts as decided when it was first given); a
// burst owner that keeps requesting keeps the grant until its weight of used grants is
// reached (a burst restarts when the owner drops its request or another requester wins);
// a held request waits at most the sum of the other requesters' weights in used grants to
// others. Requests and ack_i are unconstrained; the weights are assumed to change only in
// reset. Under FORMAL the checks are immediate assertions for Yosys read_slang; otherwise
// the same properties are concurrent SVA for Verilator.
module idn_wrr_arb_props #(
    parameter  int unsigned N           = 3,
    parameter  int unsigned WEIGHT_BITS = 2,
    localparam int unsigned IDX_BITS    = (N <= 2) ? 1 : $clog2(N)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Requests and weights
    input  logic [       N-1:0]                  req_i,
    input  logic [       N-1:0][WEIGHT_BITS-1:0] weights_i,
    // Grant
    input  logic                                 ack_i,
    output logic [       N-1:0]                  gnt_o,
    output logic [IDX_BITS-1:0]                  idx_o,
    output logic                                 valid_o
);

  // A run counts to the largest weight; a wait counts to the sum of N - 1 largest weights.
  // One more bit each shows a count past its bound.
  localparam int unsigned WEIGHT_MAX = (1 << WEIGHT_BITS) - 1;
  localparam int unsigned RUN_W = WEIGHT_BITS + 1;
  localparam int unsigned WAIT_W = $clog2(N * WEIGHT_MAX + 1) + 1;

  logic [WEIGHT_BITS-1:0] weights[N];

  for (genvar i = 0; i < N; i++) begin : gen_weights
    assign weights[i] = weights_i[i];
  end

  idn_wrr_arb #(
      .N          (N),
      .WEIGHT_BITS(WEIGHT_BITS)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .weights_i(weights),
      .ack_i    (ack_i),
      .gnt_o    (gnt_o),
      .idx_o    (idx_o),
      .valid_o  (valid_o)
  );

  // ------------------------------------------------------------------------------------
  // Reference
  // ------------------------------------------------------------------------------------
  logic              used;
  logic              stall;
  logic              gnt_onehot0;
  logic              gnt_to_requester;
  logic              idx_matches;
  logic [ RUN_W-1:0] quota            [N];
  logic [WAIT_W-1:0] wait_bound       [N];
  logic [     N-1:0] others_req;
  logic [ RUN_W-1:0] run_q            [N];
  logic [WAIT_W-1:0] wait_q           [N];
  logic [     N-1:0] run_grant;
  logic [     N-1:0] run_below;
  logic [     N-1:0] wait_grant;
  logic [     N-1:0] wait_below;

  assign used             = ack_i && valid_o;
  assign stall            = valid_o && !ack_i;
  assign gnt_onehot0      = ((gnt_o & (gnt_o - 1'b1)) == '0);
  assign gnt_to_requester = ((gnt_o & ~req_i) == '0);
  assign idx_matches      = !valid_o || gnt_o[idx_o];

  // Grants per burst: the weight, a weight of 0 counting as 1.
  for (genvar i = 0; i < N; i++) begin : gen_quota
    assign quota[i] = (weights_i[i] == '0) ? RUN_W'(1) : RUN_W'(weights_i[i]);
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wait_bound[i] = '0;
      for (int unsigned j = 0; j < N; j++) begin
        if (j != i) begin
          wait_bound[i] = wait_bound[i] + WAIT_W'(quota[j]);
        end
      end
    end
  end

  // A grant is decided in a cycle unless it is held (the last cycle stalled and its
  // request stays high); contested says others requested when it was decided.
  logic         ref_past_q;
  logic         ref_stall_q;
  logic [N-1:0] ref_gnt_q;
  logic         held;
  logic         contested;
  logic         contested_q;

  assign held      = ref_past_q && ref_stall_q && ((req_i & ref_gnt_q) != '0);
  assign contested = held ? contested_q : others_req[idx_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_past_q  <= 1'b0;
      ref_stall_q <= 1'b0;
      ref_gnt_q   <= '0;
      contested_q <= 1'b0;
    end else begin
      ref_past_q  <= 1'b1;
      ref_stall_q <= stall;
      ref_gnt_q   <= gnt_o;
      contested_q <= contested;
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_count
    assign others_req[i] = ((req_i & ~(N'(1) << i)) != '0);
    // A used grant to i decided while others requested must find the run below the quota;
    // a used grant to another while i requests must find i's wait below its bound.
    assign run_grant[i]  = used && gnt_o[i] && contested;
    assign run_below[i]  = (run_q[i] < quota[i]);
    assign wait_grant[i] = used && req_i[i] && !gnt_o[i];
    assign wait_below[i] = (wait_q[i] < wait_bound[i]);

    // Consecutive used grants to i, each decided while another requester asked.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q[i] <= '0;
      end else if (!req_i[i] || (used && !gnt_o[i])) begin
        run_q[i] <= '0;
      end else if (used && !contested) begin
        run_q[i] <= '0;
      end else if (used && (run_q[i] != '1)) begin
        run_q[i] <= run_q[i] + 1'b1;
      end
    end

    // Used grants to others while i keeps requesting.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (used && gnt_o[i])) begin
        wait_q[i] <= '0;
      end else if (used && (wait_q[i] != '1)) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
  end

  // Burst of the contract: starts with a used grant to a requester that is not in a burst,
  // counts its used grants, ends at its quota or when it drops its request.
  logic                burst_q;
  logic [IDX_BITS-1:0] burst_owner_q;
  logic [   RUN_W-1:0] burst_cnt_q;
  logic [   RUN_W-1:0] burst_cnt_next;
  logic                burst_cont;
  logic                burst_owner_req;

  assign burst_cont      = burst_q && (idx_o == burst_owner_q);
  assign burst_cnt_next  = burst_cont ? burst_cnt_q + 1'b1 : RUN_W'(1);
  assign burst_owner_req = burst_q && req_i[burst_owner_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q       <= 1'b0;
      burst_owner_q <= '0;
      burst_cnt_q   <= '0;
    end else if (used) begin
      burst_q       <= (burst_cnt_next < quota[idx_o]);
      burst_owner_q <= idx_o;
      burst_cnt_q   <= burst_cnt_next;
    end else if (burst_q && !req_i[burst_owner_q]) begin
      burst_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------------------------
`ifdef FORMAL
  logic                          init_q = 1'b1;
  logic                          past_q;
  logic                          stall_q;
  logic [N-1:0]                  gnt_q;
  logic [N-1:0][WEIGHT_BITS-1:0] weights_q;

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    gnt_q     <= gnt_o;
    weights_q <= weights_i;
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
    if (rst_ni && past_q) begin
      assume_weights_static : assume (weights_i == weights_q);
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
    if (rst_ni && burst_owner_req) begin
      assert_burst_owner_keeps_gnt : assert (gnt_o[burst_owner_q]);
    end
    if (rst_ni && past_q && stall_q && ((req_i & gnt_q) != '0)) begin
      assert_gnt_held_until_ack : assert (gnt_o == gnt_q);
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_check
    always_comb begin
      if (rst_ni && run_grant[i]) begin
        assert_at_most_weight_grants_in_a_row : assert (run_below[i]);
      end
      if (rst_ni && wait_grant[i]) begin
        assert_wait_within_others_weights : assert (wait_below[i]);
      end
    end
  end

  // Reachability (cover task): a contested run of the largest weight, and requester 0
  // served after waiting the whole bound of at least four grants.
  always_comb begin
    if (rst_ni) begin
      cover_contested_run_of_largest_weight :
      cover (run_grant[0] &&
                                                     (quota[0] == RUN_W'(WEIGHT_MAX)) &&
                                                     (run_q[0] == RUN_W'(WEIGHT_MAX - 1)));
      cover_served_after_whole_wait :
      cover (used && gnt_o[0] && (wait_bound[0] >= 4) && (wait_q[0] == wait_bound[0]));
    end
  end
`else
  default disable iff (!rst_ni);

  // Concurrent form of the properties above, for Verilator.
  assume_weights_static :
  assume property (@(posedge clk_i) 1'b1 |=> $stable(weights_i));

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
  assert_burst_owner_keeps_gnt :
  assert property (@(posedge clk_i) burst_owner_req |-> gnt_o[burst_owner_q]);
  assert_gnt_held_until_ack :
  assert property (@(posedge clk_i) stall ##1 ((req_i & ref_gnt_q) != '0) |-> (gnt_o == ref_gnt_q));

  for (genvar i = 0; i < N; i++) begin : gen_check
    assert_at_most_weight_grants_in_a_row :
    assert property (@(posedge clk_i) run_grant[i] |-> run_below[i]);
    assert_wait_within_others_weights :
    assert property (@(posedge clk_i) wait_grant[i] |-> wait_below[i]);
  end
`endif

endmodule
