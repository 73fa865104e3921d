// idn_irq_if: the completion and error interrupt lines of the block (host clock, level).
interface idn_irq_if (
    input logic clk,
    input logic rst_n
);
  logic irq_cpl;
  logic irq_err;
endinterface
