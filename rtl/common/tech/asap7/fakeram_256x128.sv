// fakeram_256x128: simulation model of the ASAP7 platform macro of this name: single port,
// 256 words of 128 bits, no write mask. Pin names as in the platform's LEF and liberty
// files. Not a design module and not read by synthesis: the flow takes the macro as a
// black box from its liberty file.
// Behaviour assumed by idn_ram_1p_asap7: on a rising clk with ce_in high, we_in high
// writes wd_in at addr_in and we_in low reads addr_in into rd_out. rd_out holds on every
// other cycle (writes and idle cycles).
module fakeram_256x128 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
