// idn_stream_reg: full-throughput register slice on a valid/ready stream of type T
// (a two-entry spill register). Cuts the combinational path of valid, data and ready.
// Latency: one cycle. Throughput: one transfer per cycle.
// Handshakes: valid/ready on both sides.
module idn_stream_reg #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    // Input stream
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    // Output stream
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  T     main_q;
  T     spill_q;
  logic main_full_q;
  logic spill_full_q;
  logic main_load;
  logic spill_load;
  logic main_unload;

  assign in_ready_o = !spill_full_q;
  assign out_valid_o = main_full_q;
  assign out_data_o = main_q;

  // The main register takes input when empty or when it drains this cycle; if the main
  // register stays full, the input goes to the spill register.
  assign main_unload = main_full_q && out_ready_i;
  assign main_load   = in_valid_i && in_ready_o && (!main_full_q || main_unload) ||
                       (spill_full_q && main_unload);
  assign spill_load = in_valid_i && in_ready_o && main_full_q && !main_unload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_full_q  <= 1'b0;
      spill_full_q <= 1'b0;
    end else if (flush_i) begin
      main_full_q  <= 1'b0;
      spill_full_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_full_q <= 1'b1;
      end else if (main_unload) begin
        main_full_q <= 1'b0;
      end
      if (spill_load) begin
        spill_full_q <= 1'b1;
      end else if (spill_full_q && main_unload) begin
        spill_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_q <= spill_full_q ? spill_q : in_data_i;
    end
    if (spill_load) begin
      spill_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_spill_only_when_main_full :
  assert property (@(posedge clk_i) spill_full_q |-> main_full_q);
  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_data_o
  )));
`endif

endmodule
