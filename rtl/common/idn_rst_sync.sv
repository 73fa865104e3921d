// idn_rst_sync: reset synchronizer. Asserts rst_no asynchronously with rst_ni and releases
// it synchronously to clk_i after STAGES rising edges.
module idn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  if (STAGES < 2) begin : gen_stage_check
    $error("idn_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

endmodule
