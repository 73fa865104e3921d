// idn_unit_kes_ibm: synthesis wrapper of one key equation solver (idn_kes_ibm) in the
// configuration of idn_unit_pkg, with flat ports for the flow. Wiring only.
module idn_unit_kes_ibm
  import idn_unit_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    // Syndrome load
    input  logic load_i,
    input  syn_t load_syn_i,
    output logic free_o,
    // Locator result
    output logic out_valid_o,
    input  logic out_ready_i,
    output loc_t out_o
);

  idn_kes_ibm #(
      .CFG  (CFG),
      .syn_t(syn_t),
      .loc_t(loc_t)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_i),
      .load_syn_i (load_syn_i),
      .free_o     (free_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o)
  );

endmodule
