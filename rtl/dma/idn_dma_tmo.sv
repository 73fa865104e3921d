// idn_dma_tmo: response timers and ID quarantine of one DMA engine. Per AXI ID a counter
// of prescaler ticks runs from the host's acceptance of the transaction to its last
// response (end_i); an ID whose counter reaches TICKS + 1 ticks is offered as expired
// (the lowest such ID). The address handshake with the bridge (addr_i) records the
// transaction's place in the channel's order; the bridge keeps that order and counts the
// transactions the host has taken (acc_i, modulo 2**ACC_BITS: AR handshakes, or for
// writes both the AW and the last W beat), so the n-th is taken once the count has passed
// n, and its timer starts then (a response that arrives first ends the wait). A
// transaction still queued in the bridge is never timed as a missing response. The engine ends the expired transaction's job and
// quarantines the ID (quar_i) together with the job's other outstanding IDs: a quarantined
// ID's timer is stopped, and its bit stays set until its real last response arrives
// (end_i), so that response is recognised as late and dropped by the engine.
// Resolution: the prescaler period is P = floor(timeout / TICKS) + 1 cycles (idn_dma), so
// a transaction expires between TICKS * P + 1 > timeout and (TICKS + 1) * P cycles after
// its acceptance is seen.
// Latency: a timer starts the cycle after acc_i passes its address; exp_valid_o rises the
// cycle after the expiring tick; quar_i takes effect in the next cycle (quar_o,
// exp_valid_o). Handshakes: none; addr_i, end_i and quar_i are events.
module idn_dma_tmo #(
    parameter  int unsigned NUM_IDS  = 32,
    parameter  int unsigned TICKS    = 8,
    // Width of the host-side handshake count
    parameter  int unsigned ACC_BITS = 7,
    localparam int unsigned IDX_BITS = (NUM_IDS <= 2) ? 1 : $clog2(NUM_IDS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Shared prescaler tick
    input  logic                tick_i,
    // Address handshake of a transaction with the bridge, the host-side handshakes of the
    // channel (binary, core domain), and the transaction's last response (the ID is freed)
    input  logic                addr_i,
    input  logic [IDX_BITS-1:0] addr_id_i,
    input  logic [ACC_BITS-1:0] acc_i,
    input  logic                end_i,
    input  logic [IDX_BITS-1:0] end_id_i,
    // IDs whose job ends now: their responses are still due and will be dropped
    input  logic [ NUM_IDS-1:0] quar_i,
    // Lowest expired ID that is not quarantined (level)
    output logic                exp_valid_o,
    output logic [IDX_BITS-1:0] exp_id_o,
    // Quarantined IDs; some address waits for the host's acceptance
    output logic [ NUM_IDS-1:0] quar_o,
    output logic                await_any_o
);

  if (NUM_IDS < 1 || TICKS < 1 || ACC_BITS < 2 || (1 << (ACC_BITS - 1)) < 2 * NUM_IDS)
  begin : gen_param_check
    $error("idn_dma_tmo: NUM_IDS, TICKS at least 1; ACC_BITS must cover twice the IDs");
  end

  logic [ NUM_IDS-1:0] run_q;
  logic [ NUM_IDS-1:0] quar_q;
  logic [ACC_BITS-1:0] iss_q;
  logic [ACC_BITS-1:0] seq_q      [NUM_IDS];
  logic [ NUM_IDS-1:0] await_q;
  logic [ NUM_IDS-1:0] accepted;
  logic [ NUM_IDS-1:0] addr_m;
  logic [ NUM_IDS-1:0] start_m;
  logic [ NUM_IDS-1:0] end_m;
  logic [ NUM_IDS-1:0] expired;
  logic [ NUM_IDS-1:0] exp_pulse;
  logic [ NUM_IDS-1:0] exp_lowest;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      addr_m[i] = addr_i && (addr_id_i == IDX_BITS'(i));
      end_m[i]  = end_i && (end_id_i == IDX_BITS'(i));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Host acceptance. Each address taken by the bridge records its place in the channel's
  // order (iss_q before the handshake); it is accepted once the host-side count has passed
  // that place. The addresses not yet seen accepted each hold an ID, so the count lags an
  // awaiting address's place by fewer than NUM_IDS, and once past it leads by a few:
  // modulo 2**ACC_BITS the difference is in the upper half or zero while the address waits
  // and in the lower half once it is accepted.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q <= '0;
    end else if (addr_i) begin
      iss_q <= iss_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      if (addr_m[i]) begin
        seq_q[i] <= iss_q;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      logic [ACC_BITS-1:0] lead;
      lead        = acc_i - seq_q[i];
      accepted[i] = (lead != '0) && !lead[ACC_BITS-1];
      start_m[i]  = await_q[i] && accepted[i] && !end_m[i];
    end
  end

  // An address waits from its bridge handshake to its acceptance or, should the response
  // be seen first (the count crosses a synchronizer), to its response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      await_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (addr_m[i]) begin
          await_q[i] <= 1'b1;
        end else if (start_m[i] || end_m[i]) begin
          await_q[i] <= 1'b0;
        end
      end
    end
  end

  assign await_any_o = (await_q != '0);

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

  // A timer runs from the host's acceptance of a transaction that is not quarantined; the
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
  default disable iff (!rst_ni); assert_addr_id_below_limit :
  assert property (@(posedge clk_i) addr_i |-> (32'(addr_id_i) < NUM_IDS));
  assert_end_id_below_limit :
  assert property (@(posedge clk_i) end_i |-> (32'(end_id_i) < NUM_IDS));
  assert_addr_on_idle_id :
  assert property (@(posedge clk_i) addr_i |-> (!run_q[addr_id_i] && !await_q[addr_id_i]));
  assert_start_on_idle_timer :
  assert property (@(posedge clk_i) (start_m & run_q) == '0);
  // Host handshakes counted between two core cycles at most (host clock below twice the
  // core clock, plus synchronizer skew).
  localparam int unsigned ACC_STEP = 4;
  for (genvar i = 0; i < NUM_IDS; i++) begin : gen_await_assert
    // While an address waits the count is behind it by less than half the range, or has
    // just passed it (a few host handshakes per core cycle).
    assert_awaiting_count_within_half_range :
    assert property (@(posedge clk_i)
      await_q[i] |-> ((32'(ACC_BITS'(seq_q[i] - acc_i)) < (1 << (ACC_BITS - 1))) ||
                      (32'(ACC_BITS'(acc_i - seq_q[i])) <= ACC_STEP)));
  end
  assert_expired_lowest_onehot :
  assert property (@(posedge clk_i) $onehot0(exp_lowest));
  assert_expired_not_quarantined :
  assert property (@(posedge clk_i) exp_valid_o |-> !quar_q[exp_id_o]);
  assert_addr_and_end_differ :
  assert property (@(posedge clk_i) (addr_i && end_i) |-> (addr_id_i != end_id_i));
`endif

endmodule
