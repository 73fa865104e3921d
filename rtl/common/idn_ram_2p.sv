// idn_ram_2p: two-port synchronous RAM wrapper, one write port and one read port on one
// clock. Read data appears one cycle after rd_en_i and holds until the next read. A read
// of the address written in the same cycle returns the old data.
// Built on idn_ram_2clk with clk_i on both ports: a behavioural array in simulation and
// generic synthesis, ASAP7 register-file macros for arrays over 4,096 bits under the macro
// mapping defines (see idn_ram_2clk).
module idn_ram_2p #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic                 clk_i,
    // Write port
    input  logic                 wr_en_i,
    input  logic [ADDR_BITS-1:0] wr_addr_i,
    input  logic [    WIDTH-1:0] wr_data_i,
    // Read port
    input  logic                 rd_en_i,
    input  logic [ADDR_BITS-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o
);

  if (DEPTH < 1 || WIDTH < 1) begin : gen_size_check
    $error("idn_ram_2p: DEPTH and WIDTH must be at least 1");
  end

  // One clock on both ports of the dual-clock wrapper, which holds the array and its
  // technology mapping.
  idn_ram_2clk #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wr_clk_i (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_clk_i (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );

endmodule
