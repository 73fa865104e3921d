// idn_sync: multi-flop synchronizer for level signals into the clk_i domain. Each bit is
// synchronized on its own: use it only for bits that are independent or Gray coded.
// Latency: STAGES cycles. Reset value RESET_VALUE.
module idn_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (STAGES < 2) begin : gen_stage_check
    $error("idn_sync: STAGES must be at least 2");
  end

  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        stage_q[s] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned s = 1; s < STAGES; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

endmodule
