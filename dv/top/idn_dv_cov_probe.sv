// idn_dv_cov_probe: bound into an RTL unit, counts one event of the test plan's cover
// points in idn_dv_cfg_pkg::cov_hits[ID] in the cycle the unit shows it; the environment
// samples the cover point when the count moves (idn_env::sample_probe_events). KIND:
//   COV_PULSE   every cycle with a_i high;
//   COV_CHANGE  a cycle with a_i and b_i high whose val_i differs from val_i of the last
//               cycle with a_i high (a_i: a load, b_i: another unit busy, val_i: its t);
//   COV_NEAR    a rising edge of a_i or of b_i that comes at most WINDOW cycles after a
//               rising edge of the other.
// Only the bench's counters change; the unit is not touched.
module idn_dv_cov_probe #(
    parameter int unsigned ID     = 0,
    parameter int unsigned KIND   = 0,
    parameter int unsigned WINDOW = 16
) (
    input logic        clk_i,
    input logic        rst_ni,
    // Bound signals.
    input logic        a_i,
    input logic        b_i,
    input logic [31:0] val_i
);
  localparam int unsigned COV_PULSE = 0;
  localparam int unsigned COV_CHANGE = 1;
  localparam int unsigned COV_NEAR = 2;

  logic        [31:0] last_val;
  logic               last_seen;
  logic               a_q;
  logic               b_q;
  int unsigned        since_a;
  int unsigned        since_b;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_val  <= '0;
      last_seen <= 1'b0;
      a_q       <= 1'b0;
      b_q       <= 1'b0;
      since_a   <= WINDOW + 1;
      since_b   <= WINDOW + 1;
    end else begin
      a_q <= a_i;
      b_q <= b_i;
      if (KIND == COV_PULSE && a_i) idn_dv_cfg_pkg::cov_hits[ID]++;
      if (KIND == COV_CHANGE && a_i) begin
        if (b_i && last_seen && val_i != last_val) idn_dv_cfg_pkg::cov_hits[ID]++;
        last_val  <= val_i;
        last_seen <= 1'b1;
      end
      if (KIND == COV_NEAR) begin
        if ((a_i && !a_q && since_b <= WINDOW) || (b_i && !b_q && since_a <= WINDOW))
          idn_dv_cfg_pkg::cov_hits[ID]++;
        since_a <= (a_i && !a_q) ? 0 : (since_a > WINDOW ? since_a : since_a + 1);
        since_b <= (b_i && !b_q) ? 0 : (since_b > WINDOW ? since_b : since_b + 1);
      end
    end
  end
endmodule
