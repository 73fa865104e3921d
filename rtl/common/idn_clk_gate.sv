// idn_clk_gate: clock gate, the technology mapping point for every gated clock of the
// block. clk_o follows clk_i while the enable latched during the low phase of clk_i is
// high; test_en_i forces the clock on for scan.
// Latency: an enable change takes effect from the next rising edge of clk_i.
// The behavioural model below is a latch and an AND gate (glitch free: the latch is
// transparent only while clk_i is low). With IDN_ASAP7_MACROS defined in synthesis it
// maps to the ASAP7 integrated clock gate cell.
module idn_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
`ifdef IDN_ASAP7_MACROS
  `define IDN_CLK_GATE_ASAP7
`endif
`endif

`ifdef IDN_CLK_GATE_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
  `undef IDN_CLK_GATE_ASAP7
`else
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

endmodule
