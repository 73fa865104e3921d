// idn_ram_1p: single-port synchronous RAM wrapper, one read or one write per cycle.
// Read data appears one cycle after ce_i && !we_i and holds until the next read.
// Simulation and generic synthesis use the behavioural array below; the technology mapping
// to ASAP7 macros for arrays over 4,096 bits sits behind this port list.
module idn_ram_1p #(
  parameter int unsigned  DEPTH     = 64,
  parameter int unsigned  WIDTH     = 32,
  localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [ADDR_BITS-1:0] addr_i,
  input  logic [WIDTH-1:0]     wdata_i,
  output logic [WIDTH-1:0]     rdata_o
);

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (ce_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
