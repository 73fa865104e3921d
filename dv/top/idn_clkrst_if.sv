// idn_clkrst_if: clocks and resets of the environment. The clocks come from the bench top;
// the environment drives both active-low resets (asserted at once, released at a falling
// edge of their own clock).
interface idn_clkrst_if (
    input logic clk,
    input logic hclk
);
  logic rst_n;
  logic hrst_n;
endinterface
