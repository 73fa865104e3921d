// idn_unit_chien: synthesis wrapper of one Chien search engine (idn_chien) in the
// configuration of idn_unit_pkg, with flat ports for the flow. Wiring only.
module idn_unit_chien
  import idn_unit_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Locator load
    input  logic       load_i,
    input  loc_t       load_loc_i,
    output logic       free_o,
    output logic       idle_o,
    // Position and done stream
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output chien_out_t out_o
);

  idn_chien #(
      .CFG        (CFG),
      .loc_t      (loc_t),
      .chien_out_t(chien_out_t)
  ) u_unit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_i),
      .load_loc_i (load_loc_i),
      .free_o     (free_o),
      .idle_o     (idle_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o)
  );

endmodule
