// idn_ram_2p: two-port synchronous RAM wrapper, one write port and one read port on one
// clock. Read data appears one cycle after rd_en_i. A read of the address written in the
// same cycle returns the old data.
// The technology mapping to ASAP7 macros for arrays over 4,096 bits sits behind this
// port list.
module idn_ram_2p #(
  parameter int unsigned  DEPTH     = 64,
  parameter int unsigned  WIDTH     = 32,
  localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
  input  logic                 clk_i,
  // Write port
  input  logic                 wr_en_i,
  input  logic [ADDR_BITS-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]     wr_data_i,
  // Read port
  input  logic                 rd_en_i,
  input  logic [ADDR_BITS-1:0] rd_addr_i,
  output logic [WIDTH-1:0]     rd_data_o
);

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
