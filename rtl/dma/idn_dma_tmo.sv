// idn_dma_tmo: response timers and ID quarantine of one DMA engine. Per AXI ID a counter
// of prescaler ticks runs from the transaction's address handshake (start_i) to its last
// response (end_i); an ID whose counter reaches TICKS + 1 ticks is offered as expired
// (the lowest such ID). The engine ends the expired transaction's job and quarantines the
// ID (quar_i) together with the job's other outstanding IDs: a quarantined ID's timer is
// stopped, and its bit stays set until its real last response arrives (end_i), so that
// response is recognised as late and dropped by the engine.
// Resolution: the prescaler period is P = floor(timeout / TICKS) + 1 cycles (idn_dma), so
// a transaction expires between TICKS * P + 1 > timeout and (TICKS + 1) * P cycles after
// its address handshake.
// Latency: exp_valid_o rises the cycle after the expiring tick; quar_i takes effect in the
// next cycle (quar_o, exp_valid_o). Handshakes: none; start_i, end_i and quar_i are events.
module idn_dma_tmo #(
    parameter  int unsigned NUM_IDS  = 32,
    parameter  int unsigned TICKS    = 8,
    localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Shared prescaler tick
    input  logic                tick_i,
    // Address handshake of a transaction, and its last response (the ID is freed)
    input  logic                start_i,
    input  logic [IDX_BITS-1:0] start_id_i,
    input  logic                end_i,
    input  logic [IDX_BITS-1:0] end_id_i,
    // IDs whose job ends now: their responses are still due and will be dropped
    input  logic [ NUM_IDS-1:0] quar_i,
    // Lowest expired ID that is not quarantined (level)
    output logic                exp_valid_o,
    output logic [IDX_BITS-1:0] exp_id_o,
    // Quarantined IDs
    output logic [ NUM_IDS-1:0] quar_o
);

  if (NUM_IDS < 1 || TICKS < 1) begin : gen_param_check
    $error("idn_dma_tmo: NUM_IDS and TICKS must be at least 1");
  end

  logic [NUM_IDS-1:0] run_q;
  logic [NUM_IDS-1:0] quar_q;
  logic [NUM_IDS-1:0] start_m;
  logic [NUM_IDS-1:0] end_m;
  logic [NUM_IDS-1:0] expired;
  logic [NUM_IDS-1:0] exp_pulse;
  logic [NUM_IDS-1:0] exp_lowest;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      start_m[i] = start_i && (start_id_i == IDX_BITS'(i));
      end_m[i]   = end_i && (end_id_i == IDX_BITS'(i));
    end
  end

  assign exp_lowest  = expired & (~expired + 1'b1);
  assign exp_valid_o = (expired != '0);
  assign quar_o      = quar_q;

  // One-hot to index, AND-OR.
  always_comb begin
    exp_id_o = '0;
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      exp_id_o |= exp_lowest[i] ? IDX_BITS'(i) : '0;
    end
  end

  // A timer runs from the address handshake of a transaction that is not quarantined; the
  // last response or a quarantine stops it. Its tick counter is cleared while it is stopped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (end_m[i] || quar_i[i]) begin
          run_q[i] <= 1'b0;
        end else if (start_m[i] && !quar_q[i]) begin
          run_q[i] <= 1'b1;
        end
      end
    end
  end

  idn_dma_wait #(
      .NUM  (NUM_IDS),
      .TICKS(TICKS)
  ) u_timers (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tick_i),
      .wait_i     (run_q),
      .clr_i      ('0),
      .exp_o      (expired),
      .exp_pulse_o(exp_pulse)
  );

  // Expiry is taken from the level; the pulse is not needed here.
  logic unused_exp_pulse;
  assign unused_exp_pulse = ^exp_pulse;

  // Quarantine: set when the ID's job ends before its response, cleared by that response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quar_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (end_m[i]) begin
          quar_q[i] <= 1'b0;
        end else if (quar_i[i]) begin
          quar_q[i] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_start_id_below_limit :
  assert property (@(posedge clk_i) start_i |-> (32'(start_id_i) < NUM_IDS));
  assert_end_id_below_limit :
  assert property (@(posedge clk_i) end_i |-> (32'(end_id_i) < NUM_IDS));
  assert_start_on_idle_timer :
  assert property (@(posedge clk_i) start_i |-> !run_q[start_id_i]);
  assert_expired_lowest_onehot :
  assert property (@(posedge clk_i) $onehot0(exp_lowest));
  assert_expired_not_quarantined :
  assert property (@(posedge clk_i) exp_valid_o |-> !quar_q[exp_id_o]);
  assert_start_and_end_differ :
  assert property (@(posedge clk_i) (start_i && end_i) |-> (start_id_i != end_id_i));
`endif

endmodule
