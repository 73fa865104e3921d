// idn_fe_regul: per-ring bandwidth regulators at the hand-over of descriptors to
// validation. Ring r is regulated while rate_i[r] (REG_RING_RATE[15:0]) is not zero: its
// token bucket gains rate_i[r] bytes every RING_RATE_PERIOD core cycles, up to depth_i[r]
// (REG_RING_BURST), and is charged at each hand-over of the ring by the command's data
// bytes (take_sectors_i times sector_bytes, a shift). A regulated ring whose bucket is not
// positive is passed over (pass_o low) unless its work-conserving bit (wc_i) is set and no
// other ring is ready to hand over with its bucket positive or unregulated; such a
// hand-over is not charged, so a bucket goes negative by at most one command's charge. The
// bucket is kept as its distance below the depth (deficit, clamped at zero at a refill, so
// the bucket never exceeds its depth). An unregulated ring's bucket stays full.
// Latency: a hand-over is charged in the deficit two cycles later and seen in pass_o one
// cycle after that; meanwhile hold_o[r] is high for the regulated ring, so its next
// hand-over waits for the charge. A refill reaches pass_o three cycles after its tick.
// Handshake: take_i is a per-cycle strobe with take_ring_i and take_sectors_i.
module idn_fe_regul #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG     = idn_cfg_pkg::CFG_DATACENTER,
    parameter  int unsigned           SECT_W  = 5,
    localparam int unsigned           NR      = 4,
    localparam int unsigned           RING_W  = 2,
    localparam int unsigned           RATE_W  = 16,
    localparam int unsigned           DEPTH_W = 24
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Registers
    input  logic [    NR-1:0][ RATE_W-1:0] rate_i,
    input  logic [    NR-1:0]              wc_i,
    input  logic [    NR-1:0][DEPTH_W-1:0] depth_i,
    // Rings with a descriptor at the head of their buffer
    input  logic [    NR-1:0]              ready_i,
    // Hand-over of a descriptor
    input  logic                           take_i,
    input  logic [RING_W-1:0]              take_ring_i,
    input  logic [SECT_W-1:0]              take_sectors_i,
    // Rings that may be handed over, and rings whose charge is on its way
    output logic [    NR-1:0]              pass_o,
    output logic [    NR-1:0]              hold_o
);

  import idn_enc_pkg::RING_RATE_PERIOD;

  localparam int unsigned SB_SHIFT = $clog2(CFG.sector_bytes);
  localparam int unsigned PER_W = $clog2(RING_RATE_PERIOD);
  // Largest charge: every bit of a sector mask.
  localparam int unsigned CHG_W = SECT_W + SB_SHIFT;
  // Deficit: up to the depth plus one charge; the per-cycle change: a charge less a refill.
  localparam int unsigned DEF_W = ((DEPTH_W > CHG_W) ? DEPTH_W : CHG_W) + 1;
  localparam int unsigned DELTA_W = ((RATE_W > CHG_W) ? RATE_W : CHG_W) + 1;
  // Cycles from a hand-over to its charge in pass_o.
  localparam int unsigned HOLD_CYCLES = 3;
  localparam int unsigned HOLD_W = 2;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_regul: invalid configuration");
  end
  if (CFG.sector_bytes != (1 << SB_SHIFT)) begin : gen_sector_check
    $error("idn_fe_regul: sector_bytes must be a power of two (the charge is a shift)");
  end
  if (RING_RATE_PERIOD != (1 << PER_W) || PER_W < 1) begin : gen_period_check
    $error("idn_fe_regul: RING_RATE_PERIOD must be a power of two of at least 2");
  end
  if (CFG.num_rings != NR) begin : gen_ring_check
    $error("idn_fe_regul: four rings");
  end
  if (DEF_W < DELTA_W) begin : gen_width_check
    $error("idn_fe_regul: the deficit is wider than its per-cycle change");
  end
  if (HOLD_CYCLES >= (1 << HOLD_W)) begin : gen_hold_check
    $error("idn_fe_regul: HOLD_W too narrow for HOLD_CYCLES");
  end

  logic [ PER_W-1:0]              period_q;
  logic                           tick_q;
  logic                           take_q;
  logic                           take_charged;
  logic [RING_W-1:0]              take_ring_q;
  logic [SECT_W-1:0]              take_sectors_q;
  logic [    NR-1:0]              regulated;
  logic [    NR-1:0][DELTA_W-1:0] delta_q;
  logic [    NR-1:0][  DEF_W-1:0] deficit_q;
  logic [    NR-1:0]              positive_q;
  logic [    NR-1:0][ HOLD_W-1:0] hold_q;
  logic [    NR-1:0]              strict_pass;

  always_comb begin : proc_regulated
    for (int unsigned r = 0; r < NR; r++) begin
      regulated[r] = (rate_i[r] != '0);
    end
  end

  // A hand-over is charged when its ring passed with a positive bucket (or unregulated);
  // one under the work-conserving rule is not.
  assign take_charged = take_i && strict_pass[take_ring_i];

  // Refill period and the hand-over, registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      tick_q   <= 1'b0;
      take_q   <= 1'b0;
    end else begin
      period_q <= period_q + PER_W'(1);
      tick_q   <= (period_q == '1);
      take_q   <= take_charged;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_charged) begin
      take_ring_q    <= take_ring_i;
      take_sectors_q <= take_sectors_i;
    end
  end

  // Per cycle and ring: the charge of the registered hand-over less the refill of a tick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        logic signed [DELTA_W-1:0] charge;
        logic signed [DELTA_W-1:0] refill;
        charge = (take_q && (take_ring_q == RING_W'(r))) ?
            $signed(DELTA_W'(CHG_W'(take_sectors_q) << SB_SHIFT)) : '0;
        refill = tick_q ? $signed(DELTA_W'(rate_i[r])) : '0;
        delta_q[r] <= DELTA_W'(charge - refill);
      end
    end
  end

  // The deficit plus a signed change (an element of a packed array is unsigned: the change
  // is sign-extended here).
  function automatic logic signed [DEF_W:0] deficit_sum(input logic [DEF_W-1:0] deficit,
                                                        input logic [DELTA_W-1:0] delta);
    logic signed [DEF_W:0] change;
    change = $signed({{(DEF_W + 1 - DELTA_W) {delta[DELTA_W-1]}}, delta});
    return $signed({1'b0, deficit}) + change;
  endfunction

  // Deficit: the bucket's distance below its depth, clamped at zero (a full bucket). An
  // unregulated ring is held full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        logic signed [DEF_W:0] sum;
        sum = deficit_sum(deficit_q[r], delta_q[r]);
        if (!regulated[r] || (sum < 0)) begin
          deficit_q[r] <= '0;
        end else begin
          deficit_q[r] <= DEF_W'(sum);
        end
      end
    end
  end

  // Bucket positive: the deficit below the depth.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positive_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        positive_q[r] <= (deficit_q[r] < DEF_W'(depth_i[r]));
      end
    end
  end

  // A regulated ring's hand-over holds its next one until the charge is in positive_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (take_i && (take_ring_i == RING_W'(r)) && regulated[r]) begin
          hold_q[r] <= HOLD_W'(HOLD_CYCLES);
        end else if (hold_q[r] != '0) begin
          hold_q[r] <= hold_q[r] - HOLD_W'(1);
        end
      end
    end
  end

  // Pass: ready and unregulated or with a positive bucket; a work-conserving ring also
  // while no other ring passes so.
  always_comb begin : proc_pass
    for (int unsigned r = 0; r < NR; r++) begin
      strict_pass[r] = ready_i[r] && (!regulated[r] || positive_q[r]);
      hold_o[r]      = (hold_q[r] != '0);
    end
    for (int unsigned r = 0; r < NR; r++) begin
      pass_o[r] = strict_pass[r] || (ready_i[r] && wc_i[r] && (strict_pass == '0));
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // A charge is taken only from a bucket that is positive when its ring passes, and the
  // next hand-over of the ring waits for the charge: a bucket is at most one charge below
  // zero, the deficit at most the depth plus the largest charge. The bucket never exceeds
  // its depth: the deficit's sum is clamped at zero, never wrapped to a large value.
  for (genvar r = 0; r < NR; r++) begin : gen_assert
    assert_bucket_never_above_depth :
    assert property (@(posedge clk_i) (deficit_sum(
        deficit_q[r], delta_q[r]
    ) < 0) |=> (deficit_q[r] == '0));
    assert_bucket_at_most_one_charge_negative :
    assert property (@(posedge clk_i) $stable(
        depth_i[r]
    ) |-> (deficit_q[r] <= DEF_W'(depth_i[r]) + DEF_W'(((1 << SECT_W) - 1) << SB_SHIFT)));
    assert_unregulated_bucket_full :
    assert property (@(posedge clk_i) (!regulated[r] && $past(
        !regulated[r]
    )) |-> (deficit_q[r] == '0));
    assert_passed_over_ring_not_taken :
    assert property (@(posedge clk_i) (take_i && (take_ring_i == RING_W'(r))) |-> pass_o[r]);
    assert_held_ring_not_taken :
    assert property (@(posedge clk_i) (take_i && (take_ring_i == RING_W'(r))) |-> !hold_o[r]);
  end
`endif

endmodule
